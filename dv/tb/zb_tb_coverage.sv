// =============================================================================
// zb_tb_coverage.sv : covergroups of the top-level test plan
// =============================================================================

module zb_tb_coverage;
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;

  // The members that the simulator adds to each covergroup are reported as
  // unused and as hidden by the sample arguments, and most probe fields are
  // not sampled.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */

  // ===========================================================================
  // Probes
  // ===========================================================================
  // Every probe is a port-level signal of a unit or of the frame controller's
  // own wiring, so the groups do not depend on the modules inside a unit.
  logic            clk;
  logic            rst_n;
  logic            win_valid;
  zb_win_cmd_t     win;
  logic            tick_valid;
  zb_tick_t        tick;
  logic            p1_valid;
  zb_p1_res_t      p1;
  logic            p1_miss;
  logic            fef_event;
  logic            anchor_valid;
  logic            overflow;
  logic            soft_rst;
  logic            commit;
  logic            tbl_req;
  zb_tbl_e         tbl_id;
  logic            run;
  zb_frame_state_e frame_state;
  logic            cell_accept;
  logic            cell_marker;
  zb_const_e       cell_cons;
  logic            cell_rotated;
  logic            m_valid;
  logic            m_ready;

  assign clk          = zb_tb_top.clk;
  assign rst_n        = zb_tb_top.rst_n;
  assign win_valid    = zb_tb_top.u_dut.win_valid;
  assign win          = zb_tb_top.u_dut.win;
  assign tick_valid   = zb_tb_top.u_dut.tick_valid;
  assign tick         = zb_tb_top.u_dut.tick;
  assign p1_valid     = zb_tb_top.u_dut.p1_valid;
  assign p1           = zb_tb_top.u_dut.p1;
  assign p1_miss      = zb_tb_top.u_dut.u_frame_ctrl.ev_p1_miss;
  assign fef_event    = zb_tb_top.u_dut.u_frame_ctrl.ev_fef;
  assign anchor_valid = zb_tb_top.u_dut.anchor_valid;
  assign overflow     = zb_tb_top.u_dut.overflow;
  assign soft_rst     = zb_tb_top.u_dut.soft_rst;
  assign commit       = zb_tb_top.u_dut.u_frame_ctrl.commit;
  assign tbl_req      = zb_tb_top.u_dut.u_frame_ctrl.tbl_req;
  assign tbl_id       = zb_tb_top.u_dut.u_frame_ctrl.tbl_id;
  assign run          = zb_tb_top.u_dut.cfg.run;
  assign frame_state  = zb_tb_top.u_dut.u_frame_ctrl.state;
  assign cell_accept  = zb_tb_top.u_dut.cell_valid && zb_tb_top.u_dut.cell_ready;
  assign cell_marker  = zb_tb_top.u_dut.cell_beat.mark != MARK_NONE;
  assign cell_cons    = zb_tb_top.u_dut.u_eq_demap.tag.cons;
  assign cell_rotated = zb_tb_top.u_dut.u_eq_demap.tag.rotated;
  assign m_valid      = zb_tb_top.m_tvalid;
  assign m_ready      = zb_tb_top.m_tready;

  // ===========================================================================
  // Frame modes, one sample per delivered window
  // ===========================================================================
  covergroup cg_mode with function sample (
      zb_fft_size_e fft_size,
      zb_guard_e guard,
      logic miso
  );
    cp_fft: coverpoint fft_size {
      bins size_1k = {FFT_1K};
      bins size_2k = {FFT_2K};
      bins size_4k = {FFT_4K};
      bins size_8k = {FFT_8K};
      bins size_16k = {FFT_16K};
      bins size_32k = {FFT_32K};
    }
    cp_guard: coverpoint guard {
      bins gi_1_128 = {GI_1_128};
      bins gi_1_32 = {GI_1_32};
      bins gi_1_16 = {GI_1_16};
      bins gi_19_256 = {GI_19_256};
      bins gi_1_8 = {GI_1_8};
      bins gi_19_128 = {GI_19_128};
      bins gi_1_4 = {GI_1_4};
    }
    x_fft_guard: cross cp_fft, cp_guard;
    cp_miso: coverpoint miso {
      bins siso = {1'b0};
      bins miso = {1'b1};
    }
  endgroup

  // pilot geometry and carrier mode exist only with a matching bank
  covergroup cg_pilots with function sample (
      zb_dx_e dx,
      zb_dy_e dy,
      logic ext
  );
    cp_dx: coverpoint dx {
      bins dx_3 = {DX_3};
      bins dx_6 = {DX_6};
      bins dx_12 = {DX_12};
      bins dx_24 = {DX_24};
    }
    cp_dy: coverpoint dy {
      bins dy_2 = {DY_2};
      bins dy_4 = {DY_4};
      bins dy_16 = {DY_16};
    }
    x_dx_dy: cross cp_dx, cp_dy;
    cp_ext: coverpoint ext {
      bins normal = {1'b0};
      bins extended = {1'b1};
    }
  endgroup

  cg_mode   cov_mode = new;
  cg_pilots cov_pilots = new;

  always @(posedge clk) begin
    if (rst_n && win_valid && win.desc.deliver) begin
      cov_mode.sample(win.desc.fft_size, win.desc.guard, win.desc.miso);
      if (win.desc.bank_valid) cov_pilots.sample(win.desc.dx, win.desc.dy, win.desc.ext);
    end
  end

  // ===========================================================================
  // Constellations, one sample per cell entering the demapper
  // ===========================================================================
  covergroup cg_cons with function sample (
      zb_const_e cons,
      logic rotated
  );
    cp_cons: coverpoint cons {
      bins bpsk = {CONST_BPSK};
      bins qpsk = {CONST_QPSK};
      bins qam16 = {CONST_16QAM};
      bins qam64 = {CONST_64QAM};
      bins qam256 = {CONST_256QAM};
      bins eq_cell = {CONST_CELL};
    }
    cp_rotated: coverpoint rotated {
      bins plain = {1'b0};
      bins turned = {1'b1};
    }
    x_cons_rotated: cross cp_cons, cp_rotated;
  endgroup

  cg_cons cov_cons = new;

  always @(posedge clk) begin
    if (rst_n && cell_accept && !cell_marker) begin
      cov_cons.sample(cell_cons, cell_rotated);
    end
  end

  // ===========================================================================
  // FEF intervals
  // ===========================================================================
  // A timed FEF anchors the grid past the interval in the clock after the
  // event, an open one only stops the timer.
  typedef enum logic {
    FEF_OPEN,
    FEF_TIMED
  } fef_kind_e;

  logic fef_event_q;

  covergroup cg_fef with function sample (fef_kind_e fef_kind);
    cp_fef: coverpoint fef_kind {
      bins open = {FEF_OPEN};
      bins timed = {FEF_TIMED};
    }
  endgroup

  cg_fef cov_fef = new;

  always @(posedge clk) begin
    fef_event_q <= rst_n && fef_event;
    if (rst_n && fef_event_q) begin
      cov_fef.sample(anchor_valid ? FEF_TIMED : FEF_OPEN);
    end
  end

  // ===========================================================================
  // P1 outcomes
  // ===========================================================================
  // A P1 is late when its detected end lies more than half a guard after the
  // end predicted by the last P1 slot of the grid.
  typedef enum logic [1:0] {
    P1_FOUND,
    P1_MISSING,
    P1_LATE,
    P1_FALSE
  } p1_kind_e;

  logic             p1_slot_q;
  logic [SidxW-1:0] p1_pred_end_q;
  logic [SidxW-1:0] p1_half_guard_q;
  logic signed [SidxW-1:0] p1_lag;

  covergroup cg_p1 with function sample (p1_kind_e p1_kind);
    cp_p1: coverpoint p1_kind {
      bins found = {P1_FOUND};
      bins missing = {P1_MISSING};
      bins late = {P1_LATE};
      bins false_peak = {P1_FALSE};
    }
  endgroup

  cg_p1 cov_p1 = new;

  assign p1_lag = $signed(p1.end_idx - p1_pred_end_q);

  always @(posedge clk) begin
    if (!rst_n || frame_state != FS_TRACK) begin
      p1_slot_q <= 1'b0;
    end else if (tick_valid && tick.desc.slot == SLOT_P1) begin
      p1_slot_q       <= 1'b1;
      p1_pred_end_q   <= tick.start + SidxW'(P1Len);
      p1_half_guard_q <= SidxW'(guard_len(tick.desc.fft_size, tick.desc.guard)) >> 1;
    end
    if (rst_n && p1_valid) begin
      if (!p1.ok) cov_p1.sample(P1_FALSE);
      else if (p1_slot_q && p1_lag > $signed(p1_half_guard_q)) cov_p1.sample(P1_LATE);
      else cov_p1.sample(P1_FOUND);
    end
    if (rst_n && p1_miss) cov_p1.sample(P1_MISSING);
  end

  // ===========================================================================
  // Sink stall and overflow
  // ===========================================================================
  // A stall is counted from a presented beat until it is taken.
  typedef enum logic [1:0] {
    FLOW_SHORT_STALL,
    FLOW_LONG_STALL,
    FLOW_OVERFLOW
  } flow_kind_e;

  localparam int unsigned LongStall = 10_000;

  int unsigned stall_q;

  covergroup cg_flow with function sample (flow_kind_e flow_kind);
    cp_flow: coverpoint flow_kind {
      bins short_stall = {FLOW_SHORT_STALL};
      bins long_stall = {FLOW_LONG_STALL};
      bins overflow = {FLOW_OVERFLOW};
    }
  endgroup

  cg_flow cov_flow = new;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 0;
    end else if (m_valid && !m_ready) begin
      stall_q <= stall_q + 1;
    end else begin
      if (stall_q != 0) cov_flow.sample((stall_q >= LongStall) ? FLOW_LONG_STALL : FLOW_SHORT_STALL);
      stall_q <= 0;
    end
    if (rst_n && overflow) cov_flow.sample(FLOW_OVERFLOW);
  end

  // ===========================================================================
  // Host actions against the frame state
  // ===========================================================================
  // The soft reset resets the state machine in the clock it rises, so the
  // state of the clock before is sampled.
  logic            soft_rst_q;
  zb_frame_state_e frame_state_q;

  covergroup cg_soft_reset with function sample (zb_frame_state_e host_state);
    cp_state: coverpoint host_state {
      bins idle = {FS_IDLE};
      bins search = {FS_SEARCH};
      bins guard = {FS_GUARD};
      bins track = {FS_TRACK};
    }
  endgroup

  covergroup cg_commit with function sample (zb_frame_state_e host_state);
    cp_state: coverpoint host_state {
      bins idle = {FS_IDLE};
      bins search = {FS_SEARCH};
      bins guard = {FS_GUARD};
      bins track = {FS_TRACK};
    }
  endgroup

  cg_soft_reset cov_soft_reset = new;
  cg_commit     cov_commit = new;

  always @(posedge clk) begin
    soft_rst_q    <= rst_n && soft_rst;
    frame_state_q <= frame_state;
    if (rst_n && soft_rst && !soft_rst_q) cov_soft_reset.sample(frame_state_q);
    if (rst_n && commit) cov_commit.sample(frame_state);
  end

  // ===========================================================================
  // Table loads
  // ===========================================================================
  covergroup cg_table with function sample (
      zb_tbl_e table_id,
      logic table_run
  );
    cp_table: coverpoint table_id {
      bins p1_tables = {TBL_P1_CDS, TBL_P1_MSS, TBL_P1_S1, TBL_P1_S2};
      bins car_ref = {TBL_CAR_REF};
      bins sym_ref = {TBL_SYM_REF};
      bins cp_pos = {TBL_CP_POS};
      bins res_pos = {TBL_RES_POS};
      bins fi_taps = {TBL_FI_TAPS};
      bins miso_ref = {TBL_MISO_REF};
    }
    cp_run: coverpoint table_run {
      bins stopped = {1'b0};
      bins running = {1'b1};
    }
    x_table_run: cross cp_table, cp_run;
  endgroup

  cg_table cov_table = new;

  always @(posedge clk) begin
    if (rst_n && tbl_req) cov_table.sample(tbl_id, run);
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

endmodule
