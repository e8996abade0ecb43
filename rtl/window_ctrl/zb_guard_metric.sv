// =============================================================================
// zb_guard_metric.sv : window sums and grid-consistency guard decision
// =============================================================================

module zb_guard_metric
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int SumW = TermW + 15
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic          [ NumGuards-1:0] mask_i,
    input  logic          [  LagSpanW-1:0] lag_span_i,
    // one term, added to the sums, bins or placement bins its tag names
    input  logic                           term_valid_i,
    input  zb_guard_tag_t                  term_tag_i,
    input  logic signed   [     TermW-1:0] term_re_i,
    input  logic signed   [     TermW-1:0] term_im_i,
    input  logic          [     TermW-1:0] term_energy_i,
    // decision after the last term of the search
    output logic                           result_valid_o,
    output logic                           result_found_o,
    output logic          [           2:0] result_guard_o,
    // lag whose trial sum is the largest, after the last trial term
    output logic                           lag_valid_o,
    output logic          [ LagIndexW-1:0] lag_index_o,
    // first window advance after the last placement term
    input  logic          [ GuardLenW-1:0] place_glen_i,
    input  logic                           place_fine_i,
    output logic                           place_valid_o,
    output logic          [ GuardLenW-1:0] place_advance_o,
    output logic          [ GuardLenW-1:0] place_zone_advance_o,
    // tracking windows and loss
    input  logic                           loss_clear_i,
    input  logic          [ GuardLenW-1:0] track_glen_i,
    input  logic          [StrideLogW-1:0] track_stride_log_i,
    input  logic          [           7:0] loss_syms_i,
    input  logic          [   MetricW-1:0] loss_thresh_i,
    output zb_win_stat_t                   stat_o,
    // mean path delay of the published windows
    input  logic                           prefix_clear_i,
    output logic                           prefix_valid_o,
    output logic signed   [     MoveW-1:0] prefix_mean_o
);

  `include "zb_assert.svh"

  localparam int MagW = SumW + 1;
  localparam int CordicW = MagW + 1;
  localparam int AngleW = PhaseW + 1;
  localparam int CordicLat = 5;
  localparam int StepW = 6;
  localparam int TrackBinSumW = TermW + 7;
  localparam int PlaceBinSumW = TermW + 11;

  // ===========================================================================
  // Window sums
  // ===========================================================================
  // Sum 0 and 1 are the pre and main halves of the reference symbol, sum 2
  // and 3 those of the compared symbols. Each term goes to one sum of each
  // marked guard, so one complex adder per guard is enough.
  //
  // Before the compared symbols, sum 2 of guard j holds the trial sum of
  // lag step j, and the lag pick clears it after reading it.
  //
  // The sums are idle once the guard is decided, so they also hold the
  // placement and tracking bins. Placement bin i keeps its prefix mismatch in
  // sum (i / 2) % 4 of guard i / 8. Tracking bin i keeps its c in sum i % 4 of
  // guard i / 4, and its e in sum (i / 2) % 4 of guard 4 + i / 8. A real
  // value sits in the real part for an even i and in the imaginary part for
  // an odd i.
  localparam int NumSums = 4;
  localparam int RecordSum = 0;
  localparam int TrialSum = 2;
  localparam int CorrGuards = 4;
  localparam int EnergyGuard = 4;

  logic                        track_idle;
  logic                        track_term;
  logic                        track_new_bin;
  logic                        place_term;
  logic        [TrackBinW-1:0] open_bin_q;
  logic signed [     SumW-1:0] sum_re_q      [NumGuards] [NumSums];
  logic signed [     SumW-1:0] sum_im_q      [NumGuards] [NumSums];
  logic        [     SumW-1:0] phi_q         [NumGuards];
  logic        [NumGuards-1:0] sum_en;
  logic        [          1:0] sum_sel       [NumGuards];
  logic        [NumGuards-1:0] keep_re;
  logic        [NumGuards-1:0] keep_im;
  logic signed [     SumW-1:0] addend_re     [NumGuards];
  logic signed [     SumW-1:0] addend_im     [NumGuards];
  logic signed [     SumW-1:0] base_re       [NumGuards];
  logic signed [     SumW-1:0] base_im       [NumGuards];
  logic        [NumGuards-1:0] record_en;
  logic        [     SumW-1:0] record;
  logic        [NumGuards-1:0] lag_clear;
  logic signed [    TermW-1:0] trial_re;
  logic signed [    TermW-1:0] trial_im;

  assign trial_re = term_re_i >>> term_tag_i.trial_shift;
  assign trial_im = term_im_i >>> term_tag_i.trial_shift;

  assign track_term = term_valid_i && term_tag_i.track && track_idle;
  assign track_new_bin = term_tag_i.track_first || (term_tag_i.track_bin != open_bin_q);
  assign place_term = term_valid_i && term_tag_i.place;

  // ===========================================================================
  // Placement mismatch
  // ===========================================================================
  // Each term adds max(0, Ms e - 2 Re(c conj(Sn))) >> 8 to its bin, where Sn
  // is the compared main sum of the chosen guard halved to 8 bits and Ms its
  // magnitude estimate. That is |Sn| |a - b'|**2, with b' the partner turned
  // back by the carrier phase of the search, so the carrier offset does not
  // lift the bins where the prefix repeats. Ms = max(h, h - h/8 + l/2) of the
  // larger and smaller part lies at most 0.8 percent above |Sn|. The bin sum is
  // written four clocks after the term, when no other term reaches the sums.
  localparam int PhaseSumW = 8;
  localparam int ScaleW = PhaseSumW + 1;
  localparam int ProductW = TermW + ScaleW;
  localparam int WeighW = ProductW + 4;

  logic                        phase_busy_q;
  logic signed [     SumW-1:0] phase_re_q;
  logic signed [     SumW-1:0] phase_im_q;
  logic                        phase_fit;
  logic signed [PhaseSumW-1:0] norm_re;
  logic signed [PhaseSumW-1:0] norm_im;
  logic        [PhaseSumW-1:0] norm_re_abs;
  logic        [PhaseSumW-1:0] norm_im_abs;
  logic        [PhaseSumW-1:0] norm_high;
  logic        [PhaseSumW-1:0] norm_low;
  logic        [   ScaleW-1:0] norm_blend;
  logic        [   ScaleW-1:0] scale_q;
  logic        [    TermW-1:0] hold_energy_q;
  logic signed [    TermW-1:0] hold_re_q;
  logic signed [    TermW-1:0] hold_im_q;
  logic        [          1:0] weigh_step_q;
  logic signed [      TermW:0] factor_a;
  logic signed [     ScaleW:0] factor_b;
  logic signed [ ProductW+1:0] product;
  logic signed [   WeighW-1:0] weigh_q;
  logic signed [   WeighW-1:0] weigh;
  logic                        write_q;
  logic        [      TermW:0] write_value_q;
  logic        [PlaceBinW-1:0] write_bin_q;
  logic                        write_load_q;
  logic                        write_last_q;
  logic                        place_write;

  // the sum is halved until both parts fit the cut width
  assign phase_fit = (phase_re_q[SumW-1:PhaseSumW-1] == '0 || phase_re_q[SumW-1:PhaseSumW-1] == '1)
      && (phase_im_q[SumW-1:PhaseSumW-1] == '0 || phase_im_q[SumW-1:PhaseSumW-1] == '1);
  assign norm_re = phase_re_q[PhaseSumW-1:0];
  assign norm_im = phase_im_q[PhaseSumW-1:0];

  assign norm_re_abs = norm_re[PhaseSumW-1] ? -norm_re : norm_re;
  assign norm_im_abs = norm_im[PhaseSumW-1] ? -norm_im : norm_im;
  assign norm_high = (norm_re_abs > norm_im_abs) ? norm_re_abs : norm_im_abs;
  assign norm_low = (norm_re_abs > norm_im_abs) ? norm_im_abs : norm_re_abs;
  assign norm_blend = ScaleW'(norm_high) - ScaleW'(norm_high >> 3) + ScaleW'(norm_low >> 1);

  // one multiplier over the three clocks after a term, e Ms then c.re Sn.re
  // and c.im Sn.im, because terms of the chosen guard are a sample apart
  always_comb begin
    factor_a = signed'({1'b0, hold_energy_q});
    factor_b = signed'({1'b0, scale_q});
    if (weigh_step_q == 2'd2) begin
      factor_a = (TermW + 1)'(hold_re_q);
      factor_b = (ScaleW + 1)'(norm_re);
    end else if (weigh_step_q == 2'd3) begin
      factor_a = (TermW + 1)'(hold_im_q);
      factor_b = (ScaleW + 1)'(norm_im);
    end
  end

  assign product = factor_a * factor_b;
  assign weigh = weigh_q - (WeighW'(product) <<< 1);

  assign place_write = write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bin_q <= '0;
    end else if (term_valid_i && term_tag_i.track) begin
      open_bin_q <= term_tag_i.track_bin;
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_acc
    // slot and addend of the term
    always_comb begin
      sum_en[g]    = term_valid_i && term_tag_i.add[g];
      sum_sel[g]   = {!term_tag_i.ref_sym[g], term_tag_i.main[g]};
      keep_re[g]   = 1'b1;
      keep_im[g]   = 1'b1;
      addend_re[g] = term_tag_i.trial ? SumW'(trial_re) : SumW'(term_re_i);
      addend_im[g] = term_tag_i.trial ? SumW'(trial_im) : SumW'(term_im_i);
      if (place_term) begin
        sum_en[g] = 1'b0;
      end else if (place_write) begin
        sum_en[g]    = (g < CorrGuards) && (write_bin_q[4:3] == 2'(g));
        sum_sel[g]   = write_bin_q[2:1];
        keep_re[g]   = !(write_load_q && !write_bin_q[0]);
        keep_im[g]   = !(write_load_q && write_bin_q[0]);
        addend_re[g] = write_bin_q[0] ? '0 : SumW'(write_value_q);
        addend_im[g] = write_bin_q[0] ? SumW'(write_value_q) : '0;
      end else if (track_term) begin
        if (g < CorrGuards) begin
          sum_en[g]  = term_tag_i.track_bin[3:2] == 2'(g);
          sum_sel[g] = term_tag_i.track_bin[1:0];
          keep_re[g] = !track_new_bin;
          keep_im[g] = !track_new_bin;
        end else begin
          sum_en[g]    = (g - EnergyGuard < 2) && (term_tag_i.track_bin[3] == 1'(g - EnergyGuard));
          sum_sel[g]   = term_tag_i.track_bin[2:1];
          keep_re[g]   = !(track_new_bin && !term_tag_i.track_bin[0]);
          keep_im[g]   = !(track_new_bin && term_tag_i.track_bin[0]);
          addend_re[g] = term_tag_i.track_bin[0] ? '0 : SumW'(term_energy_i);
          addend_im[g] = term_tag_i.track_bin[0] ? SumW'(term_energy_i) : '0;
        end
      end
    end

    assign base_re[g] = keep_re[g] ? sum_re_q[g][sum_sel[g]] : '0;
    assign base_im[g] = keep_im[g] ? sum_im_q[g][sum_sel[g]] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 0; k < NumSums; k++) begin
          sum_re_q[g][k] <= '0;
          sum_im_q[g][k] <= '0;
        end
        phi_q[g] <= '0;
      end else if (clear_i) begin
        for (int k = 0; k < NumSums; k++) begin
          sum_re_q[g][k] <= '0;
          sum_im_q[g][k] <= '0;
        end
        phi_q[g] <= '0;
      end else if (record_en[g]) begin
        sum_re_q[g][RecordSum] <= record;
      end else if (lag_clear[g]) begin
        sum_re_q[g][TrialSum] <= '0;
        sum_im_q[g][TrialSum] <= '0;
      end else if (sum_en[g]) begin
        sum_re_q[g][sum_sel[g]] <= base_re[g] + addend_re[g];
        sum_im_q[g][sum_sel[g]] <= base_im[g] + addend_im[g];
        if (!track_term && !place_term && !place_write && sum_sel[g] == 2'd3) begin
          phi_q[g] <= phi_q[g] + SumW'(term_energy_i);
        end
      end
    end
  end

  // one read port over the sums, shared by the decision, the placement and
  // the tracking bins, and one over the tracking bin energies
  logic                           lag_seq_q;
  logic        [   LagIndexW-1:0] lag_step_q;
  logic        [             2:0] read_guard;
  logic        [             1:0] read_sel;
  logic        [   TrackBinW-1:0] track_read_bin;
  logic        [   PlaceBinW-1:0] place_read_bin;
  logic                           place_idle;
  logic signed [        SumW-1:0] read_re;
  logic signed [        SumW-1:0] read_im;
  logic                           result_valid_q;
  logic        [             2:0] result_guard_q;
  logic        [TrackBinSumW-1:0] read_energy;
  logic        [PlaceBinSumW-1:0] read_mismatch;
  logic                           seq_q;
  logic                           pick_q;
  logic        [             2:0] cand_q;
  logic        [       StepW-1:0] step_q;
  logic        [             1:0] feed_sum;
  logic                           track_feed;
  logic signed [     CordicW-1:0] track_feed_re;
  logic signed [     CordicW-1:0] track_feed_im;

  always_comb begin
    if (seq_q || pick_q) begin
      read_guard = cand_q;
      read_sel   = pick_q ? 2'(RecordSum) : feed_sum;
    end else if (result_valid_q) begin
      read_guard = result_guard_q;
      read_sel   = 2'd3;
    end else if (!place_idle) begin
      read_guard = {1'b0, place_read_bin[4:3]};
      read_sel   = place_read_bin[2:1];
    end else begin
      read_guard = {1'b0, track_read_bin[3:2]};
      read_sel   = track_read_bin[1:0];
    end
  end

  assign read_re = sum_re_q[read_guard][read_sel];
  assign read_im = sum_im_q[read_guard][read_sel];
  assign read_mismatch = PlaceBinSumW'(place_read_bin[0] ? read_im : read_re);
  assign read_energy = TrackBinSumW'(track_read_bin[0] ?
      sum_im_q[EnergyGuard+int'(track_read_bin[3])][track_read_bin[2:1]] :
      sum_re_q[EnergyGuard+int'(track_read_bin[3])][track_read_bin[2:1]]);

  // ===========================================================================
  // Lag pick
  // ===========================================================================
  // One trial sum a clock through its own read, each measured in the next
  // clock as max(h, h - h/8 + l/2) of its larger and smaller part. The
  // measure is registered apart from the read, so the sum select and the
  // comparisons of the measure do not share one clock. The trial sums stay
  // below 2**31, so the low LagMagW bits of a sum are exact.
  localparam int LagMagW = 32;

  logic                        lag_start;
  logic                        lag_last;
  logic signed [  LagMagW-1:0] lag_re;
  logic signed [  LagMagW-1:0] lag_im;
  logic                        lag_measure_q;
  logic                        lag_measure_last_q;
  logic        [LagIndexW-1:0] lag_measure_step_q;
  logic        [  LagMagW-1:0] lag_re_abs_q;
  logic        [  LagMagW-1:0] lag_im_abs_q;
  logic        [  LagMagW-1:0] lag_high;
  logic        [  LagMagW-1:0] lag_low;
  logic        [    LagMagW:0] lag_blend;
  logic        [    LagMagW:0] lag_mag;
  logic        [    LagMagW:0] lag_best_q;
  logic        [LagIndexW-1:0] lag_best_index_q;
  logic                        lag_take;
  logic                        lag_valid_q;
  logic        [LagIndexW-1:0] lag_index_q;

  assign lag_start = term_valid_i && term_tag_i.trial && term_tag_i.trial_last;
  assign lag_last = lag_step_q == (LagIndexW'(lag_span_i) << 1);
  assign lag_re = LagMagW'(sum_re_q[lag_step_q][TrialSum]);
  assign lag_im = LagMagW'(sum_im_q[lag_step_q][TrialSum]);

  // measure of the sum read in the clock before
  assign lag_high = (lag_re_abs_q > lag_im_abs_q) ? lag_re_abs_q : lag_im_abs_q;
  assign lag_low = (lag_re_abs_q > lag_im_abs_q) ? lag_im_abs_q : lag_re_abs_q;
  assign lag_blend = (LagMagW + 1)'(lag_high) - (LagMagW + 1)'(lag_high >> 3)
      + (LagMagW + 1)'(lag_low >> 1);
  assign lag_mag = (lag_blend > (LagMagW + 1)'(lag_high)) ? lag_blend : (LagMagW + 1)'(lag_high);
  // a tie keeps the earlier step, the later lag
  assign lag_take = (lag_measure_step_q == '0) || (lag_mag > lag_best_q);

  always_comb begin
    lag_clear = '0;
    for (int g = 0; g <= 2 * MaxLagSpan; g++) begin
      lag_clear[g] = lag_seq_q && (lag_step_q == LagIndexW'(g));
    end
  end

  always_ff @(posedge clk_i) begin
    if (lag_seq_q) begin
      lag_re_abs_q <= lag_re[LagMagW-1] ? -lag_re : lag_re;
      lag_im_abs_q <= lag_im[LagMagW-1] ? -lag_im : lag_im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_seq_q          <= 1'b0;
      lag_step_q         <= '0;
      lag_measure_q      <= 1'b0;
      lag_measure_last_q <= 1'b0;
      lag_measure_step_q <= '0;
      lag_best_q         <= '0;
      lag_best_index_q   <= '0;
      lag_valid_q        <= 1'b0;
      lag_index_q        <= '0;
    end else if (clear_i) begin
      lag_seq_q     <= 1'b0;
      lag_step_q    <= '0;
      lag_measure_q <= 1'b0;
      lag_valid_q   <= 1'b0;
    end else begin
      // read
      lag_measure_q      <= lag_seq_q;
      lag_measure_last_q <= lag_seq_q && lag_last;
      lag_measure_step_q <= lag_step_q;
      if (lag_seq_q) begin
        lag_step_q <= lag_step_q + 1'b1;
        if (lag_last) begin
          lag_seq_q <= 1'b0;
        end
      end else if (lag_start) begin
        lag_seq_q  <= 1'b1;
        lag_step_q <= '0;
      end

      // measure
      lag_valid_q <= lag_measure_q && lag_measure_last_q;
      if (lag_measure_q) begin
        if (lag_take) begin
          lag_best_q       <= lag_mag;
          lag_best_index_q <= lag_measure_step_q;
        end
        if (lag_measure_last_q) begin
          lag_index_q <= lag_take ? lag_measure_step_q : lag_best_index_q;
        end
      end
    end
  end

  assign lag_valid_o = lag_valid_q;
  assign lag_index_o = lag_index_q;

  // ===========================================================================
  // Decision sequence
  // ===========================================================================
  // Measure pass: per candidate four magnitudes, the balance angles and the
  // share angle, all through one CORDIC. The CORDIC takes a new input in the
  // clock of each result, so the steps are spaced by its latency. Each record
  // {share, distance} goes into the candidate's sum 0, which is not read
  // again, and the pick pass applies the tests once the largest share is
  // known.
  localparam int StepAngleIn = NumSums * CordicLat;
  localparam int StepAngleOut = StepAngleIn + CordicLat;
  localparam int StepShareIn = StepAngleOut + CordicLat;
  localparam int StepEval = StepShareIn + CordicLat;
  localparam int ShareW = PhaseW;
  localparam int ShareCmpW = ShareW + 5;
  localparam logic signed [ShareW-1:0] ShareGate = 16'sd2862;

  logic                        cand_last;
  logic                        cand_skip;
  logic                        feed_mag;
  logic                        take_mag;
  logic        [          1:0] take_sum;
  logic        [     MagW-1:0] mag_q           [NumSums];
  logic signed [   AngleW-1:0] angle_ref_q;
  logic signed [   AngleW-1:0] angle_cmp_q;
  logic        [   AngleW-1:0] distance;
  logic signed [   ShareW-1:0] share;
  logic                        strong_valid_q;
  logic signed [   ShareW-1:0] strong_q;
  logic signed [   ShareW-1:0] record_share;
  logic signed [ShareCmpW-1:0] share_floor;
  logic        [   AngleW-1:0] record_distance;
  logic                        eligible;
  logic                        best_valid_q;
  logic        [   AngleW-1:0] best_distance_q;
  logic        [          2:0] best_guard_q;
  logic                        take;

  assign cand_last = cand_q == 3'(NumGuards - 1);
  assign cand_skip = !mask_i[cand_q];

  // steps of the magnitude inputs and results
  always_comb begin
    feed_mag = 1'b0;
    feed_sum = '0;
    take_mag = 1'b0;
    take_sum = '0;
    for (int k = 0; k < NumSums; k++) begin
      if (step_q == StepW'(k * CordicLat)) begin
        feed_mag = 1'b1;
        feed_sum = 2'(k);
      end
      if (step_q == StepW'((k + 1) * CordicLat)) begin
        take_mag = 1'b1;
        take_sum = 2'(k);
      end
    end
  end

  // CORDIC feed
  logic                      feed_valid;
  logic signed [CordicW-1:0] feed_re;
  logic signed [CordicW-1:0] feed_im;
  logic                      cordic_valid;
  logic        [  CordicW:0] cordic_mag;
  logic        [ PhaseW-1:0] cordic_phase;

  always_comb begin
    feed_valid = 1'b0;
    feed_re = '0;
    feed_im = '0;
    if (track_feed) begin
      feed_valid = 1'b1;
      feed_re = track_feed_re;
      feed_im = track_feed_im;
    end else if (seq_q && !cand_skip) begin
      if (feed_mag) begin
        feed_valid = 1'b1;
        feed_re = CordicW'(read_re);
        feed_im = CordicW'(read_im);
      end else if (step_q == StepW'(StepAngleIn)) begin
        feed_valid = 1'b1;
        feed_re = CordicW'(mag_q[0]);
        feed_im = CordicW'(mag_q[1]);
      end else if (step_q == StepW'(StepAngleOut)) begin
        feed_valid = 1'b1;
        feed_re = CordicW'(mag_q[2]);
        feed_im = CordicW'(mag_q[3]);
      end else if (step_q == StepW'(StepShareIn)) begin
        feed_valid = 1'b1;
        feed_re = CordicW'(phi_q[cand_q]);
        feed_im = CordicW'(mag_q[3]);
      end
    end
  end

  // ===========================================================================
  // Vectoring CORDIC
  // ===========================================================================
  zb_guard_cordic #(
      .W(CordicW)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .feed_valid_i(feed_valid),
      .feed_re_i   (feed_re),
      .feed_im_i   (feed_im),
      .valid_o     (cordic_valid),
      .mag_o       (cordic_mag),
      .phase_o     (cordic_phase)
  );

  // a magnitude of the sums never reaches bit MagW
  logic [CordicW-MagW:0] unused_mag_top;
  assign unused_mag_top = cordic_mag[CordicW:MagW];

  // record of the candidate
  assign distance = (angle_cmp_q >= angle_ref_q) ? angle_cmp_q - angle_ref_q
      : angle_ref_q - angle_cmp_q;
  assign share = signed'(cordic_phase);
  assign record = SumW'({share, distance});

  always_comb begin
    record_en = '0;
    if (seq_q && !cand_skip && step_q == StepW'(StepEval)) begin
      record_en[cand_q] = 1'b1;
    end
  end

  // pick: gate, share of the strongest and smallest balance distance
  logic [SumW-ShareW-AngleW-1:0] unused_record_top;

  assign record_share = read_re[AngleW+:ShareW];
  assign record_distance = read_re[AngleW-1:0];
  assign unused_record_top = read_re[SumW-1:ShareW+AngleW];
  assign share_floor = (ShareCmpW'(strong_q) <<< 3) + (ShareCmpW'(strong_q) <<< 2)
      + ShareCmpW'(strong_q);
  assign eligible = !cand_skip && (record_share > ShareGate)
      && ((ShareCmpW'(record_share) <<< 4) >= share_floor);
  assign take = eligible && (!best_valid_q || (record_distance < best_distance_q));

  always_ff @(posedge clk_i) begin
    if (seq_q && take_mag) begin
      mag_q[take_sum] <= cordic_mag[MagW-1:0];
    end
    if (seq_q && step_q == StepW'(StepAngleOut)) begin
      angle_ref_q <= AngleW'(signed'(cordic_phase));
    end
    if (seq_q && step_q == StepW'(StepShareIn)) begin
      angle_cmp_q <= AngleW'(signed'(cordic_phase));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= 1'b0;
      pick_q          <= 1'b0;
      cand_q          <= '0;
      step_q          <= '0;
      strong_valid_q  <= 1'b0;
      strong_q        <= '0;
      best_valid_q    <= 1'b0;
      best_distance_q <= '0;
      best_guard_q    <= '0;
    end else if (clear_i) begin
      seq_q          <= 1'b0;
      pick_q         <= 1'b0;
      cand_q         <= '0;
      step_q         <= '0;
      strong_valid_q <= 1'b0;
      best_valid_q   <= 1'b0;
    end else if (seq_q) begin
      if (cand_skip || step_q == StepW'(StepEval)) begin
        if (!cand_skip && (!strong_valid_q || share > strong_q)) begin
          strong_valid_q <= 1'b1;
          strong_q       <= share;
        end
        step_q <= '0;
        cand_q <= cand_q + 1'b1;
        if (cand_last) begin
          seq_q  <= 1'b0;
          pick_q <= 1'b1;
          cand_q <= '0;
        end
      end else begin
        step_q <= step_q + 1'b1;
      end
    end else if (pick_q) begin
      if (take) begin
        best_valid_q    <= 1'b1;
        best_distance_q <= record_distance;
        best_guard_q    <= cand_q;
      end
      cand_q <= cand_q + 1'b1;
      if (cand_last) begin
        pick_q <= 1'b0;
      end
    end else if (term_valid_i && term_tag_i.last) begin
      seq_q          <= 1'b1;
      cand_q         <= '0;
      step_q         <= '0;
      strong_valid_q <= 1'b0;
      best_valid_q   <= 1'b0;
    end
  end

  // ===========================================================================
  // Tracking evaluation and loss
  // ===========================================================================
  zb_guard_track_eval #(
      .CordicW(CordicW)
  ) u_track_eval (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (track_term && term_tag_i.track_last && term_tag_i.track_keep),
      .idle_o        (track_idle),
      .read_bin_o    (track_read_bin),
      .read_re_i     (read_re[TrackBinSumW+2:0]),
      .read_im_i     (read_im[TrackBinSumW+2:0]),
      .read_energy_i (read_energy),
      .feed_o        (track_feed),
      .feed_re_o     (track_feed_re),
      .feed_im_o     (track_feed_im),
      .cordic_valid_i(cordic_valid),
      .cordic_mag_i  (cordic_mag),
      .cordic_phase_i(cordic_phase),
      .glen_i        (track_glen_i),
      .stride_log_i  (track_stride_log_i),
      .loss_clear_i  (loss_clear_i),
      .loss_syms_i   (loss_syms_i),
      .loss_thresh_i (loss_thresh_i),
      .stat_o        (stat_o)
  );

  zb_guard_prefix u_prefix (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(prefix_clear_i),
      .void_i (clear_i),
      .busy_i (!track_idle),
      .bin_i  (track_read_bin),
      .re_i   (read_re[TrackBinSumW-1:0]),
      .im_i   (read_im[TrackBinSumW-1:0]),
      .glen_i (track_glen_i),
      .valid_o(prefix_valid_o),
      .mean_o (prefix_mean_o)
  );

  // ===========================================================================
  // Placement evaluation
  // ===========================================================================
  zb_guard_place u_place (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (write_q && write_last_q),
      .fine_i        (place_fine_i),
      .glen_i        (place_glen_i),
      .idle_o        (place_idle),
      .read_bin_o    (place_read_bin),
      .read_value_i  (read_mismatch),
      .valid_o       (place_valid_o),
      .advance_o     (place_advance_o),
      .zone_advance_o(place_zone_advance_o)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  logic result_found_q;
  logic pick_end;

  assign pick_end = pick_q && cand_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_found_q <= 1'b0;
      result_guard_q <= '0;
    end else begin
      result_valid_q <= pick_end && !clear_i;
      if (pick_end) begin
        result_found_q <= best_valid_q || take;
        result_guard_q <= take ? cand_q : best_guard_q;
      end
    end
  end

  // placement phase and bin writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_busy_q  <= 1'b0;
      phase_re_q    <= '0;
      phase_im_q    <= '0;
      scale_q       <= '0;
      weigh_step_q  <= '0;
      hold_energy_q <= '0;
      hold_re_q     <= '0;
      hold_im_q     <= '0;
      weigh_q       <= '0;
      write_q       <= 1'b0;
      write_value_q <= '0;
      write_bin_q   <= '0;
      write_load_q  <= 1'b0;
      write_last_q  <= 1'b0;
    end else if (clear_i) begin
      phase_busy_q <= 1'b0;
      weigh_step_q <= '0;
      write_q      <= 1'b0;
    end else begin
      // sum 3 of the chosen guard in the clock of the result, then halved
      if (result_valid_q) begin
        phase_busy_q <= 1'b1;
        phase_re_q   <= read_re;
        phase_im_q   <= read_im;
      end else if (phase_busy_q && !phase_fit) begin
        phase_re_q <= phase_re_q >>> 1;
        phase_im_q <= phase_im_q >>> 1;
      end else begin
        phase_busy_q <= 1'b0;
      end
      scale_q <= (norm_blend > ScaleW'(norm_high)) ? norm_blend : ScaleW'(norm_high);

      if (place_term) begin
        weigh_step_q  <= 2'd1;
        hold_energy_q <= term_energy_i;
        hold_re_q     <= term_re_i;
        hold_im_q     <= term_im_i;
        write_bin_q   <= term_tag_i.place_bin;
        write_load_q  <= term_tag_i.place_load;
        write_last_q  <= term_tag_i.place_last;
      end else if (weigh_step_q != '0) begin
        weigh_step_q <= (weigh_step_q == 2'd3) ? '0 : weigh_step_q + 1'b1;
      end
      weigh_q <= (weigh_step_q == 2'd1) ? WeighW'(product) : weigh;
      write_q <= weigh_step_q == 2'd3;
      if (weigh_step_q == 2'd3) begin
        write_value_q <= weigh[WeighW-1] ? '0 : (TermW + 1)'(weigh >>> PhaseSumW);
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_found_o = result_found_q;
  assign result_guard_o = result_found_q ? result_guard_q : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(term_during_decision, term_valid_i && (seq_q || pick_q))
  `ZB_ASSERT_NEVER(term_during_lag_pick, term_valid_i && lag_seq_q)
  `ZB_ASSERT_NEVER(lag_pick_clash, lag_seq_q && (seq_q || pick_q || !track_idle || !place_idle))
  logic cordic_due;

  assign cordic_due = seq_q && !cand_skip && (take_mag || step_q == StepW'(StepAngleOut)
      || step_q == StepW'(StepShareIn) || step_q == StepW'(StepEval));

  `ZB_ASSERT(cordic_in_step, cordic_due |-> cordic_valid)
  `ZB_ASSERT_KNOWN(result_valid_known, result_valid_o)
  `ZB_ASSERT_NEVER(track_busy_term, term_valid_i && term_tag_i.track && !track_idle)
  `ZB_ASSERT_NEVER(track_feed_clash, track_feed && seq_q)
  `ZB_ASSERT_NEVER(pick_in_measure, seq_q && pick_q)
  `ZB_ASSERT_NEVER(place_term_busy, place_term && !place_idle)
  `ZB_ASSERT_NEVER(
      place_write_clash,
      place_write && term_valid_i && (|term_tag_i.add || term_tag_i.track || term_tag_i.place))
  `ZB_ASSERT_NEVER(place_read_clash, !place_idle && (seq_q || pick_q || !track_idle))

endmodule
