// =============================================================================
// zb_gate_top.sv : synthesized top behind the RTL ports
// =============================================================================

module zb_ofdm_top
  import zb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [   2*InW-1:0] s_axis_tdata_i,
    output logic                m_axis_tvalid_o,
    input  logic                m_axis_tready_i,
    output logic [  2*LlrW-1:0] m_axis_tdata_o,
    output logic [OutUserW-1:0] m_axis_tuser_o,
    output logic                m_axis_tlast_o,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  // ===========================================================================
  // Window log
  // ===========================================================================
  // The netlist keeps no internal names, so the window monitor of the
  // testbench is given constant zeros and logs no window.
  logic        tick_valid;
  zb_tick_t    tick;
  logic        win_valid;
  zb_win_cmd_t win;

  assign tick_valid = 1'b0;
  assign tick       = '0;
  assign win_valid  = 1'b0;
  assign win        = '0;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  zb_gate_netlist u_netlist (
      `include "zb_gate_conn.svh"
  );

endmodule
