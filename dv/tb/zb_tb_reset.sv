// =============================================================================
// zb_tb_reset.sv : hard and soft reset tests under traffic
// =============================================================================

`include "zb_ofdm_regs.svh"

module zb_tb_reset
  import zb_pkg::*;
#(
    parameter int          TesterId     = 1,
    parameter int unsigned ResetCycles  = 8,
    parameter int unsigned FirstBound   = 32,   // cycles for the first access after reset
    parameter int unsigned ReleaseWaits = 2,    // two synchronizer stages, then one wait state
    parameter int unsigned SoftRelease  = 2,    // datapath out of reset after the clearing write
    parameter int unsigned StallCycles  = 256,  // sink stall kept during the soft reset
    parameter int unsigned DrainCycles  = 512,
    parameter int unsigned StatusPolls  = 16,
    parameter int unsigned ErrorsShown  = 10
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
  localparam logic [ApbAddrW-1:0] AddrIrqMask = ApbAddrW'(`ZB_REG_IRQ_MASK);
  localparam logic [ApbAddrW-1:0] AddrBankStatus = ApbAddrW'(`ZB_REG_BANK_STATUS);
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = ApbAddrW'(`ZB_REG_IRQ_STATUS);
  localparam logic [ApbAddrW-1:0] AddrNcoFreq = ApbAddrW'(`ZB_REG_NCO_FREQ);
  localparam logic [ApbAddrW-1:0] AddrP1Last0 = ApbAddrW'(`ZB_REG_P1_LAST0);
  localparam logic [ApbAddrW-1:0] AddrP1Last1 = ApbAddrW'(`ZB_REG_P1_LAST1);
  localparam logic [ApbAddrW-1:0] AddrP1Last2 = ApbAddrW'(`ZB_REG_P1_LAST2);
  localparam logic [ApbAddrW-1:0] AddrCntFrames = ApbAddrW'(`ZB_REG_CNT_FRAMES);
  localparam logic [ApbAddrW-1:0] AddrMerLast = ApbAddrW'(`ZB_REG_MER_LAST);
  localparam logic [ApbAddrW-1:0] AddrMerPtr = ApbAddrW'(`ZB_REG_MER_PTR);
  localparam logic [ApbDataW-1:0] CtrlSoftReset = `ZB_CTRL_SOFT_RST;
  localparam logic [ApbDataW-1:0] StatusSoftReset = `ZB_STATUS_SOFT_RST;
  localparam logic [ApbDataW-1:0] StatusLock = `ZB_STATUS_LOCK;
  localparam logic [ApbDataW-1:0] StatusStateMask = `ZB_STATUS_STATE_MASK;
  localparam logic [ApbDataW-1:0] StatusShadowBusy = `ZB_STATUS_SHADOW_BUSY;
  localparam logic [ApbDataW-1:0] IrqLockLost = `ZB_IRQ_LOCK_LOST;
  localparam logic [ApbDataW-1:0] StateIdle = `ZB_STATE_IDLE << `ZB_STATUS_STATE_SHIFT;
  localparam logic [ApbDataW-1:0] StateSearch = `ZB_STATE_SEARCH << `ZB_STATUS_STATE_SHIFT;
  localparam logic [ApbDataW-1:0] FirstWrite = 32'h0000_5a3c;  // NCO_FREQ in the first cycle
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

  // An APB write, then a read of ID, and an input sample, all started in the
  // first cycle after the reset ends. The write is the DR-8 case: it must
  // land, although it reaches a register file that has just left reset. The
  // sample may wait for tready only for FirstBound cycles, after which the
  // source counts it as lost.
  task automatic first_cycle_access(input string which, input bit release_hard,
                                    input logic [ApbAddrW-1:0] write_addr,
                                    input logic [ApbDataW-1:0] write_data);
    logic        [ApbDataW-1:0] id;
    logic        [ApbDataW-1:0] value;
    int unsigned                lost_before;
    int unsigned                write_waits;
    int unsigned                ready_after;

    lost_before = zb_tb_top.u_src.lost;
    src_hold_o  = 1'b1;
    ready_after = FirstBound;
    fork
      begin
        zb_tb_top.u_apb.write(write_addr, write_data);
        write_waits = zb_tb_top.u_apb.last_waits;
        zb_tb_top.u_apb.read_value(AddrId, id);
      end
      begin
        if (!zb_tb_top.u_src.busy) zb_tb_top.u_src.send(FirstSample);
      end
      begin
        if (release_hard) begin
          @(negedge clk_i);
          hard_reset_o = 1'b0;
        end
        for (int cycle = 0; cycle < FirstBound; cycle++) begin
          @(posedge clk_i);
          if (cycle == 0 && release_hard && s_tready_i !== 1'b0)
            fail({which, ": s_axis tready high in the first cycle after rst_ni rose"});
          if (cycle == 0 && release_hard && (m_tvalid_i !== 1'b0 || zb_tb_top.irq !== 1'b0))
            fail({which, ": m_axis tvalid or irq_o high in the first cycle after rst_ni rose"});
          if (s_tready_i === 1'b1 && ready_after == FirstBound) ready_after = cycle;
        end
        src_hold_o = 1'b0;
      end
    join

    $display(
        "[%0t] reset test: %s: first write took %0d wait states, s_axis tready high %0d cycles in",
        $time, which, write_waits, ready_after);
    if (id !== IdReset)
      fail($sformatf(
           "%s: read of ID after the first write gave %08h, expected %08h", which, id, IdReset));
    if (write_waits > FirstBound)
      fail($sformatf("%s: first APB write waited %0d cycles", which, write_waits));
    if (release_hard && write_waits == 0)
      fail({which, ": PREADY high in the first access cycle after rst_ni rose"});
    if (release_hard && write_waits > ReleaseWaits)
      fail($sformatf(
           "%s: first APB write took %0d wait states, one after the release expected",
           which,
           write_waits
           ));
    if (zb_tb_top.u_apb.last_waits != 0)
      fail($sformatf(
           "%s: access after the first one took %0d wait states", which, zb_tb_top.u_apb.last_waits
           ));
    if (!release_hard && ready_after > SoftRelease)
      fail($sformatf(
           "%s: s_axis tready high %0d cycles after the clearing write, expected %0d",
           which,
           ready_after,
           SoftRelease
           ));
    if (zb_tb_top.u_src.lost != lost_before)
      fail($sformatf("%s: first input sample not accepted within %0d cycles", which, FirstBound));
    zb_tb_top.u_apb.read_value(write_addr, value);
    if (value !== write_data)
      fail($sformatf(
           "%s: first write of %08h to %05h lost, reads %08h", which, write_data, write_addr, value
           ));
  endtask

  // stall the sink and wait for a presented beat
  task automatic stall_on_beat(output beat_t held);
    sink_stall_o = 1'b1;
    do @(posedge clk_i); while (!(m_tvalid_i === 1'b1 && m_tready_i === 1'b0));
    held = '{data: m_tdata_i, user: m_tuser_i, last: m_tlast_i};
  endtask

  // ===========================================================================
  // Hard reset in mid-traffic
  // ===========================================================================
  task automatic run_hard(input int unsigned trigger_beats, input int unsigned quiet_cycles);
    int unsigned beats_at_reset;
    beat_t       held;

    wait_beats(trigger_beats);
    take_bus();
    stall_on_beat(held);
    $display("[%0t] reset test: rst_ni asserted with beat %08h %016h %0d presented", $time,
             held.data, held.user, held.last);

    // assert rst_ni on a falling edge, away from the sampling edge
    @(negedge clk_i);
    src_hold_o     = 1'b1;
    src_pause_o    = 1'b1;
    hard_reset_o   = 1'b1;
    beats_at_reset = beats;
    repeat (ResetCycles) @(posedge clk_i);

    // the sink takes any beat from the first cycle on
    sink_stall_o = 1'b0;
    first_cycle_access("hard reset", 1'b1, AddrNcoFreq, FirstWrite);
    zb_tb_top.u_apb.write(AddrNcoFreq, `ZB_NCO_FREQ_RESET);

    // every register back at its reset value, including those the host wrote
    zb_tb_top.u_apb_test.check_reset_values("after hard reset");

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
    logic         [ApbDataW-1:0] kept      [9];
    logic         [ApbAddrW-1:0] kept_addr [9];
    logic         [ApbDataW-1:0] value;
    beat_t                       held;
    zb_out_user_t                user;
    zb_out_user_t                held_user;
    int unsigned                 polls;
    int unsigned                 drained;

    wait_beats(trigger_beats);
    take_bus();
    stall_on_beat(held);
    held_user = zb_out_user_t'(held.user);
    recording = 1'b1;
    $display("[%0t] reset test: soft reset with beat %08h %016h %0d presented", $time, held.data,
             held.user, held.last);

    // registers that the soft reset must keep, read while locked
    src_pause_o = 1'b1;
    src_hold_o = 1'b1;
    kept_addr = '{
        AddrRatio,
        AddrBankStatus,
        AddrP1Last0,
        AddrP1Last1,
        AddrP1Last2,
        AddrCntFrames,
        AddrMerLast,
        AddrMerPtr,
        AddrIrqMask
    };
    zb_tb_top.u_apb.read_value(AddrCtrl, ctrl);
    zb_tb_top.u_apb.read(AddrStatus, StatusLock, StatusLock);
    foreach (kept_addr[i]) zb_tb_top.u_apb.read_value(kept_addr[i], kept[i]);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqLockLost);

    // soft reset on, input paused because tready drops
    zb_tb_top.u_apb.write(AddrCtrl, ctrl | CtrlSoftReset);
    polls = 0;
    do begin
      zb_tb_top.u_apb.read_value(AddrStatus, status);
      polls++;
    end while ((status & StatusSoftReset) == 0 && polls < StatusPolls);
    if ((status & StatusSoftReset) == 0) fail("soft reset: STATUS never showed it in effect");

    // in effect: tready low, APB working, registers kept, lock lost
    repeat (StallCycles) begin
      @(posedge clk_i);
      if (s_tready_i !== 1'b0) fail("soft reset: s_axis tready high while in effect");
    end
    zb_tb_top.u_apb.read_value(AddrStatus, status);
    if ((status & (StatusLock | StatusStateMask | StatusShadowBusy)) != StateIdle)
      fail($sformatf(
           "soft reset: STATUS %08h, expected no lock, IDLE and no busy shadow bank", status));
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqLockLost, IrqLockLost);
    zb_tb_top.u_apb.read(AddrCtrl, ctrl | CtrlSoftReset, ~CtrlSoftReset);
    zb_tb_top.u_apb.read(AddrId, IdReset, '1);
    foreach (kept_addr[i]) begin
      zb_tb_top.u_apb.read_value(kept_addr[i], value);
      if (value !== kept[i])
        fail($sformatf("soft reset: %05h changed from %08h to %08h", kept_addr[i], kept[i], value));
    end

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
        if (recorded[1].data != '0 || user.csi != '0 || user.csi_default)
          fail("soft reset: terminating beat has nonzero tdata, CSI or csi_default");
        if (user.frame_idx != held_user.frame_idx || user.sym_idx != held_user.sym_idx ||
            user.slot != held_user.slot)
          fail("soft reset: terminating beat closes another symbol");
      end else if (!held.last) begin
        fail("soft reset: open symbol not closed by a terminating beat");
      end
    end
    drained = recorded.size();

    // soft reset off, then a write, a read and a sample in the next cycle
    zb_tb_top.u_apb.write(AddrCtrl, ctrl & ~CtrlSoftReset);
    first_cycle_access("soft reset", 1'b0, AddrNcoFreq, FirstWrite);

    polls = 0;
    do begin
      zb_tb_top.u_apb.read_value(AddrStatus, status);
      polls++;
    end while ((status & StatusSoftReset) != 0 && polls < StatusPolls);
    if ((status & StatusSoftReset) != 0) fail("soft reset: STATUS still shows it after release");
    if ((ctrl & `ZB_CTRL_RUN) != 0 && (status & StatusStateMask) != StateSearch)
      fail($sformatf("soft reset: STATUS %08h after release, expected SEARCH with RUN set", status
           ));

    // input stays paused, so every later beat would be old traffic
    repeat (quiet_cycles) @(posedge clk_i);
    if (recorded.size() != drained)
      fail($sformatf("soft reset: %0d beats of old traffic", recorded.size() - drained));

    recording = 1'b0;
    zb_tb_top.u_apb.unlock(TesterId);
    done_o = 1'b1;
  endtask

endmodule
