// =============================================================================
// zb_pilot_track.sv : common phase, sampling offset and loop steering
// =============================================================================

module zb_pilot_track
  import zb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // the NCO word, the ratio and the loop hold are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // carrier stream tap, never stalls the stream
    input  logic                        fd_valid_i,
    input  logic                        fd_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_fd_beat_t                 fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // carrier class from the channel estimator, one clock after the beat
    input  logic                        tag_valid_i,
    input  zb_car_tag_t                 tag_i,
    // differential sums of symbols without continual pilots
    input  logic                        diff_valid_i,
    input  zb_diff_t                    diff_i,
    // common phase per symbol
    output logic                        cpe_valid_o,
    output zb_cpe_t                     cpe_o,
    // acquisition offsets from the P1 detector
    input  logic                        frac_valid_i,
    input  logic signed    [PhaseW-1:0] frac_i,
    input  logic                        frac_en_i,
    input  logic                        int_valid_i,
    input  logic signed    [       7:0] int_off_i,
    // slot boundaries
    input  logic                        acq_start_i,
    input  logic                        tick_valid_i,
    // boundaries matter here, and the sequence number of their descriptors
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_tick_t                    tick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // steering of input conditioning
    output logic           [RatioW-1:0] ratio_o,
    output logic                        ratio_load_o,
    output logic signed    [  NcoW-1:0] nco_freq_o,
    output logic                        nco_load_o,
    // residual integer carrier slip
    output zb_track_stat_t              stat_o,
    // recent slopes small enough for time interpolation
    output logic                        timing_settled_o
);

  `include "zb_assert.svh"

  import zb_pilot_track_pkg::*;

  // ===========================================================================
  // Continual pilot sum
  // ===========================================================================
  logic                    rec_valid;
  zb_cpe_kind_e            rec_kind;
  logic                    rec_adjacent;
  logic         [SeqW-1:0] rec_seq;
  logic signed  [PowW-1:0] rec_re;
  logic signed  [PowW-1:0] rec_im;
  logic signed  [PowW-1:0] rec_step_re;
  logic signed  [PowW-1:0] rec_step_im;
  logic         [PowW-1:0] rec_norm;
  logic         [PowW-1:0] rec_coh;
  zb_fft_size_e            rec_size;

  zb_cp_sum u_cp_sum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fd_valid_i    (fd_valid_i),
      .fd_ready_i    (fd_ready_i),
      .fd_i          (fd_i),
      .tag_valid_i   (tag_valid_i),
      .tag_i         (tag_i),
      .rec_valid_o   (rec_valid),
      .rec_kind_o    (rec_kind),
      .rec_adjacent_o(rec_adjacent),
      .rec_seq_o     (rec_seq),
      .rec_re_o      (rec_re),
      .rec_im_o      (rec_im),
      .rec_step_re_o (rec_step_re),
      .rec_step_im_o (rec_step_im),
      .rec_norm_o    (rec_norm),
      .rec_coh_o     (rec_coh),
      .rec_size_o    (rec_size)
  );

  // ===========================================================================
  // Common phase and slope
  // ===========================================================================
  logic                      delta_valid;
  logic signed  [PhaseW-1:0] delta;
  logic                      slope_valid;
  logic signed  [SlopeW-1:0] slope;
  logic                      coherent;
  zb_fft_size_e              size;

  zb_cpe_phase u_cpe_phase (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_valid_i   (rec_valid),
      .rec_kind_i    (rec_kind),
      .rec_adjacent_i(rec_adjacent),
      .rec_seq_i     (rec_seq),
      .rec_re_i      (rec_re),
      .rec_im_i      (rec_im),
      .rec_step_re_i (rec_step_re),
      .rec_step_im_i (rec_step_im),
      .rec_norm_i    (rec_norm),
      .rec_coh_i     (rec_coh),
      .rec_size_i    (rec_size),
      .diff_valid_i  (diff_valid_i),
      .diff_i        (diff_i),
      .cpe_valid_o   (cpe_valid_o),
      .cpe_o         (cpe_o),
      .delta_valid_o (delta_valid),
      .delta_o       (delta),
      .slope_valid_o (slope_valid),
      .slope_o       (slope),
      .coherent_o    (coherent),
      .size_o        (size)
  );

  // ===========================================================================
  // Loop filters
  // ===========================================================================
  logic signed [NcoW-1:0] carrier;
  logic signed [RatioW-1:0] timing;

  // ===========================================================================
  // Loop gate
  // ===========================================================================
  // The loops skip the errors of a symbol whose own sum is not coherent,
  // which holds noise or slipped pilots on either side, and of symbols whose
  // pilots may have slipped. The symbol after a removed slip is gated too,
  // because its sum still pairs it with a slipped symbol. The decision on a
  // slip comes after the errors of a part-slipped symbol, so it restores a
  // checkpoint in the loop filters.
  logic slip_busy;
  logic slip_decided;
  logic slip_moved;
  logic slip_restore_q;
  logic slip_left_q;
  logic sym_gate_q;
  logic slip_gate;
  logic loop_gate;
  logic slip_recorded_q;

  // taken at the decision of each symbol, which falls after its record
  // and before its loop update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_left_q <= 1'b0;
      sym_gate_q  <= 1'b0;
    end else if (slip_decided) begin
      sym_gate_q  <= slip_busy || slip_left_q;
      slip_left_q <= slip_busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_recorded_q <= 1'b0;
    end else if (rec_valid) begin
      slip_recorded_q <= 1'b1;
    end else if (slip_decided) begin
      slip_recorded_q <= 1'b0;
    end
  end

  // one clock after the decision, once the record of its symbol is stored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_restore_q <= 1'b0;
    end else begin
      slip_restore_q <= slip_moved;
    end
  end

  assign slip_gate = slip_busy || slip_left_q;
  assign loop_gate = sym_gate_q || slip_busy || !coherent;

  zb_track_loops u_track_loops (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hold_i        (cfg_i.hold_loops),
      .gate_i        (loop_gate),
      .acq_start_i   (acq_start_i),
      .record_i      (rec_valid),
      .slip_restore_i(slip_restore_q),
      .cfg_ratio_i   (cfg_i.ratio),
      .delta_valid_i (delta_valid),
      .delta_i       (delta),
      .slope_valid_i (slope_valid),
      .slope_i       (slope),
      .size_i        (size),
      .carrier_o     (carrier),
      .timing_o      (timing)
  );

  // ===========================================================================
  // Integer carrier check
  // ===========================================================================
  logic                       slip_apply;
  logic signed [    NcoW-1:0] slip_step;
  logic                       level_valid;
  logic        [CpLevelW-1:0] level;
  logic        [CpLevelW-1:0] level_pend_q;
  logic                       level_pend_valid_q;
  logic        [CpLevelW-1:0] level_ref_q;

  // Reference level of the CP positions, from the newest checked symbol
  // whose slope came from a coherent sum while no slip was held. A winner
  // other than 0 needs half of it at the shifted positions, so that symbols
  // of weak noise inside a fade declare no slip. Neighbouring CPs can make
  // the sum of a moved symbol coherent at a low level, hence the slip term.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_pend_q       <= '0;
      level_pend_valid_q <= 1'b0;
      level_ref_q        <= '0;
    end else begin
      if (level_valid) begin
        level_pend_q       <= level;
        level_pend_valid_q <= 1'b1;
      end else if (slope_valid) begin
        level_pend_valid_q <= 1'b0;
      end
      if (slope_valid && coherent && level_pend_valid_q && !slip_busy) begin
        level_ref_q <= level_pend_q;
      end
    end
  end

  zb_int_check u_int_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hold_i       (cfg_i.hold_loops),
      .fd_valid_i   (fd_valid_i),
      .fd_ready_i   (fd_ready_i),
      .fd_i         (fd_i),
      .tag_valid_i  (tag_valid_i),
      .tag_i        (tag_i),
      .tick_valid_i (tick_valid_i),
      .tick_seq_i   (tick_i.desc.seq),
      .floor_i      (level_ref_q >> 1),
      .decided_o    (slip_decided),
      .level_valid_o(level_valid),
      .level_o      (level),
      .apply_o      (slip_apply),
      .step_o       (slip_step),
      .busy_o       (slip_busy),
      .moved_o      (slip_moved),
      .stat_o       (stat_o)
  );

  // ===========================================================================
  // Timing settled
  // ===========================================================================
  localparam int SettleShift = 3;
  localparam int MeanW = SlopeW + SettleShift;
  localparam int SettleCountW = 4;
  localparam logic [SettleCountW-1:0] SettleSyms = 4'd8;
  localparam logic signed [MeanW-1:0] SettleLimit = MeanW'(2560 << SettleShift);

  logic signed [       MeanW-1:0] slope_mean_q;
  logic signed [         MeanW:0] slope_diff;
  logic signed [       MeanW-1:0] slope_mean_next;
  logic        [SettleCountW-1:0] settle_count_q;

  // mean slope in units of 1/8, the first slope taken whole
  assign slope_diff = ((MeanW + 1)'(slope) <<< SettleShift) - (MeanW + 1)'(slope_mean_q);
  assign slope_mean_next = slope_mean_q + MeanW'(slope_diff >>> SettleShift);

  // slopes measured with the loops held count as well
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_mean_q   <= '0;
      settle_count_q <= '0;
    end else if (slope_valid && !slip_gate) begin
      if (settle_count_q == '0) begin
        slope_mean_q <= MeanW'(slope) <<< SettleShift;
      end else begin
        slope_mean_q <= slope_mean_next;
      end
      if (settle_count_q != SettleSyms) begin
        settle_count_q <= settle_count_q + 1'b1;
      end
    end
  end

  // A slipped symbol's grid shows no path, so while a slip is held the loop
  // is not reported settled and window control profiles no data grid.
  assign timing_settled_o = (settle_count_q == SettleSyms) && (slope_mean_q >= -SettleLimit) &&
      (slope_mean_q <= SettleLimit) && !slip_gate;

  // ===========================================================================
  // Steering
  // ===========================================================================
  zb_loop_steer u_loop_steer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (cfg_i.run),
      .cfg_nco_freq_i(cfg_i.nco_freq),
      .cfg_ratio_i   (cfg_i.ratio),
      .frac_valid_i  (frac_valid_i && frac_en_i),
      .frac_i        (frac_i),
      .int_valid_i   (int_valid_i),
      .int_off_i     (int_off_i),
      .slip_apply_i  (slip_apply),
      .slip_step_i   (slip_step),
      .tick_valid_i  (tick_valid_i),
      .carrier_i     (carrier),
      .timing_i      (timing),
      .ratio_o       (ratio_o),
      .ratio_load_o  (ratio_load_o),
      .nco_freq_o    (nco_freq_o),
      .nco_load_o    (nco_load_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_KNOWN(cpe_valid_known, cpe_valid_o)
  `ZB_ASSERT_KNOWN(loop_gate_known, loop_gate)
  `ZB_ASSERT_KNOWN(nco_load_known, nco_load_o)
  `ZB_ASSERT_NEVER(settle_count_range, settle_count_q > SettleSyms)
  `ZB_ASSERT(retract_after_record, slip_decided |-> slip_recorded_q)

endmodule
