// =============================================================================
// zb_delay_profile.sv : delay profile jobs on the lent aux transform
// =============================================================================

module zb_delay_profile
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // only the delay profile fields and the frame lengths are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // grid values of the channel estimator
    input  logic                     dp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_dp_tap_t               dp_i,
    // timer state
    input  logic                     run_i,
    input  logic                     settled_i,
    input  zb_sym_desc_t             last_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     restart_i,
    input  logic                     relatch_i,
    // window count of the next window
    input  logic         [ SeqW-1:0] next_seq_i,
    // scan reference: prefix mean, advance and phase reference
    input  logic                     prefix_valid_i,
    input  logic signed  [MoveW-1:0] prefix_mean_i,
    input  logic         [     13:0] advance_i,
    input  logic signed  [MoveW-1:0] ref_offset_i,
    // aux transform of the P1 detector
    output zb_aux_req_t              aux_o,
    input  zb_aux_rsp_t              aux_i,
    // result
    output logic                     res_valid_o,
    output zb_dp_res_t               res_o,
    output logic                     abort_o
);

  `include "zb_assert.svh"

  localparam int Bins = 1024;
  localparam int PosW = 10;
  localparam int CountW = 11;
  localparam int GridW = CarW;
  localparam int PowerW = 32;
  localparam int SumW = PowerW + PosW;
  localparam int MomentW = SumW + PosW;
  localparam int CostW = MomentW + 1;
  localparam int LimitW = PowerW + MetricW;
  localparam int LimitStepW = $clog2(MetricW + 1);
  localparam int ArcW = PosW + 2;
  localparam int CapW = 20;
  localparam logic [5:0] CapGuard = 6'd51;
  localparam logic [CapW-1:0] CapLobes = 20'd192;
  localparam logic [PosW:0] CapAxis = 11'd896;
  localparam logic [CountW-1:0] QualityCount = 11'd128;
  localparam int RefW = 26;
  // clip pass: positions in bins, hit powers on an 8-bit scale
  localparam int ClipPosW = 16;
  localparam int CoverW = 13;
  localparam int WeightW = 8;
  localparam int WeighW = WeightW + CoverW;
  localparam int ClipDW = WeighW + PosW;
  localparam int ClipNW = WeighW + ClipPosW + PosW;
  localparam int CrossW = ClipNW + ClipDW + 1;
  localparam int WeighSteps = ClipDW + 3;
  localparam int ReadLatency = 2;
  // aux read, square, sum
  localparam int PipeDepth = ReadLatency + 2;
  localparam logic [SymW:0] LeadSyms = 13'd2;

  typedef enum logic [3:0] {
    DP_IDLE,
    DP_LOAD,
    DP_FILL,
    DP_START,
    DP_XFORM,
    DP_PASS1,
    DP_LIMIT,
    DP_PASS2,
    DP_CHOOSE,
    DP_OUTER,
    DP_CLIP,
    DP_WEIGH,
    DP_ARC,
    DP_PEAK,
    DP_RESULT,
    DP_CANCEL
  } dp_state_e;

  function automatic logic [7:0] n_p2_of(zb_fft_size_e size);
    case (size)
      FFT_1K:  return 8'd16;
      FFT_2K:  return 8'd8;
      FFT_4K:  return 8'd4;
      FFT_8K:  return 8'd2;
      default: return 8'd1;
    endcase
  endfunction

  function automatic logic signed [15:0] conj_im(input logic signed [15:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  // ===========================================================================
  // Job start
  // ===========================================================================
  dp_state_e            state_q;
  logic                 done_any_q;
  logic      [SeqW-1:0] seq_last_q;
  logic      [  SymW:0] frame_len;
  logic                 slot_ok;
  logic                 last_ok;
  logic                 due;
  logic                 eligible;
  logic                 begin_job;
  logic                 cancel;
  logic      [SeqW-1:0] seq_gap;
  logic      [SeqW-1:0] ref_seq_q;
  logic      [SeqW-1:0] ref_age;
  logic                 same_ref;

  always_comb begin
    frame_len = '0;
    if (last_i.bank_valid) begin
      frame_len = (SymW + 1)'(n_p2_of(last_i.fft_size)) + (SymW + 1)
          '(cfg_i.bank[last_i.bank].l_data) + (SymW + 1)'(cfg_i.bank[last_i.bank].fc_present);
    end else if (last_i.slot == SLOT_P2) begin
      frame_len = (SymW + 1)'(n_p2_of(last_i.fft_size));
    end
  end

  // A time-interpolated grid taken while the sampling drift is not corrected
  // shows replicas of every path, so only P2 grids are taken until the
  // timing loop settles.
  assign slot_ok = (dp_i.desc.slot == SLOT_P2) ||
      ((dp_i.desc.slot inside {SLOT_DATA, SLOT_FC}) && dp_i.desc.bank_valid && settled_i);

  // no job may still run when the next P1 is due
  assign last_ok = (last_i.slot inside {SLOT_P2, SLOT_DATA, SLOT_FC}) &&
      (last_i.frame_idx == dp_i.desc.frame_idx) &&
      (frame_len >= (SymW + 1)'(last_i.sym_idx) + LeadSyms + 1'b1);

  assign seq_gap = dp_i.desc.seq - seq_last_q;

  // only symbols windowed after the last move of the phase reference
  assign ref_age = dp_i.desc.seq - ref_seq_q;
  assign same_ref = !ref_age[SeqW-1];
  assign due = !done_any_q || (seq_gap >= cfg_i.dp_interval);
  assign eligible = run_i && !cfg_i.hold_window && slot_ok && last_ok && due && same_ref;
  assign begin_job = (state_q == DP_IDLE) && dp_valid_i && dp_i.first && eligible && !restart_i &&
      !relatch_i;
  assign cancel = restart_i || relatch_i;

  // ===========================================================================
  // Job geometry
  // ===========================================================================
  logic        [       1:0] decim_q;
  logic signed [       3:0] bin_log2_q;
  logic        [CountW-1:0] count_q;
  logic        [      13:0] guard_q;
  logic                     miso_q;
  logic        [  SeqW-1:0] seq_q;
  logic        [       1:0] decim;
  logic        [       1:0] decim_base;
  logic        [ GridW-1:0] kept_last;
  logic        [CountW-1:0] count;
  logic        [      13:0] guard_samples;
  logic        [       5:0] weigh_cnt_q;
  logic                     take_next;

  assign guard_samples = guard_len(dp_i.desc.fft_size, dp_i.desc.guard);

  // span of at least four guards where the grid allows it
  always_comb begin
    case (dp_i.desc.guard)
      GI_1_128: decim_base = 2'd3;
      GI_1_32:  decim_base = 2'd1;
      default:  decim_base = 2'd0;
    endcase
    decim = (decim_base > dp_i.spacing_log2) ? decim_base - dp_i.spacing_log2 : 2'd0;
    // A MISO grid alternates the sign of the second transmitter, which puts
    // its paths half the delay axis away, so only the even values are taken.
    if (dp_i.desc.miso && (decim == 2'd0)) begin
      decim = 2'd1;
    end
  end

  assign kept_last = dp_i.grid_last >> decim;
  assign count = (kept_last >= GridW'(Bins - 1)) ? CountW'(Bins) : CountW'(kept_last + 1'b1);

  // ===========================================================================
  // Loading
  // ===========================================================================
  logic        [ GridW-1:0]       grid_q;
  logic        [CountW-1:0]       pos_q;
  logic signed [      15:0]       hold_re_q;
  logic signed [      15:0]       hold_im_q;
  logic                           taken;
  logic        [       1:0]       decim_use;
  logic        [CountW-1:0]       count_use;
  logic        [CountW-1:0]       pos_next;
  logic        [ GridW-1:0]       grid_index;
  logic        [CountW-1:0]       value_index;
  logic                           value_last;
  logic                           wr_valid_q;
  logic        [  PosW-1:0]       wr_pos_q;
  logic signed [       1:0][15:0] wr_re_q;
  logic signed [       1:0][15:0] wr_im_q;
  logic                           clr_q;
  logic                           loaded_q;

  // the first value arrives with the start, later ones during DP_LOAD
  assign decim_use = begin_job ? decim : decim_q;
  assign count_use = begin_job ? count : count_q;
  assign grid_index = (state_q == DP_IDLE) ? '0 : grid_q;
  assign value_index = CountW'(grid_index >> decim_use);
  assign taken = dp_valid_i && ((state_q == DP_LOAD) || begin_job) &&
      ((grid_index & ((GridW'(1) << decim_use) - 1'b1)) == '0) && (value_index < count_use);
  assign value_last = (value_index == count_use - 1'b1);
  assign pos_next = (value_index | CountW'(1)) + 1'b1;

  // ===========================================================================
  // Bin passes
  // ===========================================================================
  logic        [    CountW-1:0] rd_cnt_q;
  logic        [    CountW-1:0] ret_cnt_q;
  logic        [      PosW-1:0] scan_base_q;
  logic                         rd_issue;
  logic        [      PosW-1:0] q_pipe_q         [PipeDepth];
  logic                         sq_valid_q;
  logic        [      PosW-1:0] sq_pos_q;
  logic        [    PowerW-1:0] sq_re_q;
  logic        [    PowerW-1:0] sq_im_q;
  logic                         pw_valid_q;
  logic        [      PosW-1:0] pw_pos_q;
  logic        [    PowerW-1:0] pw_q;
  logic        [    PowerW-1:0] pmax_q;
  logic        [      SumW-1:0] sum_q;
  logic                         strong_q;
  logic        [      CapW-1:0] cap_full;
  logic        [        PosW:0] cap_q;
  logic        [        PosW:0] need_q;
  logic        [      SumW+3:0] floor_scaled;
  logic        [    LimitW-1:0] limit_q;
  logic                         limit_ready_q;
  logic        [LimitStepW-1:0] limit_step_q;
  logic                         limit_bit;
  logic signed [      RefW-1:0] ref_bin_q;
  logic                         ref_ready_q;
  logic                         lone;
  logic signed [          17:0] reference;
  logic signed [      RefW-1:0] reference_scaled;
  logic        [           4:0] ref_shift;
  logic                         hit;
  logic                         seen_q;
  logic        [      PosW-1:0] first_q;
  logic        [      PosW-1:0] prev_q;
  logic        [        PosW:0] gap;
  logic        [      PosW-1:0] last_q;
  logic        [      PosW-1:0] spread_out;
  logic                         outer_fit;
  logic        [      SumW-1:0] hit_sum_q;
  logic        [      SumW-1:0] total_q;
  logic        [      SumW-1:0] hit_sum_next;
  logic        [   MomentW-1:0] moment_q;
  logic                         cand_valid_q;
  logic signed [     CostW-1:0] cand_cost_q;
  logic signed [      ArcW-1:0] cand_first_q;
  logic signed [      ArcW-1:0] cand_last_q;
  logic signed [     CostW-1:0] half_axis;
  logic signed [     CostW-1:0] cost;
  logic signed [      ArcW-1:0] cost_shift;
  logic        [     CostW-1:0] cost_mag;
  logic                         best_valid_q;
  logic        [     CostW-1:0] best_mag_q;
  logic signed [      ArcW-1:0] best_first_q;
  logic signed [      ArcW-1:0] best_last_q;
  logic                         outer_wait_q;
  logic signed [      ArcW-1:0] arc_first_q;
  logic signed [      ArcW-1:0] arc_last_q;
  logic        [      PosW-1:0] peak_base_q;
  logic                         climb_q;
  logic                         climb_done_q;
  logic        [      PosW-1:0] peak_off_q;
  logic        [    PowerW-1:0] peak_pw_q;
  logic                         peak_level;
  logic                         second_valid_q;
  logic        [     CostW-1:0] second_mag_q;
  logic signed [      ArcW-1:0] second_first_q;
  logic signed [      ArcW-1:0] second_last_q;
  logic signed [      RefW-1:0] bound_bin_q;
  logic        [    CoverW-1:0] half_q;
  logic        [           5:0] weight_shift_q;
  logic                         clip_done_q;
  logic                         clip_due;
  logic signed [  ClipPosW-1:0] clip_offset_q;
  logic signed [          17:0] boundary;
  logic signed [      RefW-1:0] boundary_scaled;
  logic        [          21:0] half_scaled;
  logic        [           5:0] pmax_length;

  assign rd_issue = (state_q inside {DP_PASS1, DP_PASS2, DP_CHOOSE, DP_CLIP, DP_PEAK}) &&
      !rd_cnt_q[PosW];

  // reference that the paths are expected to surround, in samples
  // Without the prefix mean the slot boundary stands for it. That is only
  // taken where the cap leaves room for one reading on the axis, whose
  // position it sets within half an axis of more than a guard.
  assign lone = limit_ready_q && (cap_q < (PosW + 1)'(Bins / 2));
  assign reference = (prefix_valid_i ? 18'(prefix_mean_i) : '0) + $signed(
      {4'b0, advance_i}
  ) + 18'(ref_offset_i);
  assign reference_scaled = (RefW'(reference) <<< 7) + (RefW'(reference) <<< 6);
  assign ref_shift = {bin_log2_q[3], bin_log2_q} + 5'd6;

  // slot boundary and half guard in bins, for the clip pass
  assign boundary = $signed({4'b0, advance_i}) + 18'(ref_offset_i);
  assign boundary_scaled = (RefW'(boundary) <<< 7) + (RefW'(boundary) <<< 6);
  assign half_scaled = ({8'b0, guard_q} << 7) + ({8'b0, guard_q} << 6);

  always_comb begin
    pmax_length = '0;
    for (int b = 0; b < PowerW; b++) begin
      if (pmax_q[b]) begin
        pmax_length = 6'(b + 1);
      end
    end
  end

  // Where two readings can fit, the runner-up is weighed against the reading
  // taken, with the paths of each clipped as the tracking windows clip them.
  assign clip_due = second_valid_q && !clip_done_q && (cap_q >= (PosW + 1)'(Bins / 2));

  // The threshold product is formed a bit a clock, most significant first,
  // while the scan reference is settled.
  assign limit_bit = cfg_i.dp_threshold[4'(MetricW-1)-limit_step_q[3:0]];

  assign hit = pw_valid_q && ({pw_q, 16'h0} >= limit_q);
  assign gap = {1'b0, pw_pos_q} - {1'b0, prev_q};

  // profile quality against the mean bin power
  assign floor_scaled = (count_q >= QualityCount) ? {sum_q, 4'b0} :
      {1'b0, sum_q, 3'b0} + {2'b0, sum_q, 2'b0};

  // spread cap of a reading, G + G/16 + 4 samples in bins
  assign cap_full = (CapW'(guard_q) * CapW'(CapGuard) + CapLobes) >>
      ({bin_log2_q[3], bin_log2_q} + 5'd4);

  // ===========================================================================
  // Reading of the circular axis
  // ===========================================================================
  // Every gap of the hits leaves one reading. Its mean, from the hit sums of
  // the second pass, is compared with the prefix mean at the reference,
  // modulo the axis, because the profile cannot tell which paths lie a whole
  // axis away.
  assign spread_out = last_q - first_q;
  assign outer_fit = ({1'b0, spread_out} <= cap_q);
  assign hit_sum_next = hit_sum_q + (hit ? SumW'(pw_q) : '0);
  assign half_axis = $signed({2'b0, total_q, 9'b0});

  always_comb begin
    cost = cand_cost_q;
    cost_shift = '0;
    if (cand_cost_q >= half_axis) begin
      cost = cand_cost_q - (half_axis <<< 1);
      cost_shift = -ArcW'(Bins);
    end else if (cand_cost_q < -half_axis) begin
      cost = cand_cost_q + (half_axis <<< 1);
      cost_shift = ArcW'(Bins);
    end
    cost_mag = cost[CostW-1] ? -cost : cost;
  end

  // first bin of the arc within 9 dB of the strongest, climbed to its peak
  assign peak_level = hit && ({pw_q, 3'b0} >= {3'b0, pmax_q});

  // ===========================================================================
  // Clip pass
  // ===========================================================================
  // Each hit is placed in the arc of the reading taken (0) and of the
  // runner-up (1), and weighted by the part of the tracking window that its
  // path covers, with twice the distance of the clipped path centre from the
  // prefix mean.
  logic        [ WeightW-1:0] weight;
  logic signed [ClipPosW-1:0] clip_pos    [2];
  logic signed [ClipPosW-1:0] clip_y      [2];
  logic signed [ClipPosW-1:0] over        [2];
  logic signed [ClipPosW-1:0] under       [2];
  logic signed [ClipPosW-1:0] cover_full  [2];
  logic        [  CoverW-1:0] covered     [2];
  logic signed [ClipPosW-1:0] twice       [2];
  logic signed [    ArcW-1:0] arc_end     [2];
  logic signed [      ArcW:0] arc_lap     [2];
  logic signed [ClipPosW-1:0] half_wide;
  logic                       cl_valid_q;
  logic        [ WeightW-1:0] cl_weight_q;
  logic        [  CoverW-1:0] cl_cover_q  [2];
  logic signed [ClipPosW-1:0] cl_twice_q  [2];
  logic                       wc_valid_q;
  logic        [  WeighW-1:0] wc_q        [2];
  logic signed [ClipPosW-1:0] wc_twice_q  [2];
  logic        [  ClipDW-1:0] clip_d_q    [2];
  logic signed [  ClipNW-1:0] clip_n_q    [2];
  logic        [  ClipNW-1:0] clip_n_mag  [2];
  logic signed [  CrossW-1:0] cross_q;
  logic        [         4:0] weigh_bit;

  assign weight = WeightW'(pw_q >> weight_shift_q);
  assign half_wide = $signed({{(ClipPosW - CoverW) {1'b0}}, half_q});
  assign arc_end[0] = best_last_q;
  assign arc_end[1] = second_last_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      arc_lap[k] = (ArcW + 1)'(arc_end[k]) - $signed({3'b0, pw_pos_q});
      clip_pos[k] = $signed({6'b0, pw_pos_q}) + ClipPosW'($signed({arc_lap[k][ArcW:PosW], 10'b0}));
      clip_y[k] = clip_pos[k] + clip_offset_q;
      over[k] = (clip_y[k] > half_wide) ? clip_y[k] - half_wide : '0;
      under[k] = (clip_y[k] < -half_wide) ? -half_wide - clip_y[k] : '0;
      cover_full[k] = (half_wide <<< 1) - over[k] - under[k];
      covered[k] = cover_full[k][ClipPosW-1] ? '0 : CoverW'(cover_full[k]);
      if (clip_y[k] > half_wide) begin
        twice[k] = clip_y[k] + half_wide - (clip_offset_q <<< 1);
      end else if (clip_y[k] < -half_wide) begin
        twice[k] = clip_y[k] - half_wide - (clip_offset_q <<< 1);
      end else begin
        twice[k] = clip_pos[k] <<< 1;
      end
      clip_n_mag[k] = clip_n_q[k][ClipNW-1] ? -clip_n_q[k] : clip_n_q[k];
    end
  end

  // |N(1)| D(0) - |N(0)| D(1), a bit of each D a clock, most significant
  // first, after the three clocks that drain the pass
  assign weigh_bit = 5'(6'(WeighSteps) - 6'd1 - weigh_cnt_q);
  assign take_next = (clip_d_q[1] != '0) && ((clip_d_q[0] == '0) || cross_q[CrossW-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cl_valid_q  <= 1'b0;
      cl_weight_q <= '0;
      wc_valid_q  <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        cl_cover_q[k] <= '0;
        cl_twice_q[k] <= '0;
        wc_q[k]       <= '0;
        wc_twice_q[k] <= '0;
        clip_d_q[k]   <= '0;
        clip_n_q[k]   <= '0;
      end
      cross_q <= '0;
    end else begin
      cl_valid_q  <= (state_q == DP_CLIP) && hit;
      cl_weight_q <= weight;
      wc_valid_q  <= cl_valid_q;
      for (int k = 0; k < 2; k++) begin
        cl_cover_q[k] <= covered[k];
        cl_twice_q[k] <= twice[k];
        wc_q[k]       <= WeighW'(cl_weight_q) * WeighW'(cl_cover_q[k]);
        wc_twice_q[k] <= cl_twice_q[k];
        if (state_q == DP_ARC) begin
          clip_d_q[k] <= '0;
          clip_n_q[k] <= '0;
        end else if (wc_valid_q) begin
          clip_d_q[k] <= clip_d_q[k] + ClipDW'(wc_q[k]);
          clip_n_q[k] <= clip_n_q[k] + ClipNW'($signed({1'b0, wc_q[k]}) * wc_twice_q[k]);
        end
      end
      if (state_q != DP_WEIGH) begin
        cross_q <= '0;
      end else if (weigh_cnt_q >= 6'd3 && weigh_cnt_q < 6'(WeighSteps)) begin
        cross_q <= (cross_q <<< 1) +
            (clip_d_q[0][weigh_bit] ? CrossW'($signed({1'b0, clip_n_mag[1]})) : '0) -
            (clip_d_q[1][weigh_bit] ? CrossW'($signed({1'b0, clip_n_mag[0]})) : '0);
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DP_IDLE;
      done_any_q     <= 1'b0;
      seq_last_q     <= '0;
      ref_seq_q      <= '0;
      decim_q        <= '0;
      bin_log2_q     <= '0;
      count_q        <= '0;
      guard_q        <= '0;
      miso_q         <= 1'b0;
      seq_q          <= '0;
      grid_q         <= '0;
      pos_q          <= '0;
      hold_re_q      <= '0;
      hold_im_q      <= '0;
      wr_valid_q     <= 1'b0;
      wr_pos_q       <= '0;
      wr_re_q        <= '0;
      wr_im_q        <= '0;
      clr_q          <= 1'b0;
      loaded_q       <= 1'b0;
      rd_cnt_q       <= '0;
      ret_cnt_q      <= '0;
      scan_base_q    <= '0;
      pmax_q         <= '0;
      sum_q          <= '0;
      strong_q       <= 1'b0;
      cap_q          <= '0;
      need_q         <= '0;
      last_q         <= '0;
      hit_sum_q      <= '0;
      total_q        <= '0;
      moment_q       <= '0;
      cand_valid_q   <= 1'b0;
      cand_cost_q    <= '0;
      cand_first_q   <= '0;
      cand_last_q    <= '0;
      best_valid_q   <= 1'b0;
      best_mag_q     <= '0;
      best_first_q   <= '0;
      best_last_q    <= '0;
      second_valid_q <= 1'b0;
      second_mag_q   <= '0;
      second_first_q <= '0;
      second_last_q  <= '0;
      bound_bin_q    <= '0;
      half_q         <= '0;
      weight_shift_q <= '0;
      clip_done_q    <= 1'b0;
      clip_offset_q  <= '0;
      weigh_cnt_q    <= '0;
      outer_wait_q   <= 1'b0;
      arc_first_q    <= '0;
      arc_last_q     <= '0;
      peak_base_q    <= '0;
      climb_q        <= 1'b0;
      climb_done_q   <= 1'b0;
      peak_off_q     <= '0;
      peak_pw_q      <= '0;
      limit_q        <= '0;
      limit_ready_q  <= 1'b0;
      limit_step_q   <= '0;
      ref_bin_q      <= '0;
      ref_ready_q    <= 1'b0;
      seen_q         <= 1'b0;
      first_q        <= '0;
      prev_q         <= '0;
    end else begin
      wr_valid_q    <= 1'b0;
      clr_q         <= 1'b0;
      limit_ready_q <= 1'b0;
      if (restart_i) begin
        done_any_q <= 1'b0;
      end
      if (restart_i || relatch_i) begin
        ref_seq_q <= next_seq_i;
      end

      // loading
      if (begin_job) begin
        decim_q <= decim;
        bin_log2_q <= $signed(
            {1'b0, dp_i.desc.fft_size}
        ) - $signed(
            {2'b0, dp_i.spacing_log2}
        ) - $signed(
            {2'b0, decim}
        );
        count_q <= count;
        guard_q <= guard_samples;
        miso_q <= dp_i.desc.miso;
        seq_q <= dp_i.desc.seq;
        grid_q <= GridW'(1);
        clr_q <= 1'b1;
        loaded_q <= taken && value_last;
      end else if (state_q == DP_LOAD && dp_valid_i) begin
        grid_q <= grid_q + 1'b1;
      end

      if (taken) begin
        if (!value_index[0]) begin
          hold_re_q <= dp_i.re;
          hold_im_q <= conj_im(dp_i.im);
        end
        if (value_index[0] || value_last) begin
          wr_valid_q <= 1'b1;
          wr_pos_q   <= PosW'(value_index & ~CountW'(1));
          wr_re_q[0] <= value_index[0] ? hold_re_q : dp_i.re;
          wr_im_q[0] <= value_index[0] ? hold_im_q : conj_im(dp_i.im);
          wr_re_q[1] <= value_index[0] ? dp_i.re : '0;
          wr_im_q[1] <= value_index[0] ? conj_im(dp_i.im) : '0;
        end
        if (value_last) begin
          pos_q <= pos_next;
        end
      end

      if (state_q == DP_FILL) begin
        wr_valid_q <= 1'b1;
        wr_pos_q   <= PosW'(pos_q);
        wr_re_q    <= '0;
        wr_im_q    <= '0;
        pos_q      <= pos_q + CountW'(2);
      end

      // bin reads
      if (rd_issue) begin
        rd_cnt_q <= rd_cnt_q + 1'b1;
      end
      if (pw_valid_q) begin
        ret_cnt_q <= ret_cnt_q + 1'b1;
      end
      if (state_q == DP_PASS1 && pw_valid_q && pw_q > pmax_q) begin
        pmax_q <= pw_q;
      end
      if (state_q == DP_PASS1 && pw_valid_q) begin
        sum_q <= sum_q + SumW'(pw_q);
      end

      // hit sums of the second pass
      if (state_q == DP_PASS2 && pw_valid_q) begin
        hit_sum_q <= hit_sum_next;
        moment_q  <= moment_q + MomentW'(hit_sum_next);
        if (hit) begin
          seen_q <= 1'b1;
          prev_q <= pw_pos_q;
          if (!seen_q) begin
            first_q <= pw_pos_q;
          end
        end
      end

      // readings of the third pass, valued one clock after their gap
      cand_valid_q <= 1'b0;
      if (state_q == DP_CHOOSE && pw_valid_q) begin
        hit_sum_q <= hit_sum_next;
        if (hit) begin
          seen_q <= 1'b1;
          prev_q <= pw_pos_q;
          if (seen_q && gap >= need_q) begin
            cand_valid_q <= 1'b1;
            cand_cost_q  <= $signed({1'b0, hit_sum_q, 10'b0}) - $signed({1'b0, moment_q});
            cand_first_q <= $signed({2'b0, pw_pos_q}) - ArcW'(Bins);
            cand_last_q  <= $signed({2'b0, prev_q});
          end
        end
      end
      if (state_q == DP_OUTER && !outer_wait_q && outer_fit) begin
        cand_valid_q <= 1'b1;
        cand_cost_q  <= $signed({1'b0, total_q, 10'b0}) - $signed({1'b0, moment_q});
        cand_first_q <= $signed({2'b0, first_q});
        cand_last_q  <= $signed({2'b0, last_q});
      end
      if (cand_valid_q && (!best_valid_q || cost_mag < best_mag_q)) begin
        best_valid_q   <= 1'b1;
        best_mag_q     <= cost_mag;
        best_first_q   <= cand_first_q + cost_shift;
        best_last_q    <= cand_last_q + cost_shift;
        second_valid_q <= best_valid_q;
        second_mag_q   <= best_mag_q;
        second_first_q <= best_first_q;
        second_last_q  <= best_last_q;
      end else if (cand_valid_q && (!second_valid_q || cost_mag < second_mag_q)) begin
        second_valid_q <= 1'b1;
        second_mag_q   <= cost_mag;
        second_first_q <= cand_first_q + cost_shift;
        second_last_q  <= cand_last_q + cost_shift;
      end
      if (state_q == DP_PASS2) begin
        clip_offset_q <= ClipPosW'(ref_bin_q - bound_bin_q);
      end

      // peak of the earliest path
      if (state_q == DP_PEAK && pw_valid_q && !climb_done_q) begin
        if (!climb_q) begin
          if (peak_level) begin
            climb_q    <= 1'b1;
            peak_off_q <= pw_pos_q;
            peak_pw_q  <= pw_q;
          end
        end else if (pw_q >= peak_pw_q) begin
          peak_off_q <= pw_pos_q;
          peak_pw_q  <= pw_q;
        end else begin
          climb_done_q <= 1'b1;
        end
      end

      case (state_q)
        DP_IDLE: begin
          if (begin_job) begin
            state_q <= DP_LOAD;
          end
        end
        DP_LOAD: begin
          if (!aux_i.gnt) begin
            // the transform was not free at the start of this symbol
            state_q <= DP_IDLE;
          end else if (loaded_q) begin
            state_q <= (pos_q >= CountW'(Bins)) ? DP_START : DP_FILL;
          end else if (taken && value_last) begin
            state_q <= (pos_next >= CountW'(Bins)) ? DP_START : DP_FILL;
          end
        end
        DP_FILL: begin
          if (pos_q >= CountW'(Bins - 2)) begin
            state_q <= DP_START;
          end
        end
        DP_START: begin
          state_q <= DP_XFORM;
        end
        DP_XFORM: begin
          rd_cnt_q     <= '0;
          ret_cnt_q    <= '0;
          pmax_q       <= '0;
          sum_q        <= '0;
          limit_q      <= '0;
          limit_step_q <= '0;
          if (aux_i.done) begin
            state_q <= DP_PASS1;
          end
        end
        DP_PASS1: begin
          ref_ready_q <= 1'b0;
          if (ret_cnt_q == CountW'(Bins - 1) && pw_valid_q) begin
            state_q <= DP_LIMIT;
          end
        end
        DP_LIMIT: begin
          if (limit_step_q != LimitStepW'(MetricW)) begin
            limit_q      <= (limit_q << 1) + (limit_bit ? LimitW'(pmax_q) : '0);
            limit_step_q <= limit_step_q + 1'b1;
          end else begin
            limit_ready_q <= 1'b1;
          end
          strong_q       <= ({4'b0, pmax_q, 10'b0} >= floor_scaled);
          cap_q          <= (cap_full > CapW'(CapAxis)) ? CapAxis : (PosW + 1)'(cap_full);
          need_q         <= 11'(Bins) - cap_q;
          rd_cnt_q       <= '0;
          ret_cnt_q      <= '0;
          seen_q         <= 1'b0;
          hit_sum_q      <= '0;
          moment_q       <= '0;
          best_valid_q   <= 1'b0;
          second_valid_q <= 1'b0;
          clip_done_q    <= 1'b0;
          half_q         <= CoverW'(half_scaled >> (ref_shift + 5'd1));
          weight_shift_q <= (pmax_length > 6'(WeightW)) ? pmax_length - 6'(WeightW) : '0;
          climb_q        <= 1'b0;
          climb_done_q   <= 1'b0;
          peak_off_q     <= '0;
          peak_pw_q      <= '0;
          // A profile of noise places nothing. Otherwise the scan waits for
          // the prefix mean of sixteen windows where two readings can fit, and
          // its base and the reference of the conversion come from one
          // registered value.
          if (limit_ready_q && (pmax_q == '0 || !strong_q)) begin
            state_q <= DP_CANCEL;
          end else if (limit_ready_q && ref_ready_q) begin
            scan_base_q <= ref_bin_q[PosW-1:0];
            state_q     <= DP_PASS2;
          end else begin
            ref_bin_q   <= reference_scaled >>> ref_shift;
            bound_bin_q <= boundary_scaled >>> ref_shift;
            ref_ready_q <= prefix_valid_i || lone;
          end
        end
        DP_PASS2: begin
          if (ret_cnt_q == CountW'(Bins - 1) && pw_valid_q) begin
            state_q   <= DP_CHOOSE;
            total_q   <= hit_sum_next;
            last_q    <= hit ? pw_pos_q : prev_q;
            hit_sum_q <= '0;
            seen_q    <= 1'b0;
            rd_cnt_q  <= '0;
            ret_cnt_q <= '0;
          end
        end
        DP_CHOOSE: begin
          if (ret_cnt_q == CountW'(Bins - 1) && pw_valid_q) begin
            state_q      <= DP_OUTER;
            outer_wait_q <= 1'b0;
          end
        end
        DP_OUTER: begin
          // the last gap of the scan and the outer gap are valued in turn
          outer_wait_q <= 1'b1;
          if (outer_wait_q) begin
            state_q <= DP_ARC;
          end
        end
        DP_ARC: begin
          arc_first_q <= best_first_q;
          arc_last_q  <= best_last_q;
          peak_base_q <= scan_base_q + best_first_q[PosW-1:0];
          rd_cnt_q    <= '0;
          ret_cnt_q   <= '0;
          if (!best_valid_q) begin
            state_q <= DP_CANCEL;
          end else if (clip_due) begin
            state_q <= DP_CLIP;
          end else begin
            state_q <= miso_q ? DP_PEAK : DP_RESULT;
          end
        end
        DP_CLIP: begin
          weigh_cnt_q <= '0;
          if (ret_cnt_q == CountW'(Bins - 1) && pw_valid_q) begin
            state_q <= DP_WEIGH;
          end
        end
        DP_WEIGH: begin
          weigh_cnt_q <= weigh_cnt_q + 1'b1;
          if (weigh_cnt_q == 6'(WeighSteps)) begin
            clip_done_q <= 1'b1;
            state_q     <= DP_ARC;
            if (take_next) begin
              best_first_q <= second_first_q;
              best_last_q  <= second_last_q;
            end
          end
        end
        DP_PEAK: begin
          if (ret_cnt_q == CountW'(Bins - 1) && pw_valid_q) begin
            state_q <= DP_RESULT;
          end
        end
        DP_RESULT: begin
          state_q <= DP_IDLE;
          if (!cancel) begin
            done_any_q <= 1'b1;
            seq_last_q <= seq_q;
          end
        end
        default: begin
          state_q <= DP_IDLE;
        end
      endcase

      // A cancel flushes the lent transform for one clock before it is
      // returned, so no butterfly of the job outlives it.
      if (aux_i.recall) begin
        state_q <= DP_IDLE;
      end else if (cancel && !(state_q inside {DP_IDLE, DP_CANCEL})) begin
        state_q <= aux_i.gnt ? DP_CANCEL : DP_IDLE;
      end
    end
  end

  // ===========================================================================
  // Bin power pipeline
  // ===========================================================================
  logic [PosW-1:0] rd_bin;

  always_comb begin
    case (state_q)
      DP_PASS2, DP_CHOOSE, DP_CLIP: rd_bin = scan_base_q + rd_cnt_q[PosW-1:0];
      DP_PEAK: rd_bin = peak_base_q + rd_cnt_q[PosW-1:0];
      default: rd_bin = rd_cnt_q[PosW-1:0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    q_pipe_q[0] <= rd_cnt_q[PosW-1:0];
    for (int s = 1; s < PipeDepth; s++) begin
      q_pipe_q[s] <= q_pipe_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= 1'b0;
      sq_pos_q   <= '0;
      sq_re_q    <= '0;
      sq_im_q    <= '0;
      pw_valid_q <= 1'b0;
      pw_pos_q   <= '0;
      pw_q       <= '0;
    end else begin
      sq_valid_q <= aux_i.rd_valid &&
          (state_q inside {DP_PASS1, DP_PASS2, DP_CHOOSE, DP_CLIP, DP_PEAK});
      sq_pos_q <= q_pipe_q[ReadLatency-1];
      sq_re_q <= PowerW'($signed(aux_i.rd_re) * $signed(aux_i.rd_re));
      sq_im_q <= PowerW'($signed(aux_i.rd_im) * $signed(aux_i.rd_im));
      pw_valid_q <= sq_valid_q &&
          (state_q inside {DP_PASS1, DP_PASS2, DP_CHOOSE, DP_CLIP, DP_PEAK});
      pw_pos_q <= sq_pos_q;
      pw_q <= sq_re_q + sq_im_q;
    end
  end

  // ===========================================================================
  // Aux requests
  // ===========================================================================
  always_comb begin
    aux_o            = '0;
    aux_o.req        = !(state_q inside {DP_IDLE, DP_RESULT});
    aux_o.clr        = clr_q;
    aux_o.flush      = (state_q == DP_CANCEL);
    aux_o.load_valid = wr_valid_q && (state_q inside {DP_LOAD, DP_FILL, DP_START});
    aux_o.load_pos   = wr_pos_q;
    aux_o.load_re    = wr_re_q;
    aux_o.load_im    = wr_im_q;
    aux_o.start      = (state_q == DP_START);
    aux_o.rd_valid   = rd_issue;
    aux_o.rd_bin     = rd_bin;
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  assign res_valid_o     = (state_q == DP_RESULT) && !cancel;
  assign res_o.arc_first = arc_first_q;
  assign res_o.arc_last  = arc_last_q;
  assign res_o.arc_peak  = miso_q ? arc_first_q + $signed({2'b0, peak_off_q}) : arc_first_q;
  assign res_o.ref_bin   = ref_bin_q;
  assign res_o.bin_log2  = bin_log2_q;
  assign res_o.guard     = guard_q;
  assign res_o.miso      = miso_q;
  assign abort_o         = aux_i.recall;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(dp_one_symbol, state_q == DP_LOAD && dp_valid_i |-> !dp_i.first)
  `ZB_ASSERT(dp_grant_held,
             !(state_q inside {DP_IDLE, DP_LOAD, DP_RESULT}) && !aux_i.recall |-> aux_i.gnt)
  `ZB_ASSERT(dp_load_pairs_even, aux_o.load_valid |-> !aux_o.load_pos[0])
  `ZB_ASSERT(dp_fill_in_range, state_q == DP_FILL |-> pos_q < CountW'(Bins))
  `ZB_ASSERT(dp_bin_log2_range, state_q != DP_IDLE |-> bin_log2_q >= -4'sd4 && bin_log2_q <= 4'sd5)
  `ZB_ASSERT(dp_strongest_hits, state_q == DP_RESULT |-> seen_q)
  `ZB_ASSERT(dp_arc_ordered, state_q == DP_ARC && best_valid_q |-> best_first_q <= best_last_q)
  `ZB_ASSERT(dp_mean_in_axis, cand_valid_q |-> cost >= -half_axis && cost < half_axis)
  `ZB_ASSERT(dp_weigh_two, state_q inside {DP_CLIP, DP_WEIGH} |-> best_valid_q && second_valid_q)
  `ZB_ASSERT(dp_peak_found, state_q == DP_RESULT && miso_q |-> climb_q)
  `ZB_ASSERT(dp_peak_in_arc, state_q == DP_RESULT |-> res_o.arc_peak <= arc_last_q)
  `ZB_ASSERT(dp_abort_only_lent, aux_i.recall |-> state_q != DP_IDLE)
  `ZB_ASSERT_KNOWN(dp_req_known, aux_o.req)
  `ZB_ASSERT_KNOWN(dp_res_valid_known, res_valid_o)

endmodule
