// =============================================================================
// zb_tb_reset.sv : hard and soft reset tests under traffic
// =============================================================================

`include "zb_ofdm_regs.svh"

module zb_tb_reset
  import zb_pkg::*;
#(
    parameter int          TesterId    = 1,
    parameter int unsigned ResetCycles = 8,
    parameter int unsigned FirstBound  = 32,   // cycles for the first access after reset
    parameter int unsigned StallCycles = 256,  // sink stall kept during the soft reset
    parameter int unsigned DrainCycles = 512,
    parameter int unsigned StatusPolls = 16,
    parameter int unsigned ErrorsShown = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                s_tready_i,
    input  logic                m_tvalid_i,
    input  logic                m_tready_i,
    input  logic [  2*LlrW-1:0] m_tdata_i,
    input  logic [OutUserW-1:0] m_tuser_i,
    input  logic                m_tlast_i,
    output logic                hard_reset_o,
    output logic                src_hold_o,
    output logic                src_pause_o,
    output logic                sink_stall_o,
    output logic                host_stop_o,
    output logic                done_o
);

  localparam logic [2*InW-1:0] FirstSample = 24'h001001;
  localparam logic [ApbAddrW-1:0] AddrId = ApbAddrW'(`ZB_REG_ID);
  localparam logic [ApbAddrW-1:0] AddrCtrl = ApbAddrW'(`ZB_REG_CTRL);
  localparam logic [ApbAddrW-1:0] AddrStatus = ApbAddrW'(`ZB_REG_STATUS);
  localparam logic [ApbAddrW-1:0] AddrRatio = ApbAddrW'(`ZB_REG_RATIO);
  localparam logic [ApbAddrW-1:0] AddrP1Thresh = ApbAddrW'(`ZB_REG_P1_THRESH);
  localparam logic [ApbAddrW-1:0] AddrIrqMask = ApbAddrW'(`ZB_REG_IRQ_MASK);
  localparam logic [ApbAddrW-1:0] AddrBankStatus = ApbAddrW'(`ZB_REG_BANK_STATUS);
  localparam logic [ApbDataW-1:0] CtrlReset = `ZB_CTRL_RESET;
  localparam logic [ApbDataW-1:0] CtrlSoftReset = `ZB_CTRL_SOFT_RST;
  localparam logic [ApbDataW-1:0] StatusSoftReset = `ZB_STATUS_SOFT_RST;
`ifdef ZB_SMALL
  localparam logic [ApbDataW-1:0] IdReset = `ZB_ID_RESET_SMALL;
`else
  localparam logic [ApbDataW-1:0] IdReset = `ZB_ID_RESET_LARGE;
`endif

  typedef struct packed {
    logic [2*LlrW-1:0]   data;
    logic [OutUserW-1:0] user;
    logic                last;
  } beat_t;

  // ===========================================================================
  // State
  // ===========================================================================
  int unsigned errors;
  int unsigned beats;
  bit          recording;
  beat_t       recorded  [$];

  initial begin
    hard_reset_o = 1'b0;
    src_hold_o   = 1'b0;
    src_pause_o  = 1'b0;
    sink_stall_o = 1'b0;
    host_stop_o  = 1'b0;
    done_o       = 1'b0;
    errors       = 0;
    beats        = 0;
    recording    = 1'b0;
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] reset test: %s", $time, msg);
  endfunction

  // accepted output beats
  always @(posedge clk_i) begin
    if (rst_ni && m_tvalid_i === 1'b1 && m_tready_i === 1'b1) begin
      beats++;
      if (recording) recorded.push_back('{data: m_tdata_i, user: m_tuser_i, last: m_tlast_i});
    end
  end

  // ===========================================================================
  // Steps shared by both tests
  // ===========================================================================
  task automatic wait_beats(input int unsigned count);
    while (beats < count) @(posedge clk_i);
  endtask

  // Stop the host script and take the bus, so no host access is cut in half.
  task automatic take_bus();
    host_stop_o = 1'b1;
    zb_tb_top.u_apb.lock(TesterId);
  endtask

  // An APB read of ID and an input sample, both presented in the first cycle
  // after the reset ends. The sample may wait for tready only for FirstBound
  // cycles, after which the source counts it as lost.
  task automatic first_cycle_access(input string which, input bit release_hard);
    logic        [ApbDataW-1:0] id;
    int unsigned                lost_before;
    int unsigned                waits;

    lost_before = zb_tb_top.u_src.lost;
    src_hold_o  = 1'b1;
    fork
      zb_tb_top.u_apb.read_value(AddrId, id);
      begin
        if (!zb_tb_top.u_src.busy) zb_tb_top.u_src.send(FirstSample);
      end
      begin
        if (release_hard) begin
          @(negedge clk_i);
          hard_reset_o = 1'b0;
          @(posedge clk_i);
          if (s_tready_i !== 1'b0)
            fail({which, ": s_axis tready high in the first cycle after rst_ni rose"});
        end
      end
      begin
        repeat (FirstBound) @(posedge clk_i);
        src_hold_o = 1'b0;
      end
    join

    if (id !== IdReset)
      fail($sformatf("%s: first read of ID gave %08h, expected %08h", which, id, IdReset));
    waits = zb_tb_top.u_apb.last_waits;
    if (waits > FirstBound) fail($sformatf("%s: first APB access waited %0d cycles", which, waits));
    if (release_hard && waits == 0)
      fail({which, ": PREADY high in the first access cycle after rst_ni rose"});
    if (zb_tb_top.u_src.lost != lost_before)
      fail($sformatf("%s: first input sample not accepted within %0d cycles", which, FirstBound));
  endtask

  // ===========================================================================
  // Hard reset in mid-traffic
  // ===========================================================================
  task automatic run_hard(input int unsigned trigger_beats, input int unsigned quiet_cycles);
    int unsigned beats_at_reset;

    wait_beats(trigger_beats);
    take_bus();

    // assert rst_ni on a falling edge, away from the sampling edge
    @(negedge clk_i);
    src_hold_o     = 1'b1;
    src_pause_o    = 1'b1;
    hard_reset_o   = 1'b1;
    beats_at_reset = beats;
    $display("[%0t] reset test: rst_ni asserted after %0d beats", $time, beats);
    repeat (ResetCycles) @(posedge clk_i);

    first_cycle_access("hard reset", 1'b1);

    // register file back at reset values, including those the host wrote
    zb_tb_top.u_apb.read(AddrCtrl, CtrlReset, '1);
    zb_tb_top.u_apb.read(AddrStatus, '0, '1);
    zb_tb_top.u_apb.read(AddrRatio, `ZB_RATIO_RESET, '1);
    zb_tb_top.u_apb.read(AddrP1Thresh, `ZB_P1_THRESH_RESET, '1);
    zb_tb_top.u_apb.read(AddrIrqMask, `ZB_IRQ_MASK_RESET, '1);
    zb_tb_top.u_apb.read(AddrBankStatus, '0, '1);

    // nothing of the old traffic may follow
    repeat (quiet_cycles) @(posedge clk_i);
    if (beats != beats_at_reset)
      fail($sformatf("hard reset: %0d beats of old traffic", beats - beats_at_reset));

    zb_tb_top.u_apb.unlock(TesterId);
    done_o = 1'b1;
  endtask

  // ===========================================================================
  // Soft reset with the sink stalled on a presented beat
  // ===========================================================================
  task automatic run_soft(input int unsigned trigger_beats, input int unsigned quiet_cycles);
    logic         [ApbDataW-1:0] ctrl;
    logic         [ApbDataW-1:0] status;
    logic         [ApbDataW-1:0] ratio;
    logic         [ApbDataW-1:0] bank_status;
    beat_t                       held;
    zb_out_user_t                user;
    zb_out_user_t                held_user;
    int unsigned                 polls;
    int unsigned                 drained;

    wait_beats(trigger_beats);
    take_bus();

    // stall the sink and wait for a presented beat
    sink_stall_o = 1'b1;
    do @(posedge clk_i); while (!(m_tvalid_i === 1'b1 && m_tready_i === 1'b0));
    held      = '{data: m_tdata_i, user: m_tuser_i, last: m_tlast_i};
    held_user = zb_out_user_t'(m_tuser_i);
    recording = 1'b1;
    $display("[%0t] reset test: soft reset with beat %08h %016h %0d presented", $time, held.data,
             held.user, held.last);

    // soft reset on, input paused because tready drops
    src_pause_o = 1'b1;
    src_hold_o  = 1'b1;
    zb_tb_top.u_apb.read_value(AddrCtrl, ctrl);
    zb_tb_top.u_apb.read_value(AddrRatio, ratio);
    zb_tb_top.u_apb.read_value(AddrBankStatus, bank_status);
    zb_tb_top.u_apb.write(AddrCtrl, ctrl | CtrlSoftReset);

    polls = 0;
    do begin
      zb_tb_top.u_apb.read_value(AddrStatus, status);
      polls++;
    end while ((status & StatusSoftReset) == 0 && polls < StatusPolls);
    if ((status & StatusSoftReset) == 0) fail("soft reset: STATUS never showed it in effect");

    // in effect: tready low, APB working, registers kept
    repeat (StallCycles) begin
      @(posedge clk_i);
      if (s_tready_i !== 1'b0) fail("soft reset: s_axis tready high while in effect");
    end
    zb_tb_top.u_apb.read(AddrCtrl, ctrl | CtrlSoftReset, ~CtrlSoftReset);
    zb_tb_top.u_apb.read(AddrRatio, ratio, '1);
    zb_tb_top.u_apb.read(AddrBankStatus, bank_status, '1);
    zb_tb_top.u_apb.read(AddrId, IdReset, '1);

    // release the sink: the held beat, then at most one terminating beat
    sink_stall_o = 1'b0;
    repeat (DrainCycles) @(posedge clk_i);
    if (recorded.size() == 0) begin
      fail("soft reset: presented beat never accepted");
    end else begin
      if (recorded[0] !== held) fail("soft reset: first accepted beat is not the presented one");
      if (recorded.size() > 2)
        fail($sformatf("soft reset: %0d beats after the presented one", recorded.size() - 1));
      if (recorded.size() >= 2) begin
        user = zb_out_user_t'(recorded[1].user);
        if (!recorded[1].last || !user.aborted)
          fail("soft reset: beat after the presented one lacks tlast or the abort flag");
        if (recorded[1].data != '0 || user.csi != '0)
          fail("soft reset: terminating beat has nonzero tdata or CSI");
        if (user.frame_idx != held_user.frame_idx || user.sym_idx != held_user.sym_idx)
          fail("soft reset: terminating beat closes another symbol");
      end else if (!held.last) begin
        fail("soft reset: open symbol not closed by a terminating beat");
      end
    end
    drained = recorded.size();

    // soft reset off, then an access and a sample in the next cycle
    zb_tb_top.u_apb.write(AddrCtrl, ctrl & ~CtrlSoftReset);
    first_cycle_access("soft reset", 1'b0);

    polls = 0;
    do begin
      zb_tb_top.u_apb.read_value(AddrStatus, status);
      polls++;
    end while ((status & StatusSoftReset) != 0 && polls < StatusPolls);
    if ((status & StatusSoftReset) != 0) fail("soft reset: STATUS still shows it after release");

    // input stays paused, so every later beat would be old traffic
    repeat (quiet_cycles) @(posedge clk_i);
    if (recorded.size() != drained)
      fail($sformatf("soft reset: %0d beats of old traffic", recorded.size() - drained));

    recording = 1'b0;
    zb_tb_top.u_apb.unlock(TesterId);
    done_o = 1'b1;
  endtask

endmodule
