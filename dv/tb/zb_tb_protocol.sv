// =============================================================================
// zb_tb_protocol.sv : APB4 and AXI4-Stream port assertions
// =============================================================================

module zb_tb_protocol
  import zb_pkg::*;
#(
    parameter int unsigned ErrorsShown = 10
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                stall_ok_i,  // s_axis may be held inside a reset window
    // s_axis
    input logic                s_tvalid_i,
    input logic                s_tready_i,
    input logic [   2*InW-1:0] s_tdata_i,
    // m_axis
    input logic                m_tvalid_i,
    input logic                m_tready_i,
    input logic [  2*LlrW-1:0] m_tdata_i,
    input logic [OutUserW-1:0] m_tuser_i,
    input logic                m_tlast_i,
    // APB
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    input logic [         2:0] pprot_i,
    input logic                pready_i,
    input logic [ApbDataW-1:0] prdata_i,
    input logic                pslverr_i,
    input logic                irq_i
);

  localparam int RequestW = 1 + ApbAddrW + ApbDataW + 4 + 3;
  localparam int PayloadW = 2 * LlrW + OutUserW + 1;

  int unsigned                 errors;
  zb_out_user_t                m_user;
  logic                        apb_setup;
  logic                        apb_access;
  logic                        apb_wait;
  logic                        apb_done;
  logic         [RequestW-1:0] apb_request;
  logic         [PayloadW-1:0] m_payload;
  logic                        m_stall;
  logic                        m_accept;
  logic                        s_stall;

  initial errors = 0;

  assign m_user      = zb_out_user_t'(m_tuser_i);
  assign apb_setup   = psel_i && !penable_i;
  assign apb_access  = psel_i && penable_i;
  assign apb_wait    = apb_access && !pready_i;
  assign apb_done    = apb_access && pready_i;
  assign apb_request = {pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i};
  assign m_payload   = {m_tdata_i, m_tuser_i, m_tlast_i};
  assign m_stall     = m_tvalid_i && !m_tready_i;
  assign m_accept    = m_tvalid_i && m_tready_i;
  assign s_stall     = s_tvalid_i && !s_tready_i;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  function automatic void fail(input string name);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] protocol: %s failed", $time, name);
  endfunction

  // ===========================================================================
  // Ports held in reset
  // ===========================================================================
  // Simulation applies an asynchronous reset on its falling edge. A
  // synchronizer that starts at 0 from a random initial state gives no edge,
  // so the flops behind it are reset only by the first clock edge. The check
  // therefore starts at the third edge of the run.
  int unsigned edges;
  logic        ports_idle;

  initial edges = 0;

  always @(posedge clk_i) if (edges < 2) edges <= edges + 1;

  assign ports_idle = !pready_i && !s_tready_i && !m_tvalid_i && !irq_i;

  function automatic string idle_state();
    return $sformatf(
        "pready %b, s_axis tready %b, m_axis tvalid %b, irq %b",
        pready_i,
        s_tready_i,
        m_tvalid_i,
        irq_i
    );
  endfunction

  // Not disabled by reset: rst_ni low must force every port to its idle value.
  a_reset_idle :
  assert property (disable iff (1'b0) edges >= 2 && !rst_ni |-> ports_idle)
  else fail({"a_reset_idle: ", idle_state()});

  // ===========================================================================
  // APB4
  // ===========================================================================
  a_apb_enable_sel :
  assert property (penable_i |-> psel_i)
  else fail("a_apb_enable_sel");

  a_apb_setup :
  assert property (apb_setup |=> apb_access && $stable(apb_request))
  else fail("a_apb_setup");

  a_apb_wait :
  assert property (apb_wait |=> apb_access && $stable(apb_request))
  else fail("a_apb_wait");

  a_apb_ready_known :
  assert property (apb_access |-> !$isunknown(pready_i))
  else fail("a_apb_ready_known");

  a_apb_error_known :
  assert property (apb_done |-> !$isunknown(pslverr_i))
  else fail("a_apb_error_known");

  a_apb_rdata_known :
  assert property (apb_done && !pwrite_i |-> !$isunknown(prdata_i))
  else fail("a_apb_rdata_known");

  a_irq_known :
  assert property (!$isunknown(irq_i))
  else fail("a_irq_known");

  // ===========================================================================
  // s_axis
  // ===========================================================================
  a_s_known :
  assert property (!$isunknown(s_tready_i))
  else fail("a_s_known");

  // a strobe outside a reset window must meet tready high
  a_s_no_loss :
  assert property (s_tvalid_i && !stall_ok_i |-> s_tready_i)
  else fail("a_s_no_loss");

  a_s_hold :
  assert property (s_stall && stall_ok_i |=> s_tvalid_i && $stable(s_tdata_i))
  else fail("a_s_hold");

  // ===========================================================================
  // m_axis
  // ===========================================================================
  a_m_valid_known :
  assert property (!$isunknown(m_tvalid_i))
  else fail("a_m_valid_known");

  a_m_payload_known :
  assert property (m_tvalid_i |-> !$isunknown(m_payload))
  else fail("a_m_payload_known");

  a_m_hold :
  assert property (m_stall |=> m_tvalid_i && $stable(m_payload))
  else fail("a_m_hold");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_m_backpressure :
  cover property (m_stall);

  c_m_tlast :
  cover property (m_accept && m_tlast_i);

  c_m_aborted :
  cover property (m_accept && m_user.aborted);

  c_m_erased :
  cover property (m_accept && m_user.erased);

  c_apb_wait :
  cover property (apb_wait);

  c_apb_error :
  cover property (apb_done && pslverr_i);

  c_irq :
  cover property (irq_i);

endmodule
