// =============================================================================
// zb_guard_track_eval.sv : prefix peak, carrier phase and loss of signal
// =============================================================================

module zb_guard_track_eval
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    parameter  int CordicW  = TermW + 17,
    localparam int BinW     = TermW + 7,
    localparam int MoveSumW = BinW + 3
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // last term of a kept window
    input  logic                          start_i,
    output logic                          idle_o,
    // bin reads from the window sums
    output logic         [ TrackBinW-1:0] read_bin_o,
    input  logic signed  [  MoveSumW-1:0] read_re_i,
    input  logic signed  [  MoveSumW-1:0] read_im_i,
    input  logic         [      BinW-1:0] read_energy_i,
    // shared CORDIC
    output logic                          feed_o,
    output logic signed  [   CordicW-1:0] feed_re_o,
    output logic signed  [   CordicW-1:0] feed_im_o,
    input  logic                          cordic_valid_i,
    input  logic         [     CordicW:0] cordic_mag_i,
    input  logic         [    PhaseW-1:0] cordic_phase_i,
    // window and loss settings
    input  logic         [ GuardLenW-1:0] glen_i,
    input  logic         [StrideLogW-1:0] stride_log_i,
    input  logic                          loss_clear_i,
    input  logic         [           7:0] loss_syms_i,
    input  logic         [   MetricW-1:0] loss_thresh_i,
    output zb_win_stat_t                  stat_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  // at most 128 terms a bin, because 8 s <= G and 4 G <= s D
  localparam int PeakBins = 8;
  localparam int DivW = MoveSumW + 4;
  localparam int TrackMagW = DivW;
  localparam logic [9:0] HalfGainNum = 10'd843;
  localparam int HalfGainShift = 10;
  localparam int DivSteps = 16;
  localparam int JW = 4;
  // published windows summed coherently for the loss test
  localparam int LossWins = 8;
  localparam int HistW = 3;
  localparam int LossSumW = MoveSumW + 3;
  localparam int TermsW = 14;
  localparam int ScoreW = 2 * MetricW + TermsW;
  localparam int SquareW = 2 * MetricW;
  localparam int ScoreStepW = 6;
  // A moving sum stays below 2**38 per component, so the average of its top
  // 29 bits weighted 1/8 fits 32 bits signed.
  localparam int AvgDrop = 10;
  localparam int AvgShift = 3;
  localparam int AvgW = 32;
  localparam int AvgMagW = AvgW + 2;

  typedef enum logic [4:0] {
    TRACK_IDLE,
    TRACK_TOP_FEED,
    TRACK_TOP_WAIT,
    TRACK_SUM,
    TRACK_FLOOR_FEED,
    TRACK_FLOOR_WAIT,
    TRACK_FEED,
    TRACK_WAIT,
    TRACK_NEXT,
    TRACK_ADD,
    TRACK_GAIN,
    TRACK_DIV,
    TRACK_LOSS_FEED,
    TRACK_LOSS_WAIT,
    TRACK_LOSS_GAIN,
    TRACK_LOSS_DIV,
    TRACK_SCORE,
    TRACK_PUBLISH
  } track_state_e;

  // ===========================================================================
  // Peak search
  // ===========================================================================
  // The first eight bins form M(0), and each later step drops bin j and adds
  // bin j + 8, one bin a clock through the read port.
  track_state_e                 state_q;
  logic         [          3:0] count_q;
  logic         [       JW-1:0] j_q;
  logic signed  [ MoveSumW-1:0] move_re_q;
  logic signed  [ MoveSumW-1:0] move_im_q;
  logic         [ MoveSumW-1:0] move_e_q;
  logic         [TrackMagW-1:0] best_mag_q;
  logic         [   PhaseW-1:0] best_phase_q;
  logic         [ MoveSumW-1:0] best_e_q;
  logic signed  [ MoveSumW-1:0] ref_re_q;
  logic signed  [ MoveSumW-1:0] ref_im_q;
  logic         [ MoveSumW-1:0] ref_e_q;
  logic         [TrackMagW-1:0] ref_mag_q;
  logic                         ref_valid_q;
  logic                         take_ref;
  logic                         reach_q;
  logic         [  AvgMagW-1:0] top_q;
  logic         [  AvgMagW-1:0] floor;
  logic signed  [     AvgW-1:0] avg_re_q     [PeakBins+1];
  logic signed  [     AvgW-1:0] avg_im_q     [PeakBins+1];
  logic signed  [     AvgW-1:0] avg_re_next;
  logic signed  [     AvgW-1:0] avg_im_next;
  logic                         avg_feed;
  logic                         avg_take;
  logic signed  [ MoveSumW-1:0] hist_re_q    [LossWins-1];
  logic signed  [ MoveSumW-1:0] hist_im_q    [LossWins-1];
  logic         [ MoveSumW-1:0] hist_e_q     [LossWins-1];
  logic         [    HistW-1:0] hist_n_q;
  logic signed  [ LossSumW-1:0] run_re_q;
  logic signed  [ LossSumW-1:0] run_im_q;
  logic         [ LossSumW-1:0] run_e_q;
  logic                         hist_full;
  logic         [  MetricW-1:0] metric_q;
  logic         [ LossSumW-1:0] gain_in;
  logic         [     DivW-1:0] gain_next;
  logic         [ LossSumW-1:0] loss_e_q;
  logic         [       JW-1:0] best_j_q;
  logic         [     DivW-1:0] div_den_q;
  logic         [     DivW-1:0] div_rem_q;
  logic         [  MetricW-1:0] div_quot_q;
  logic         [          4:0] div_step_q;
  logic         [     DivW-1:0] div_shift;
  logic                         take_peak;

  // ===========================================================================
  // Loss score
  // ===========================================================================
  // The products of the loss test, bar = THRESH^2 << 8 and score = metric^2
  // terms, are formed by one shift-and-add adder, a bit a clock, most
  // significant first: THRESH^2 for 16 clocks, metric^2 for 16 and the score
  // for 14. Windows are thousands of clocks apart, so the 46 clocks are free.
  localparam int SquareStart = MetricW;
  localparam int ScoreStart = 2 * MetricW;
  localparam int ScoreEnd = 2 * MetricW + TermsW;

  logic [ScoreStepW-1:0] score_step_q;
  logic [    ScoreW-1:0] score_acc_q;
  logic [   SquareW-1:0] square_q;
  logic [   SquareW-1:0] bar_q;
  logic                  below_q;
  logic [    TermsW-1:0] terms;
  logic                  score_bit;
  logic [    ScoreW-1:0] score_addend;
  logic [    ScoreW-1:0] score_next;

  always_comb begin
    if (score_step_q < ScoreStepW'(SquareStart)) begin
      score_bit    = loss_thresh_i[4'(MetricW - 1)-score_step_q[3:0]];
      score_addend = ScoreW'(loss_thresh_i);
    end else if (score_step_q < ScoreStepW'(ScoreStart)) begin
      score_bit    = div_quot_q[4'(MetricW - 1)-score_step_q[3:0]];
      score_addend = ScoreW'(div_quot_q);
    end else begin
      score_bit    = terms[4'(TermsW - 1)-4'(score_step_q-ScoreStepW'(ScoreStart))];
      score_addend = ScoreW'(square_q);
    end
  end
  assign score_next = (score_acc_q << 1) + (score_bit ? score_addend : '0);

  assign idle_o = state_q == TRACK_IDLE;
  logic signed [LossSumW-1:0] loss_re;
  logic signed [LossSumW-1:0] loss_im;
  logic        [LossSumW-1:0] loss_e;

  assign avg_feed = (state_q == TRACK_TOP_FEED) || (state_q == TRACK_FLOOR_FEED);
  assign feed_o   = (state_q == TRACK_FEED) || (state_q == TRACK_LOSS_FEED) || avg_feed;

  always_comb begin
    if (state_q == TRACK_LOSS_FEED) begin
      feed_re_o = CordicW'(loss_re);
      feed_im_o = CordicW'(loss_im);
    end else if (avg_feed) begin
      feed_re_o = CordicW'(avg_re_q[j_q]);
      feed_im_o = CordicW'(avg_im_q[j_q]);
    end else begin
      feed_re_o = CordicW'(move_re_q);
      feed_im_o = CordicW'(move_im_q);
    end
  end

  // bin read by the sum, drop and add steps
  always_comb begin
    case (state_q)
      TRACK_SUM: read_bin_o = count_q;
      TRACK_ADD: read_bin_o = j_q + 4'(PeakBins);
      default:   read_bin_o = j_q;
    endcase
  end

  assign take_peak = (j_q == '0) || (cordic_mag_i > (CordicW + 1)'(best_mag_q));
  // The divisors (F 843) >> 10 are formed in the divisor register, a bit of
  // 843 a clock from the least significant, halving after every add. The
  // halvings drop only bits that the final shift drops.
  assign gain_in = (state_q == TRACK_LOSS_GAIN) ? loss_e_q : LossSumW'(best_e_q);
  assign gain_next = (div_den_q + (HalfGainNum[div_step_q[3:0]] ? DivW'(gain_in) : '0)) >> 1;

  // largest sum among the positions whose average reaches the floor
  assign floor = top_q - (top_q >> 2);
  assign take_ref = reach_q && (!ref_valid_q || (cordic_mag_i > (CordicW + 1)'(ref_mag_q)));

  // coherent average of the moving sums at each position
  assign avg_take = (state_q == TRACK_WAIT) && cordic_valid_i && !clear_i;
  assign avg_re_next = avg_re_q[j_q] - (avg_re_q[j_q] >>> AvgShift) + AvgW'(move_re_q >>> AvgDrop);
  assign avg_im_next = avg_im_q[j_q] - (avg_im_q[j_q] >>> AvgShift) + AvgW'(move_im_q >>> AvgDrop);

  // the window and up to seven before it, all of one acquisition
  assign hist_full = hist_n_q == HistW'(LossWins - 1);
  assign loss_re = LossSumW'(ref_re_q) + run_re_q;
  assign loss_im = LossSumW'(ref_im_q) + run_im_q;
  assign loss_e = LossSumW'(ref_e_q) + run_e_q;
  assign div_shift = div_rem_q << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= TRACK_IDLE;
      count_q      <= '0;
      j_q          <= '0;
      move_re_q    <= '0;
      move_im_q    <= '0;
      move_e_q     <= '0;
      best_mag_q   <= '0;
      best_phase_q <= '0;
      best_e_q     <= '0;
      ref_re_q     <= '0;
      ref_im_q     <= '0;
      ref_e_q      <= '0;
      ref_mag_q    <= '0;
      ref_valid_q  <= 1'b0;
      reach_q      <= 1'b0;
      top_q        <= '0;
      metric_q     <= '0;
      best_j_q     <= '0;
      div_den_q    <= '0;
      loss_e_q     <= '0;
      div_rem_q    <= '0;
      div_quot_q   <= '0;
      div_step_q   <= '0;
      score_step_q <= '0;
      score_acc_q  <= '0;
      square_q     <= '0;
      bar_q        <= '0;
      below_q      <= 1'b0;
    end else if (clear_i) begin
      state_q <= TRACK_IDLE;
    end else begin
      case (state_q)
        TRACK_IDLE: begin
          if (start_i) begin
            state_q     <= TRACK_TOP_FEED;
            top_q       <= '0;
            ref_valid_q <= 1'b0;
            count_q     <= '0;
            j_q         <= '0;
            move_re_q   <= '0;
            move_im_q   <= '0;
            move_e_q    <= '0;
          end
        end
        // largest average before the window, one position a CORDIC pass
        TRACK_TOP_FEED: begin
          state_q <= TRACK_TOP_WAIT;
        end
        TRACK_TOP_WAIT: begin
          if (cordic_valid_i) begin
            if (cordic_mag_i > (CordicW + 1)'(top_q)) begin
              top_q <= AvgMagW'(cordic_mag_i);
            end
            if (j_q == JW'(PeakBins)) begin
              state_q <= TRACK_SUM;
              j_q     <= '0;
            end else begin
              state_q <= TRACK_TOP_FEED;
              j_q     <= j_q + 1'b1;
            end
          end
        end
        TRACK_SUM: begin
          move_re_q <= move_re_q + read_re_i;
          move_im_q <= move_im_q + read_im_i;
          move_e_q  <= move_e_q + MoveSumW'(read_energy_i);
          count_q   <= count_q + 1'b1;
          if (count_q == 4'(PeakBins - 1)) begin
            state_q <= TRACK_FLOOR_FEED;
          end
        end
        TRACK_FLOOR_FEED: begin
          state_q <= TRACK_FLOOR_WAIT;
        end
        TRACK_FLOOR_WAIT: begin
          if (cordic_valid_i) begin
            state_q <= TRACK_FEED;
            reach_q <= cordic_mag_i >= (CordicW + 1)'(floor);
          end
        end
        TRACK_FEED: begin
          state_q <= TRACK_WAIT;
        end
        TRACK_WAIT: begin
          if (cordic_valid_i) begin
            state_q <= TRACK_NEXT;
            if (take_peak) begin
              best_mag_q   <= TrackMagW'(cordic_mag_i);
              best_phase_q <= cordic_phase_i;
              best_e_q     <= move_e_q;
              best_j_q     <= j_q;
            end
            if (take_ref) begin
              ref_re_q    <= move_re_q;
              ref_im_q    <= move_im_q;
              ref_e_q     <= move_e_q;
              ref_mag_q   <= TrackMagW'(cordic_mag_i);
              ref_valid_q <= 1'b1;
            end
          end
        end
        TRACK_NEXT: begin
          if (j_q == JW'(PeakBins)) begin
            state_q    <= TRACK_GAIN;
            div_den_q  <= '0;
            div_rem_q  <= best_mag_q;
            div_quot_q <= '0;
            div_step_q <= '0;
          end else begin
            state_q   <= TRACK_ADD;
            move_re_q <= move_re_q - read_re_i;
            move_im_q <= move_im_q - read_im_i;
            move_e_q  <= move_e_q - MoveSumW'(read_energy_i);
          end
        end
        TRACK_ADD: begin
          state_q   <= TRACK_FLOOR_FEED;
          j_q       <= j_q + 1'b1;
          move_re_q <= move_re_q + read_re_i;
          move_im_q <= move_im_q + read_im_i;
          move_e_q  <= move_e_q + MoveSumW'(read_energy_i);
        end
        TRACK_GAIN, TRACK_LOSS_GAIN: begin
          div_den_q  <= gain_next;
          div_step_q <= div_step_q + 1'b1;
          if (div_step_q == 5'(HalfGainShift - 1)) begin
            state_q    <= (state_q == TRACK_GAIN) ? TRACK_DIV : TRACK_LOSS_DIV;
            div_step_q <= '0;
          end
        end
        TRACK_DIV, TRACK_LOSS_DIV: begin
          // restoring division of a magnitude below the divisor, one bit a clock
          if (div_step_q == '0 && (div_den_q == '0 || div_rem_q >= div_den_q)) begin
            div_quot_q <= (div_den_q == '0) ? '0 : '1;
            state_q    <= (state_q == TRACK_DIV) ? TRACK_LOSS_FEED : TRACK_SCORE;
          end else begin
            if (div_shift >= div_den_q) begin
              div_rem_q  <= div_shift - div_den_q;
              div_quot_q <= {div_quot_q[MetricW-2:0], 1'b1};
            end else begin
              div_rem_q  <= div_shift;
              div_quot_q <= {div_quot_q[MetricW-2:0], 1'b0};
            end
            div_step_q <= div_step_q + 1'b1;
            if (div_step_q == 5'(DivSteps - 1)) begin
              state_q <= (state_q == TRACK_DIV) ? TRACK_LOSS_FEED : TRACK_SCORE;
            end
          end
        end
        // the energy sum is registered here, so that the adder tree and the
        // gain multiply take a clock each
        TRACK_LOSS_FEED: begin
          state_q  <= TRACK_LOSS_WAIT;
          metric_q <= div_quot_q;
          loss_e_q <= loss_e;
        end
        TRACK_LOSS_WAIT: begin
          if (cordic_valid_i) begin
            state_q    <= TRACK_LOSS_GAIN;
            div_den_q  <= '0;
            div_rem_q  <= DivW'(cordic_mag_i);
            div_quot_q <= '0;
            div_step_q <= '0;
          end
          score_step_q <= '0;
          score_acc_q  <= '0;
        end
        TRACK_SCORE: begin
          score_step_q <= score_step_q + 1'b1;
          score_acc_q  <= score_next;
          if (score_step_q == ScoreStepW'(SquareStart - 1)) begin
            bar_q       <= SquareW'(score_next);
            score_acc_q <= '0;
          end
          if (score_step_q == ScoreStepW'(ScoreStart - 1)) begin
            square_q    <= SquareW'(score_next);
            score_acc_q <= '0;
          end
          if (score_step_q == ScoreStepW'(ScoreEnd - 1)) begin
            state_q <= TRACK_PUBLISH;
            below_q <= score_next < (ScoreW'(bar_q) << 8);
          end
        end
        default: begin
          state_q <= TRACK_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Status and loss
  // ===========================================================================
  // A correlation is weak when it lies less than LOSS_CFG.THRESH (Q4.12) noise
  // standard deviations above zero: 2 |M| / F * sqrt(windows * G / s) below
  // it. The loss test sums the last eight published windows coherently. A
  // window picks its largest sum only among the positions whose coherent
  // average reaches 3/4 of the largest. Under a 0 dB echo averages of
  // magnitudes do not separate a position that holds the prefix from one
  // that holds only self-noise, and a sum picked there cancels the others.
  logic                     publish;
  zb_win_stat_t             stat_q;
  logic         [      7:0] weak_count_q;
  logic         [      7:0] weak_next;
  logic                     below_threshold;
  logic         [JW+14-1:0] peak_pos;
  logic signed  [MoveW-1:0] fine_timing;

  assign publish = (state_q == TRACK_PUBLISH) && !clear_i;

  // a sum of fewer windows is never weak, so a new run cannot fire at once
  assign terms = (glen_i >> stride_log_i) * TermsW'(LossWins);
  assign below_threshold = below_q && hist_full;
  assign weak_next = (weak_count_q == '1) ? weak_count_q : weak_count_q + 1'b1;
  assign peak_pos = (JW + 14)'(best_j_q) * (JW + 14)'(glen_i);
  assign fine_timing = MoveW'(peak_pos >> 3) - MoveW'(glen_i >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q       <= '0;
      weak_count_q <= '0;
      hist_n_q     <= '0;
      run_re_q     <= '0;
      run_im_q     <= '0;
      run_e_q      <= '0;
      for (int k = 0; k <= PeakBins; k++) begin
        avg_re_q[k] <= '0;
        avg_im_q[k] <= '0;
      end
      for (int k = 0; k < LossWins - 1; k++) begin
        hist_re_q[k] <= '0;
        hist_im_q[k] <= '0;
        hist_e_q[k]  <= '0;
      end
    end else begin
      stat_q.lost <= 1'b0;
      if (loss_clear_i) begin
        weak_count_q <= '0;
        hist_n_q     <= '0;
        run_re_q     <= '0;
        run_im_q     <= '0;
        run_e_q      <= '0;
        for (int k = 0; k <= PeakBins; k++) begin
          avg_re_q[k] <= '0;
          avg_im_q[k] <= '0;
        end
      end else if (avg_take) begin
        avg_re_q[j_q] <= avg_re_next;
        avg_im_q[j_q] <= avg_im_next;
      end else if (publish) begin
        stat_q.fine_timing  <= fine_timing;
        stat_q.frac_off     <= -best_phase_q;
        stat_q.guard_metric <= metric_q;
        hist_re_q[0]        <= ref_re_q;
        hist_im_q[0]        <= ref_im_q;
        hist_e_q[0]         <= ref_e_q;
        for (int k = 1; k < LossWins - 1; k++) begin
          hist_re_q[k] <= hist_re_q[k-1];
          hist_im_q[k] <= hist_im_q[k-1];
          hist_e_q[k]  <= hist_e_q[k-1];
        end
        // running sum of the history, the oldest leaving once it is full
        if (hist_full) begin
          run_re_q <= run_re_q + LossSumW'(ref_re_q) - LossSumW'(hist_re_q[LossWins-2]);
          run_im_q <= run_im_q + LossSumW'(ref_im_q) - LossSumW'(hist_im_q[LossWins-2]);
          run_e_q  <= run_e_q + LossSumW'(ref_e_q) - LossSumW'(hist_e_q[LossWins-2]);
        end else begin
          hist_n_q <= hist_n_q + 1'b1;
          run_re_q <= run_re_q + LossSumW'(ref_re_q);
          run_im_q <= run_im_q + LossSumW'(ref_im_q);
          run_e_q  <= run_e_q + LossSumW'(ref_e_q);
        end
        if (!below_threshold) begin
          weak_count_q <= '0;
        end else if (loss_syms_i != '0 && weak_next >= loss_syms_i) begin
          // a loss starts the sums and the averages afresh
          stat_q.lost  <= 1'b1;
          weak_count_q <= '0;
          hist_n_q     <= '0;
          run_re_q     <= '0;
          run_im_q     <= '0;
          run_e_q      <= '0;
          for (int k = 0; k <= PeakBins; k++) begin
            avg_re_q[k] <= '0;
            avg_im_q[k] <= '0;
          end
        end else begin
          weak_count_q <= weak_next;
        end
      end
    end
  end

  assign stat_o = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_KNOWN(lost_known, stat_o.lost)

endmodule
