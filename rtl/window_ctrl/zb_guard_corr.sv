// =============================================================================
// zb_guard_corr.sv : guard search, placement and prefix tracking
// =============================================================================

module zb_guard_corr
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int BufDepth = BuildLarge ? 4096 : 2048,
    localparam int SlotW    = 17
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          td_valid_i,
    input  zb_td_t                        td_i,
    input  logic                          start_i,
    input  logic                          abort_i,
    // a stop that comes with an anchor continuing the grid
    input  logic                          keep_i,
    // only end_idx and s2 of the P1 result are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_p1_res_t                    p1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          done_o,
    output zb_guard_res_t                 result_o,
    output logic          [    SidxW-1:0] first_start_o,
    output logic          [    SlotW-1:0] symbol_len_o,
    // advance of the first windows, measured after the decision
    output logic                          place_valid_o,
    output logic          [GuardLenW-1:0] place_advance_o,
    output logic          [GuardLenW-1:0] place_zone_advance_o,
    // tracking of every symbol prefix on the timer grid
    input  logic                          tick_valid_i,
    input  zb_tick_t                      tick_i,
    input  logic          [          7:0] loss_syms_i,
    input  logic          [  MetricW-1:0] loss_thresh_i,
    output zb_win_stat_t                  stat_o,
    output logic                          prefix_valid_o,
    output logic signed   [    MoveW-1:0] prefix_mean_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths and search constants
  // ===========================================================================
  localparam int CountW = 4;
  localparam int FirstSym = 2;
  localparam int CompareLong = 7;
  localparam int CompareShort = 3;
  // samples between the last term and the first boundary the timer may take
  localparam logic [SidxW-1:0] DecideMargin = 64;

  // ===========================================================================
  // Mode helpers
  // ===========================================================================
  function automatic logic [2:0] longest_guard(logic [NumGuards-1:0] mask);
    logic [2:0] longest;
    longest = '0;
    for (int g = 0; g < NumGuards; g++) begin
      if (mask[g]) begin
        longest = 3'(g);
      end
    end
    return longest;
  endfunction

  // every window of one symbol must fit the buffer at this stride
  function automatic logic [StrideLogW-1:0] stride_log2(logic [17:0] span);
    for (int s = 0; s < 4; s++) begin
      if (32'(span) <= (BufDepth << s)) begin
        return StrideLogW'(s);
      end
    end
    return StrideLogW'(4);
  endfunction

  // ===========================================================================
  // Search parameters
  // ===========================================================================
  zb_fft_size_e                 start_size;
  logic         [NumGuards-1:0] start_mask;
  logic         [          2:0] start_longest;
  logic         [         17:0] start_span;
  logic         [   CountW-1:0] start_compare;
  logic         [    SlotW-1:0] start_sym_len  [NumGuards];
  logic         [    SlotW-1:0] start_max_len;
  logic         [    SidxW-1:0] start_freeze;
  logic         [ LagSpanW-1:0] start_lag_span;

  assign start_size = s2_fft(p1_i.s2[3:1]);
  assign start_mask = s2_guard_mask(p1_i.s2[3:1]);
  assign start_longest = longest_guard(start_mask);
  assign start_compare = (start_mask == '1) ? CountW'(CompareLong) : CountW'(CompareShort);
  assign start_max_len = start_sym_len[start_longest];
  // one lag each side per 16K of FFT length
  assign start_lag_span = LagSpanW'((32'd1 << fft_log2(start_size)) >> 14);

  always_comb begin
    start_span = '0;
    for (int g = 0; g < NumGuards; g++) begin
      if (start_mask[g]) begin
        start_span = start_span + (18'(guard_len(start_size, zb_guard_e'(g))) << 1);
      end
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_start_len
    assign start_sym_len[g] = (SlotW'(1) << fft_log2(
        start_size
    )) + SlotW'(guard_len(
        start_size, zb_guard_e'(g)
    ));
  end

  // the last term has partner offset (FirstSym + C + 1) (N + Gmax) - s
  always_comb begin
    if (start_compare == CountW'(CompareLong)) begin
      start_freeze = (SidxW'(start_max_len) << 3) + (SidxW'(start_max_len) << 1);
    end else begin
      start_freeze = (SidxW'(start_max_len) << 2) + (SidxW'(start_max_len) << 1);
    end
    start_freeze = start_freeze + DecideMargin;
  end

  zb_fft_size_e                  size_q;
  logic         [ NumGuards-1:0] mask_q;
  logic         [     SidxW-1:0] end_q;
  logic         [           2:0] longest_q;
  logic         [StrideLogW-1:0] stride_log_q;
  logic         [    CountW-1:0] last_sym_q;
  logic         [     SidxW-1:0] freeze_q;
  logic         [  LagSpanW-1:0] lag_span_q;
  logic         [     SidxW-1:0] fft_len;
  logic         [ GuardLenW-1:0] stride;
  logic         [ GuardLenW-1:0] glen         [NumGuards];
  logic         [     SlotW-1:0] sym_len      [NumGuards];

  assign fft_len = SidxW'(1'b1) << fft_log2(size_q);
  assign stride  = GuardLenW'(1) << stride_log_q;

  for (genvar g = 0; g < NumGuards; g++) begin : g_len
    assign glen[g] = guard_len(size_q, zb_guard_e'(g));
    assign sym_len[g] = SlotW'(fft_len) + SlotW'(glen[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q       <= FFT_1K;
      mask_q       <= '0;
      end_q        <= '0;
      longest_q    <= '0;
      stride_log_q <= '0;
      last_sym_q   <= '0;
      freeze_q     <= '0;
      lag_span_q   <= '0;
    end else if (start_i) begin
      size_q       <= start_size;
      mask_q       <= start_mask;
      end_q        <= p1_i.end_idx;
      longest_q    <= start_longest;
      stride_log_q <= stride_log2(start_span);
      last_sym_q   <= CountW'(FirstSym) + start_compare;
      freeze_q     <= start_freeze;
      lag_span_q   <= start_lag_span;
    end
  end

  // ===========================================================================
  // Lag trial term shift
  // ===========================================================================
  // 2**shift is the largest power of two not above G / s of the shortest
  // candidate whose trial window holds the term, and floor(log2 G) is
  // log2 N less guard_log.
  function automatic logic [TrialShiftW-1:0] guard_log(int g);
    case (g)
      0:       return TrialShiftW'(7);
      1:       return TrialShiftW'(5);
      2, 3:    return TrialShiftW'(4);
      4, 5:    return TrialShiftW'(3);
      default: return TrialShiftW'(2);
    endcase
  endfunction

  logic [TrialShiftW-1:0] window_log;
  logic [TrialShiftW-1:0] trial_shift[NumGuards];

  assign window_log = TrialShiftW'(fft_log2(size_q)) - TrialShiftW'(stride_log_q);

  for (genvar g = 0; g < NumGuards; g++) begin : g_shift
    assign trial_shift[g] = window_log - guard_log(g);
  end

  // ===========================================================================
  // Sample and offset registers
  // ===========================================================================
  logic                    busy_q;
  logic                    s1_valid_q;
  logic signed [  TdW-1:0] s1_re_q;
  logic signed [  TdW-1:0] s1_im_q;
  logic        [SidxW-1:0] s1_idx_q;
  logic                    s2_valid_q;
  logic signed [  TdW-1:0] s2_re_q;
  logic signed [  TdW-1:0] s2_im_q;
  logic        [SidxW-1:0] offset_q;
  logic        [SidxW-1:0] partner_q;
  logic signed [      2:0] lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= td_valid_i;
      s2_valid_q <= s1_valid_q && busy_q && !start_i && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (td_valid_i) begin
      s1_re_q  <= td_i.re;
      s1_im_q  <= td_i.im;
      s1_idx_q <= td_i.idx;
    end
    if (s1_valid_q) begin
      s2_re_q   <= s1_re_q;
      s2_im_q   <= s1_im_q;
      offset_q  <= s1_idx_q - end_q;
      partner_q <= s1_idx_q - end_q - fft_len - SidxW'(lag_q);
    end
  end

  // ===========================================================================
  // Search state
  // ===========================================================================
  // The search stays busy after the decision until the last placement term
  // of the chosen guard, or ends with it when no guard is found.
  logic                 metric_valid;
  logic                 metric_found;
  logic [          2:0] metric_guard;
  logic                 first_q;
  logic                 frozen_q;
  logic                 chosen_valid_q;
  logic [          2:0] chosen_q;
  logic                 offset_neg;
  logic                 late;
  logic                 decided;
  logic                 finish;
  logic                 place_done;
  logic                 active;
  logic                 trial_en_q;
  logic                 lag_valid;
  logic [LagIndexW-1:0] lag_index;

  assign offset_neg = offset_q[SidxW-1];
  // the windows of symbol 2 start at 2N + G(g) at the earliest
  assign late = s2_valid_q && first_q && !offset_neg && (offset_q >= (fft_len << 1));
  assign active = s2_valid_q && busy_q && !late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      first_q        <= 1'b0;
      frozen_q       <= 1'b0;
      chosen_valid_q <= 1'b0;
      chosen_q       <= '0;
      trial_en_q     <= 1'b0;
      lag_q          <= '0;
    end else if (abort_i || start_i) begin
      busy_q         <= start_i && !abort_i;
      first_q        <= 1'b1;
      frozen_q       <= 1'b0;
      chosen_valid_q <= 1'b0;
      trial_en_q     <= start_i && (start_lag_span != '0);
      lag_q          <= start_i ? 3'(start_lag_span) : '0;
    end else begin
      // a search that starts at offset N or later may have missed trial
      // samples, so it makes no trial and keeps the lag 0
      if (s2_valid_q && first_q && !offset_neg && offset_q >= fft_len) begin
        trial_en_q <= 1'b0;
        lag_q      <= '0;
      end
      if (lag_valid) begin
        lag_q <= 3'(lag_span_q) - lag_index;
      end
      if (late || (decided && !metric_found) || place_done) begin
        busy_q <= 1'b0;
      end
      if (decided && metric_found) begin
        chosen_valid_q <= 1'b1;
        chosen_q       <= metric_guard;
      end
      if (s2_valid_q) begin
        first_q <= 1'b0;
        if (!offset_neg && offset_q >= freeze_q) begin
          frozen_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Candidate and placement windows
  // ===========================================================================
  logic [    SidxW-1:0] start_base  [NumGuards];
  logic [    SidxW-1:0] start_grid  [NumGuards];
  logic                 win_wr;
  logic                 win_rd;
  logic [NumGuards-1:0] cand_add;
  logic [NumGuards-1:0] cand_main;
  logic [NumGuards-1:0] cand_ref;
  logic                 cand_last;
  logic                 place;
  logic                 place_load;
  logic                 place_last;
  logic [PlaceBinW-1:0] place_bin;
  logic [    SidxW-1:0] pick_grid;
  logic [     SymW-1:0] pick_sym;
  logic                 trial;
  logic                 trial_last;
  logic [          2:0] trial_guard;

  for (genvar g = 0; g < NumGuards; g++) begin : g_start
    assign start_base[g] = SidxW'(start_sym_len[g]) + (SidxW'(1'b1) << fft_log2(start_size));
    assign start_grid[g] = SidxW'(start_sym_len[g]) << 1;
  end

  zb_guard_cand u_cand (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .busy_i        (busy_q),
      .active_i      (active),
      .offset_i      (offset_q),
      .partner_i     (partner_q),
      .mask_i        (mask_q),
      .fft_len_i     (fft_len),
      .stride_i      (stride),
      .glen_i        (glen),
      .sym_len_i     (sym_len),
      .last_sym_i    (last_sym_q),
      .freeze_i      (freeze_q),
      .start_base_i  (start_base),
      .start_grid_i  (start_grid),
      .longest_i     (longest_q),
      .trial_en_i    (trial_en_q),
      .chosen_valid_i(chosen_valid_q),
      .chosen_i      (chosen_valid_q ? chosen_q : metric_guard),
      .win_wr_o      (win_wr),
      .win_rd_o      (win_rd),
      .add_o         (cand_add),
      .main_o        (cand_main),
      .ref_o         (cand_ref),
      .last_o        (cand_last),
      .place_o       (place),
      .place_load_o  (place_load),
      .place_last_o  (place_last),
      .place_bin_o   (place_bin),
      .trial_o       (trial),
      .trial_last_o  (trial_last),
      .trial_guard_o (trial_guard),
      .pick_grid_o   (pick_grid),
      .pick_sym_o    (pick_sym)
  );

  assign place_done = active && place && place_last;

  // ===========================================================================
  // Tracking windows
  // ===========================================================================
  logic                  track_valid;
  logic                  track_wr;
  logic                  track_rd;
  logic                  track_ptr_reset;
  logic                  track_first;
  logic                  track_last;
  logic                  track_keep;
  logic [ TrackBinW-1:0] track_bin;
  logic [ GuardLenW-1:0] track_glen;
  logic [StrideLogW-1:0] track_stride_log;

  zb_guard_track_win u_track_win (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .abort_i     (abort_i),
      .busy_i      (busy_q),
      .tick_valid_i(tick_valid_i),
      .tick_i      (tick_i),
      .s1_valid_i  (s1_valid_q),
      .s1_idx_i    (s1_idx_q),
      .valid_o     (track_valid),
      .wr_o        (track_wr),
      .rd_o        (track_rd),
      .ptr_reset_o (track_ptr_reset),
      .first_o     (track_first),
      .last_o      (track_last),
      .keep_o      (track_keep),
      .bin_o       (track_bin),
      .glen_o      (track_glen),
      .stride_log_o(track_stride_log)
  );

  // ===========================================================================
  // Buffer and products
  // ===========================================================================
  zb_guard_tag_t             tag;
  logic                      flush;
  logic                      term_valid;
  zb_guard_tag_t             term_tag;
  logic signed   [TermW-1:0] term_re;
  logic signed   [TermW-1:0] term_im;
  logic          [TermW-1:0] term_energy;

  assign flush = start_i || abort_i;

  always_comb begin
    tag             = '0;
    tag.add         = s2_valid_q ? (cand_add | NumGuards'(trial)) : '0;
    tag.trial       = s2_valid_q && trial;
    tag.trial_last  = trial_last;
    tag.trial_shift = trial_shift[trial_guard];
    tag.main        = trial ? '0 : cand_main;
    tag.ref_sym     = trial ? '0 : cand_ref;
    tag.last        = s2_valid_q && cand_last;
    tag.track       = track_valid;
    tag.track_first = track_first;
    tag.track_last  = track_last;
    tag.track_keep  = track_keep;
    tag.track_bin   = track_bin;
    tag.place       = active && place;
    tag.place_load  = place_load;
    tag.place_last  = place_last;
    tag.place_bin   = place_bin;
  end

  zb_guard_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .ptr_reset_i  (track_ptr_reset),
      .lag_span_i   (lag_span_q),
      .s2_valid_i   (s2_valid_q || track_valid),
      .wr_i         (win_wr || track_wr),
      .rd_i         (win_rd || track_rd),
      .s2_re_i      (s2_re_q),
      .s2_im_i      (s2_im_q),
      .tag_i        (tag),
      .term_valid_o (term_valid),
      .term_tag_o   (term_tag),
      .term_re_o    (term_re),
      .term_im_o    (term_im),
      .term_energy_o(term_energy)
  );

  // ===========================================================================
  // Candidate metrics, decision and placement
  // ===========================================================================
  zb_guard_metric u_metric (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (flush),
      .mask_i              (mask_q),
      .lag_span_i          (lag_span_q),
      .term_valid_i        (term_valid),
      .term_tag_i          (term_tag),
      .term_re_i           (term_re),
      .term_im_i           (term_im),
      .term_energy_i       (term_energy),
      .result_valid_o      (metric_valid),
      .result_found_o      (metric_found),
      .result_guard_o      (metric_guard),
      .lag_valid_o         (lag_valid),
      .lag_index_o         (lag_index),
      .place_glen_i        (glen[chosen_q]),
      .place_fine_i        ((stride << 4) <= glen[chosen_q]),
      .place_valid_o       (place_valid_o),
      .place_advance_o     (place_advance_o),
      .place_zone_advance_o(place_zone_advance_o),
      .loss_clear_i        (start_i),
      .track_glen_i        (track_glen),
      .track_stride_log_i  (track_stride_log),
      .loss_syms_i         (loss_syms_i),
      .loss_thresh_i       (loss_thresh_i),
      .stat_o              (stat_o),
      .prefix_clear_i      (start_i || (abort_i && !keep_i)),
      .prefix_valid_o      (prefix_valid_o),
      .prefix_mean_o       (prefix_mean_o)
  );

  assign decided = busy_q && metric_valid;
  assign finish  = decided || late;

  // ===========================================================================
  // Result
  // ===========================================================================
  logic                      done_q;
  zb_guard_res_t             result_q;
  logic          [SidxW-1:0] result_grid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      result_q      <= '0;
      result_grid_q <= '0;
    end else begin
      done_q <= finish && !flush;
      if (finish && !flush) begin
        result_q.grid_start <= end_q;
        if (decided && metric_found) begin
          result_q.found     <= 1'b1;
          result_q.guard     <= zb_guard_e'(metric_guard);
          result_q.first_sym <= pick_sym;
          result_grid_q      <= pick_grid;
        end else begin
          result_q.found     <= 1'b0;
          result_q.guard     <= GI_1_128;
          result_q.first_sym <= '0;
          result_grid_q      <= '0;
        end
      end
    end
  end

  assign symbol_len_o = sym_len[result_q.guard];
  assign first_start_o = result_q.grid_start + result_grid_q;
  assign done_o = done_q;
  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(decide_after_freeze, decided && frozen_q)
  `ZB_ASSERT_KNOWN(done_known, done_o)
  `ZB_ASSERT_NEVER(track_during_search, track_valid && s2_valid_q)
  `ZB_ASSERT_NEVER(place_outside_search, place_valid_o && busy_q && !chosen_valid_q)

endmodule
