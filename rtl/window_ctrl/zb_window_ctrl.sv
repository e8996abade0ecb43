// =============================================================================
// zb_window_ctrl.sv : guard correlator, symbol timer and FFT windows
// =============================================================================

module zb_window_ctrl
  import zb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  zb_cfg_t                   cfg_i,
    input  logic                      td_valid_i,
    input  zb_td_t                    td_i,
    // acquisition from a decoded P1
    input  logic                      acq_start_i,
    input  zb_p1_res_t                acq_p1_i,
    input  logic                      timer_stop_i,
    // grid restart at a P1 peak with the guard already known
    input  logic                      anchor_valid_i,
    input  logic          [SidxW-1:0] anchor_end_i,
    input  zb_fft_size_e              anchor_fft_i,
    input  zb_guard_e                 anchor_guard_i,
    // the anchored grid continues the running one and keeps its placement
    input  logic                      anchor_keep_i,
    output logic                      guard_valid_o,
    output zb_guard_res_t             guard_o,
    // symbol plan from the frame controller, one descriptor per slot
    input  logic                      plan_valid_i,
    output logic                      plan_ready_o,
    input  zb_sym_desc_t              plan_i,
    // slot boundaries
    output logic                      tick_valid_o,
    output zb_tick_t                  tick_o,
    // FFT windows
    output logic                      win_valid_o,
    output zb_win_cmd_t               win_o,
    // TD stream of the FFT, delayed past the anchor decision
    output logic                      fft_td_valid_o,
    output zb_td_t                    fft_td_o,
    // grid values of the channel estimator
    input  logic                      dp_valid_i,
    input  zb_dp_tap_t                dp_i,
    // aux transform lent by the P1 detector
    output zb_aux_req_t               aux_o,
    input  zb_aux_rsp_t               aux_i,
    // timing loop of pilot tracking settled
    input  logic                      settled_i,
    // status for the frame controller
    output zb_win_stat_t              stat_o
);

  `include "zb_assert.svh"

  localparam int SlotW = 17;
  localparam int GuardW = 14;
  // covers the clocks from an anchor to its first window command
  localparam logic [SidxW-1:0] AnchorMargin = 32'd4;
  localparam int AnchorLead = 4;
  localparam int AnchorAdvanceCap = 128;

  // ===========================================================================
  // Guard search
  // ===========================================================================
  logic                       search_start;
  logic                       search_abort;
  logic                       guard_done;
  zb_guard_res_t              guard_res;
  logic          [ SidxW-1:0] first_start;
  logic          [ SlotW-1:0] symbol_len;
  zb_win_stat_t               guard_stat;
  logic                       prefix_valid;
  logic signed   [ MoveW-1:0] prefix_mean;
  logic                       place_valid;
  logic          [GuardW-1:0] place_advance;
  logic          [GuardW-1:0] place_zone_advance;

  // a stop in the cycle of a start wins
  assign search_start = acq_start_i && !timer_stop_i;
  assign search_abort = timer_stop_i;

  zb_guard_corr u_guard_corr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .td_valid_i          (td_valid_i),
      .td_i                (td_i),
      .start_i             (search_start),
      .abort_i             (search_abort),
      .keep_i              (anchor_valid_i && anchor_keep_i),
      .p1_i                (acq_p1_i),
      .done_o              (guard_done),
      .result_o            (guard_res),
      .first_start_o       (first_start),
      .symbol_len_o        (symbol_len),
      .place_valid_o       (place_valid),
      .place_advance_o     (place_advance),
      .place_zone_advance_o(place_zone_advance),
      .tick_valid_i        (tick_valid_o),
      .tick_i              (tick_o),
      .loss_syms_i         (cfg_i.loss_syms),
      .loss_thresh_i       (cfg_i.loss_threshold),
      .stat_o              (guard_stat),
      .prefix_valid_o      (prefix_valid),
      .prefix_mean_o       (prefix_mean)
  );

  // ===========================================================================
  // FFT sample delay
  // ===========================================================================
  // The FFT sees every sample FftDelay samples late, so the window of P2
  // symbol 0 after an anchor is still ahead of it wherever the P1 lies.
  localparam logic [SidxW-1:0] FftDelay = 32'd256;

  zb_window_delay #(
      .DelaySamples(int'(FftDelay))
  ) u_fft_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .td_valid_i(td_valid_i),
      .td_i      (td_i),
      .td_valid_o(fft_td_valid_o),
      .td_o      (fft_td_o)
  );

  // ===========================================================================
  // Anchor from a P1 peak
  // ===========================================================================
  logic          [ SidxW-1:0] fft_idx_q;
  logic          [GuardW-1:0] anchor_guard_len;
  logic          [GuardW-1:0] anchor_advance_max;
  logic          [GuardW-1:0] anchor_advance;
  logic          [ SlotW-1:0] anchor_symbol_len;
  logic signed   [ SidxW-1:0] anchor_lead;
  logic                       anchor_late;
  logic                       anchor_done_q;
  zb_guard_res_t              anchor_res_q;
  zb_guard_res_t              anchor_res;
  logic          [ SidxW-1:0] anchor_start;
  logic          [ SlotW-1:0] anchor_len_q;
  logic          [GuardW-1:0] anchor_plain_adv_q;
  logic          [GuardW-1:0] anchor_keep_adv_q;
  logic                       anchor_keep_q;
  logic                       anchor_done;
  logic                       anchor_keep;
  logic signed   [ MoveW-1:0] anchor_plain_off;
  logic signed   [ MoveW-1:0] anchor_keep_off;
  logic signed   [ SidxW-1:0] anchor_gap_q;
  logic signed   [ MoveW-1:0] anchor_plain_off_q;
  logic signed   [ MoveW-1:0] anchor_keep_off_q;
  logic signed   [ SidxW-1:0] anchor_plain_lead;
  logic signed   [ SidxW-1:0] anchor_keep_lead;
  logic                       anchor_keep_fit;
  logic          [GuardW-1:0] anchor_start_adv;
  logic          [GuardW-1:0] advance;
  logic signed   [ MoveW-1:0] offset;

  // last sample that the FFT has seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_idx_q <= '0;
    end else if (td_valid_i) begin
      fft_idx_q <= td_i.idx - FftDelay;
    end
  end

  assign anchor_guard_len = guard_len(anchor_fft_i, anchor_guard_i);
  // A trial snapped to an old slot boundary can anchor up to G + 32 samples
  // behind its own P1 end, so the advance is also held to 128 samples to keep
  // the window of P2 symbol 0 ahead of the delayed FFT stream.
  assign anchor_advance_max = ((anchor_guard_len >> 1) > GuardW'(AnchorAdvanceCap)) ?
      GuardW'(AnchorAdvanceCap) : (anchor_guard_len >> 1);
  assign anchor_advance = (GuardW'(cfg_i.win_advance) > anchor_advance_max) ?
      anchor_advance_max : GuardW'(cfg_i.win_advance);
  assign anchor_symbol_len = (SlotW'(1) << fft_log2(anchor_fft_i)) + SlotW'(anchor_guard_len);

  // a kept grid keeps its advance and placement offset, so its first window
  // lies where the running grid would have put it
  assign anchor_keep = anchor_valid_i && anchor_keep_i && !acq_start_i;
  // window of symbol 0 against the P1 end, G - A and G - A - Dt
  assign anchor_plain_off = MoveW'(anchor_guard_len) - MoveW'(anchor_advance);
  assign anchor_keep_off = MoveW'(anchor_guard_len) - MoveW'(advance) - offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_done_q <= 1'b0;
      anchor_res_q <= '0;
      anchor_gap_q <= '0;
      anchor_plain_off_q <= '0;
      anchor_keep_off_q <= '0;
      anchor_len_q <= '0;
      anchor_plain_adv_q <= '0;
      anchor_keep_adv_q <= '0;
      anchor_keep_q <= 1'b0;
    end else begin
      anchor_done_q <= anchor_valid_i;
      if (anchor_valid_i) begin
        anchor_keep_q <= anchor_keep;
        anchor_res_q.guard <= anchor_guard_i;
        anchor_res_q.found <= 1'b1;
        anchor_res_q.grid_start <= anchor_end_i;
        anchor_gap_q <= $signed(anchor_end_i - fft_idx_q);
        anchor_plain_off_q <= anchor_plain_off;
        anchor_keep_off_q <= anchor_keep_off;
        anchor_len_q <= anchor_symbol_len;
        anchor_plain_adv_q <= anchor_advance;
        anchor_keep_adv_q <= advance;
      end
    end
  end

  // The first symbol is chosen in the clock after the anchor, from the
  // values taken with it, to keep the anchor inputs off the long compare.
  // The anchor follows the P1 end by about 75 samples, and by the echo delay
  // more under an echo, so the window of symbol 0 is normally still ahead of
  // the FFT.
  assign anchor_plain_lead = anchor_gap_q + SidxW'(anchor_plain_off_q);
  assign anchor_keep_lead = anchor_gap_q + SidxW'(anchor_keep_off_q);

  // A kept placement that can no longer window P2 symbol 0 is dropped, and
  // the grid starts as a plain anchor. This follows a short FEF at a long
  // guard, where the FEF P1 is resolved late against the next P1 end.
  assign anchor_keep_fit = anchor_keep_q && (anchor_keep_lead > $signed(AnchorMargin));
  assign anchor_lead = anchor_keep_fit ? anchor_keep_lead : anchor_plain_lead;
  assign anchor_late = !anchor_keep_fit && (anchor_plain_lead <= $signed(AnchorMargin));
  assign anchor_start_adv = anchor_keep_fit ? anchor_keep_adv_q : anchor_plain_adv_q;
  assign anchor_start = anchor_late ? anchor_res_q.grid_start + SidxW'(anchor_len_q) :
      anchor_res_q.grid_start;

  always_comb begin
    anchor_res = anchor_res_q;
    anchor_res.first_sym = anchor_late ? SymW'(1) : '0;
  end

  assign anchor_done = anchor_done_q && !timer_stop_i && !acq_start_i;

  assign guard_valid_o = guard_done || anchor_done;
  assign guard_o = anchor_done ? anchor_res : guard_res;

  // ===========================================================================
  // Symbol timer
  // ===========================================================================
  logic                      timer_start;
  logic                      timer_stop;
  logic         [GuardW-1:0] search_guard_len;
  logic         [GuardW-1:0] start_advance;
  logic                      keep_start;
  logic signed  [ MoveW-1:0] ref_offset;
  logic signed  [ MoveW-1:0] ref_next;
  // move and placed serve the unit test of the placement alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [ MoveW-1:0] move;
  logic                      placed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      timer_run;
  zb_sym_desc_t              timer_last;
  logic                      relatch;
  logic         [  SeqW-1:0] next_seq;
  logic                      ref_pending;
  logic         [GuardW-1:0] zone_advance_q;

  assign timer_start = (guard_done && guard_res.found) || anchor_done;
  assign timer_stop = timer_stop_i || acq_start_i;
  assign keep_start = anchor_done && anchor_keep_fit;

  // An anchored grid keeps its advance from the start. A searched grid sends
  // no window until the guard correlator has placed it from the prefixes
  // after the decision, and holds the middle of the guard until then.
  assign search_guard_len = guard_len(s2_fft(acq_p1_i.s2[3:1]), guard_res.guard);
  assign start_advance = anchor_done ? anchor_start_adv : (search_guard_len >> 1);

  zb_symbol_timer u_symbol_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .td_valid_i     (td_valid_i),
      .td_idx_i       (td_i.idx),
      .start_i        (timer_start),
      .first_start_i  (anchor_done ? anchor_start : first_start),
      .symbol_len_i   (anchor_done ? anchor_len_q : symbol_len),
      .advance_i      (start_advance),
      .ready_i        (anchor_done),
      .stop_i         (timer_stop),
      .place_valid_i  (place_valid && !anchor_done),
      .place_advance_i(place_advance),
      .plan_valid_i   (plan_valid_i),
      .plan_ready_o   (plan_ready_o),
      .plan_i         (plan_i),
      .tick_valid_o   (tick_valid_o),
      .tick_o         (tick_o),
      .win_valid_o    (win_valid_o),
      .win_o          (win_o),
      .offset_i       (offset),
      .ref_offset_i   (ref_offset),
      .ref_next_i     (ref_next),
      .ref_pending_i  (ref_pending),
      .run_o          (timer_run),
      .last_o         (timer_last),
      .relatch_o      (relatch),
      .next_seq_o     (next_seq),
      .advance_o      (advance)
  );

  // The end of the quiet span is the advance of a window that starts on the
  // earliest path. An anchored grid has no quiet span and puts that window 4
  // samples before the end of the guard of the P1 end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_advance_q <= '0;
    end else if (!timer_stop) begin
      if (timer_start && !keep_start) begin
        zone_advance_q <= anchor_done ? GuardW'(AnchorLead) : (search_guard_len >> 1);
      end else if (place_valid && !anchor_done) begin
        zone_advance_q <= place_zone_advance;
      end
    end
  end

  // ===========================================================================
  // Delay profile and placement
  // ===========================================================================
  logic                    restart;
  logic                    keep_place;
  logic                    res_valid;
  zb_dp_res_t              res;
  logic                    profile_abort;
  logic                    profile_done;
  logic signed [MoveW-1:0] path_first;
  logic signed [MoveW-1:0] path_last;

  assign restart = timer_start || timer_stop;
  // both halves of a kept anchor, the stop with it and the start after it
  assign keep_place = anchor_keep || keep_start;

  zb_delay_profile u_delay_profile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .dp_valid_i    (dp_valid_i),
      .dp_i          (dp_i),
      .run_i         (timer_run),
      .settled_i     (settled_i),
      .last_i        (timer_last),
      .restart_i     (restart),
      .relatch_i     (relatch),
      .next_seq_i    (next_seq),
      .prefix_valid_i(prefix_valid),
      .prefix_mean_i (prefix_mean),
      .advance_i     (advance),
      .ref_offset_i  (ref_offset),
      .aux_o         (aux_o),
      .aux_i         (aux_i),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .abort_o       (profile_abort)
  );

  zb_win_place u_win_place (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .keep_i        (keep_place),
      .relatch_i     (relatch),
      .advance_i     (advance),
      .zone_advance_i(zone_advance_q),
      .miso_i        (plan_i.miso),
      .hold_i        (cfg_i.hold_window),
      .res_valid_i   (res_valid),
      .res_i         (res),
      .offset_o      (offset),
      .ref_offset_o  (ref_offset),
      .ref_next_o    (ref_next),
      .move_o        (move),
      .placed_o      (placed),
      .ref_pending_o (ref_pending),
      .done_o        (profile_done),
      .path_first_o  (path_first),
      .path_last_o   (path_last)
  );

  always_comb begin
    stat_o               = guard_stat;
    stat_o.profile_done  = profile_done;
    stat_o.profile_abort = profile_abort;
    stat_o.path_first    = path_first;
    stat_o.path_last     = path_last;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic             td_seen_q;
  logic [SidxW-1:0] td_last_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_seen_q     <= 1'b0;
      td_last_idx_q <= '0;
    end else if (td_valid_i) begin
      td_seen_q     <= 1'b1;
      td_last_idx_q <= td_i.idx;
    end
  end

  `ZB_ASSERT(td_idx_step, td_valid_i && td_seen_q |-> td_i.idx == td_last_idx_q + 1'b1)
`endif

  `ZB_ASSERT(td_spacing, td_valid_i |=> !td_valid_i [* 4])
  // a stop or a new acquisition may withdraw the offered descriptor
  `ZB_ASSERT(
      plan_hold,
      plan_valid_i && !plan_ready_o && !timer_stop_i && !acq_start_i |=> plan_valid_i && $stable
      (plan_i))
  `ZB_ASSERT_KNOWN(guard_valid_known, guard_valid_o)
  `ZB_ASSERT_NEVER(anchor_and_guard, anchor_done && guard_done)
  // the anchor arrives with the stop that flushes the timer and the search
  `ZB_ASSERT(anchor_with_stop, anchor_valid_i |-> timer_stop_i)
  // a kept grid continues a running grid of its own mode
  `ZB_ASSERT(
      anchor_keep_running,
      anchor_keep |-> timer_run && timer_last.fft_size == anchor_fft_i && timer_last.guard == anchor_guard_i)
  // one symbol always covers the decision latency
  `ZB_ASSERT(anchor_lead_bound, anchor_done_q |-> anchor_lead > -$signed(SidxW'(anchor_len_q)))
  `ZB_ASSERT_KNOWN(plan_ready_known, plan_ready_o)
  `ZB_ASSERT_NEVER(profile_done_and_abort, stat_o.profile_done && stat_o.profile_abort)
  `ZB_ASSERT(aux_req_only_running, aux_o.req |-> timer_run || $past(timer_run))

endmodule
