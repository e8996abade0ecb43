// =============================================================================
// zb_guard_metric.sv : window sums and grid-consistency guard decision
// =============================================================================

module zb_guard_metric
  import zb_pkg::*;
#(
    localparam int NumGuards = 7,
    localparam int TermW     = 2 * TdW + 1,
    localparam int SumW      = TermW + 15
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic         [NumGuards-1:0] mask_i,
    // one correlation term, added to the window sums of every marked guard
    input  logic                         term_valid_i,
    input  logic         [NumGuards-1:0] term_add_i,
    input  logic         [NumGuards-1:0] term_main_i,
    input  logic         [NumGuards-1:0] term_ref_i,
    input  logic                         term_last_i,
    input  logic signed  [    TermW-1:0] term_re_i,
    input  logic signed  [    TermW-1:0] term_im_i,
    input  logic         [    TermW-1:0] term_energy_i,
    // decision after the last term of the search
    output logic                         result_valid_o,
    output logic                         result_found_o,
    output logic         [          2:0] result_guard_o,
    // tracking terms, one window around each symbol prefix
    input  logic                         loss_clear_i,
    input  logic                         track_valid_i,
    input  logic                         track_first_i,
    input  logic                         track_last_i,
    input  logic                         track_keep_i,
    input  logic         [          3:0] track_bin_i,
    input  logic         [         13:0] track_glen_i,
    input  logic         [          7:0] loss_syms_i,
    input  logic         [  MetricW-1:0] loss_thresh_i,
    output zb_win_stat_t                 stat_o
);

  `include "zb_assert.svh"

  localparam int MagW = SumW + 1;
  localparam int CordicW = MagW + 1;
  localparam int GateW = SumW + 4;
  localparam int AngleW = PhaseW + 1;
  localparam int CordicIter = 12;
  localparam int CordicFold = 3;
  localparam int CordicPasses = CordicIter / CordicFold;
  localparam int CordicLat = CordicPasses + 1;
  localparam int CordicIntW = CordicW + 2;
  localparam int StepW = 6;

  // ===========================================================================
  // Tracking constants
  // ===========================================================================
  localparam int PeakBins = 8;
  // at most 128 terms a bin, because 8 s <= G and 4 G <= s D
  localparam int BinW = TermW + 7;
  localparam int MoveSumW = BinW + 3;
  localparam int DivW = MoveSumW + 2;
  localparam int TrackMagW = DivW;
  localparam int HalfGainNum = 843;
  localparam int HalfGainShift = 10;
  localparam int DivSteps = 16;
  localparam int JW = 4;

  // ===========================================================================
  // Window sums
  // ===========================================================================
  // Sum 0 and 1 are the pre and main halves of the reference symbol, sum 2
  // and 3 those of the compared symbols. Each term goes to one sum of each
  // marked guard, so one complex adder per guard is enough.
  //
  // The sums are idle once the guard is decided, so they also hold the
  // tracking bins. Bin i keeps its c in sum i % 4 of guard i / 4, and its e in
  // sum (i / 2) % 4 of guard 4 + i / 8, in the real part for an even i and in
  // the imaginary part for an odd i.
  localparam int NumSums = 4;
  localparam int CorrGuards = 4;
  localparam int EnergyGuard = 4;

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_SUM,
    TRACK_FEED,
    TRACK_WAIT,
    TRACK_NEXT,
    TRACK_ADD,
    TRACK_DIV,
    TRACK_PUBLISH
  } track_state_e;

  track_state_e                 track_state_q;
  logic                         track_term;
  logic                         track_new_bin;
  logic         [          3:0] open_bin_q;
  logic signed  [     SumW-1:0] sum_re_q      [NumGuards] [NumSums];
  logic signed  [     SumW-1:0] sum_im_q      [NumGuards] [NumSums];
  logic         [     SumW-1:0] phi_q         [NumGuards];
  logic         [NumGuards-1:0] sum_en;
  logic         [          1:0] sum_sel       [NumGuards];
  logic         [NumGuards-1:0] keep_re;
  logic         [NumGuards-1:0] keep_im;
  logic signed  [     SumW-1:0] addend_re     [NumGuards];
  logic signed  [     SumW-1:0] addend_im     [NumGuards];
  logic signed  [     SumW-1:0] base_re       [NumGuards];
  logic signed  [     SumW-1:0] base_im       [NumGuards];

  assign track_term = track_valid_i && (track_state_q == TRACK_IDLE);
  assign track_new_bin = track_first_i || (track_bin_i != open_bin_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bin_q <= '0;
    end else if (track_valid_i) begin
      open_bin_q <= track_bin_i;
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_acc
    // slot and addend of the term
    always_comb begin
      sum_en[g]    = term_valid_i && term_add_i[g];
      sum_sel[g]   = {!term_ref_i[g], term_main_i[g]};
      keep_re[g]   = 1'b1;
      keep_im[g]   = 1'b1;
      addend_re[g] = SumW'(term_re_i);
      addend_im[g] = SumW'(term_im_i);
      if (track_term) begin
        if (g < CorrGuards) begin
          sum_en[g]  = track_bin_i[3:2] == 2'(g);
          sum_sel[g] = track_bin_i[1:0];
          keep_re[g] = !track_new_bin;
          keep_im[g] = !track_new_bin;
        end else begin
          sum_en[g]    = (g - EnergyGuard < 2) && (track_bin_i[3] == 1'(g - EnergyGuard));
          sum_sel[g]   = track_bin_i[2:1];
          keep_re[g]   = !(track_new_bin && !track_bin_i[0]);
          keep_im[g]   = !(track_new_bin && track_bin_i[0]);
          addend_re[g] = track_bin_i[0] ? '0 : SumW'(term_energy_i);
          addend_im[g] = track_bin_i[0] ? SumW'(term_energy_i) : '0;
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
      end else if (sum_en[g]) begin
        sum_re_q[g][sum_sel[g]] <= base_re[g] + addend_re[g];
        sum_im_q[g][sum_sel[g]] <= base_im[g] + addend_im[g];
        if (!track_term && sum_sel[g] == 2'd3) begin
          phi_q[g] <= phi_q[g] + SumW'(term_energy_i);
        end
      end
    end
  end

  // one read port over the sums, and one over the bin energies
  logic        [      2:0] read_guard;
  logic        [      1:0] read_sel;
  logic        [      3:0] read_bin;
  logic signed [ SumW-1:0] read_re;
  logic signed [ SumW-1:0] read_im;
  logic        [ BinW-1:0] read_energy;
  logic                    seq_q;
  logic        [      2:0] cand_q;
  logic        [StepW-1:0] step_q;
  logic        [      1:0] feed_sum;

  assign read_guard = seq_q ? cand_q : {1'b0, read_bin[3:2]};
  assign read_sel = seq_q ? feed_sum : read_bin[1:0];
  assign read_re = sum_re_q[read_guard][read_sel];
  assign read_im = sum_im_q[read_guard][read_sel];
  assign read_energy = BinW'(read_bin[0] ? sum_im_q[EnergyGuard+int'(read_bin[3])][read_bin[2:1]]
      : sum_re_q[EnergyGuard+int'(read_bin[3])][read_bin[2:1]]);

  // ===========================================================================
  // Decision sequence
  // ===========================================================================
  // Per candidate: four magnitudes, then the angles of (pre, main) for the
  // reference and the compared symbols, all through one CORDIC. The CORDIC
  // takes a new input in the clock of each result, so the steps are spaced
  // by its latency.
  localparam int StepAngleIn = NumSums * CordicLat;
  localparam int StepAngleOut = StepAngleIn + CordicLat;
  localparam int StepGate = StepAngleIn + 1;
  localparam int StepEval = StepAngleOut + CordicLat + 1;

  logic                     cand_last;
  logic                     cand_skip;
  logic                     feed_mag;
  logic                     take_mag;
  logic        [       1:0] take_sum;
  logic        [  MagW-1:0] mag_q           [NumSums];
  logic signed [AngleW-1:0] angle_ref_q;
  logic signed [AngleW-1:0] angle_cmp_q;
  logic                     gate_q;
  logic                     best_valid_q;
  logic        [AngleW-1:0] best_distance_q;
  logic        [       2:0] best_guard_q;
  logic        [AngleW-1:0] distance;
  logic signed [ GateW-1:0] gate_value;
  logic                     take;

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

  logic                      track_feed;
  logic signed [CordicW-1:0] track_feed_re;
  logic signed [CordicW-1:0] track_feed_im;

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
      end
    end
  end

  // ===========================================================================
  // Vectoring CORDIC
  // ===========================================================================
  // The steps of zb_cordic_vec on one register set, three micro-rotations a
  // clock. The input is folded in the first clock and the result is valid
  // CordicLat clocks after it.
  localparam logic [PhaseW-1:0] AtanTable[CordicIter] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5
  };

  logic                         cordic_busy_q;
  logic                         cordic_valid_q;
  logic        [           1:0] cordic_pass_q;
  logic signed [CordicIntW-1:0] cordic_x_q;
  logic signed [CordicIntW-1:0] cordic_y_q;
  logic        [    PhaseW-1:0] cordic_z_q;
  logic signed [CordicIntW-1:0] pass_x;
  logic signed [CordicIntW-1:0] pass_y;
  logic        [    PhaseW-1:0] pass_z;

  // micro-rotations CordicFold p to CordicFold p + CordicFold - 1 of pass p
  always_comb begin
    logic signed [CordicIntW-1:0] x;
    logic signed [CordicIntW-1:0] y;
    logic signed [CordicIntW-1:0] x_shift;
    logic signed [CordicIntW-1:0] y_shift;
    logic        [    PhaseW-1:0] atan;
    x = cordic_x_q;
    y = cordic_y_q;
    pass_z = cordic_z_q;
    for (int k = 0; k < CordicFold; k++) begin
      x_shift = '0;
      y_shift = '0;
      atan = '0;
      for (int p = 0; p < CordicPasses; p++) begin
        if (cordic_pass_q == 2'(p)) begin
          x_shift = x >>> (CordicFold * p + k);
          y_shift = y >>> (CordicFold * p + k);
          atan = AtanTable[CordicFold*p+k];
        end
      end
      if (y > 0) begin
        x = x + y_shift;
        y = y - x_shift;
        pass_z = pass_z + atan;
      end else begin
        x = x - y_shift;
        y = y + x_shift;
        pass_z = pass_z - atan;
      end
    end
    pass_x = x;
    pass_y = y;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_busy_q  <= 1'b0;
      cordic_valid_q <= 1'b0;
      cordic_pass_q  <= '0;
    end else begin
      cordic_valid_q <= cordic_busy_q && (cordic_pass_q == 2'(CordicPasses - 1));
      if (feed_valid) begin
        cordic_busy_q <= 1'b1;
        cordic_pass_q <= '0;
      end else if (cordic_busy_q) begin
        cordic_pass_q <= cordic_pass_q + 1'b1;
        if (cordic_pass_q == 2'(CordicPasses - 1)) begin
          cordic_busy_q <= 1'b0;
        end
      end
    end
  end

  // fold into the right half-plane, then rotate
  always_ff @(posedge clk_i) begin
    if (feed_valid) begin
      if (feed_re < 0) begin
        cordic_x_q <= -CordicIntW'(feed_re);
        cordic_y_q <= -CordicIntW'(feed_im);
        cordic_z_q <= PhaseW'(1) << (PhaseW - 1);
      end else begin
        cordic_x_q <= CordicIntW'(feed_re);
        cordic_y_q <= CordicIntW'(feed_im);
        cordic_z_q <= '0;
      end
    end else if (cordic_busy_q) begin
      cordic_x_q <= pass_x;
      cordic_y_q <= pass_y;
      cordic_z_q <= pass_z;
    end
  end

  assign cordic_valid = cordic_valid_q;
  assign cordic_mag   = cordic_x_q[CordicW:0];
  assign cordic_phase = cordic_z_q;

  // a magnitude of the sums never reaches bit MagW
  logic [CordicW-MagW:0] unused_mag_top;
  assign unused_mag_top = cordic_mag[CordicW:MagW];

  // gate: the compared main windows hold a prefix (coefficient above 0.34)
  logic [GateW-1:0] phi_scaled;
  logic [GateW-1:0] phi_eighth;

  assign phi_scaled = (GateW'(phi_q[cand_q]) * GateW'(13)) >> 5;
  assign phi_eighth = GateW'(phi_q[cand_q] >> 3);
  assign gate_value = signed'(GateW'(mag_q[3])) - signed'(phi_scaled) + signed'(phi_eighth);

  // With three compared symbols one of them can meet a prefix by chance and
  // lift the mean above the gate, so the reference symbol must hold one too.
  logic                    full_set;
  logic signed [GateW-1:0] ref_value;

  assign full_set = &mask_i;
  assign ref_value = signed'(GateW'(mag_q[1])) - signed'(GateW'(phi_q[cand_q] >> 4));

  assign distance = (angle_cmp_q >= angle_ref_q) ? angle_cmp_q - angle_ref_q
      : angle_ref_q - angle_cmp_q;
  assign take = gate_q && (!best_valid_q || (distance < best_distance_q));

  always_ff @(posedge clk_i) begin
    if (seq_q && take_mag) begin
      mag_q[take_sum] <= cordic_mag[MagW-1:0];
    end
    if (seq_q && step_q == StepW'(StepAngleOut)) begin
      angle_ref_q <= AngleW'(signed'(cordic_phase));
    end
    if (seq_q && step_q == StepW'(StepAngleOut + CordicLat)) begin
      angle_cmp_q <= AngleW'(signed'(cordic_phase));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= 1'b0;
      cand_q          <= '0;
      step_q          <= '0;
      gate_q          <= 1'b0;
      best_valid_q    <= 1'b0;
      best_distance_q <= '0;
      best_guard_q    <= '0;
    end else if (clear_i) begin
      seq_q        <= 1'b0;
      cand_q       <= '0;
      step_q       <= '0;
      best_valid_q <= 1'b0;
    end else if (seq_q) begin
      if (step_q == StepW'(StepGate)) begin
        gate_q <= (gate_value > 0) && (full_set || ref_value > 0);
      end
      if (cand_skip || step_q == StepW'(StepEval)) begin
        if (!cand_skip && take) begin
          best_valid_q <= 1'b1;
          best_distance_q <= distance;
          best_guard_q <= cand_q;
        end
        step_q <= '0;
        cand_q <= cand_q + 1'b1;
        if (cand_last) begin
          seq_q <= 1'b0;
        end
      end else begin
        step_q <= step_q + 1'b1;
      end
    end else if (term_valid_i && term_last_i) begin
      seq_q        <= 1'b1;
      cand_q       <= '0;
      step_q       <= '0;
      best_valid_q <= 1'b0;
    end
  end


  // ===========================================================================
  // Tracking peak search
  // ===========================================================================
  // The first eight bins form M(0), and each later step drops bin j and adds
  // bin j + 8, one bin a clock through the read port.
  logic        [                       3:0] track_count_q;
  logic        [                    JW-1:0] track_j_q;
  logic signed [              MoveSumW-1:0] move_re_q;
  logic signed [              MoveSumW-1:0] move_im_q;
  logic        [              MoveSumW-1:0] move_e_q;
  logic        [             TrackMagW-1:0] best_mag_q;
  logic        [                PhaseW-1:0] best_phase_q;
  logic        [              MoveSumW-1:0] best_e_q;
  logic        [                    JW-1:0] best_j_q;
  logic        [                  DivW-1:0] div_den_q;
  logic        [                  DivW-1:0] div_rem_q;
  logic        [               MetricW-1:0] div_quot_q;
  logic        [                       4:0] div_step_q;
  logic        [                  DivW-1:0] div_shift;
  logic        [MoveSumW+HalfGainShift-1:0] den_product;
  logic                                     take_peak;

  assign track_feed = track_state_q == TRACK_FEED;
  assign track_feed_re = CordicW'(move_re_q);
  assign track_feed_im = CordicW'(move_im_q);
  // bin read by the sum, drop and add steps
  always_comb begin
    case (track_state_q)
      TRACK_SUM: read_bin = track_count_q;
      TRACK_ADD: read_bin = track_j_q + 4'(PeakBins);
      default:   read_bin = track_j_q;
    endcase
  end

  assign take_peak = (track_j_q == '0) || (cordic_mag > (CordicW + 1)'(best_mag_q));
  assign den_product = (MoveSumW+HalfGainShift)'(best_e_q) * (MoveSumW+HalfGainShift)'(HalfGainNum);
  assign div_shift = div_rem_q << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_state_q <= TRACK_IDLE;
      track_count_q <= '0;
      track_j_q     <= '0;
      move_re_q     <= '0;
      move_im_q     <= '0;
      move_e_q      <= '0;
      best_mag_q    <= '0;
      best_phase_q  <= '0;
      best_e_q      <= '0;
      best_j_q      <= '0;
      div_den_q     <= '0;
      div_rem_q     <= '0;
      div_quot_q    <= '0;
      div_step_q    <= '0;
    end else if (clear_i) begin
      track_state_q <= TRACK_IDLE;
    end else begin
      case (track_state_q)
        TRACK_IDLE: begin
          if (track_valid_i && track_last_i && track_keep_i) begin
            track_state_q <= TRACK_SUM;
            track_count_q <= '0;
            track_j_q     <= '0;
            move_re_q     <= '0;
            move_im_q     <= '0;
            move_e_q      <= '0;
          end
        end
        TRACK_SUM: begin
          move_re_q     <= move_re_q + MoveSumW'(read_re);
          move_im_q     <= move_im_q + MoveSumW'(read_im);
          move_e_q      <= move_e_q + MoveSumW'(read_energy);
          track_count_q <= track_count_q + 1'b1;
          if (track_count_q == 4'(PeakBins - 1)) begin
            track_state_q <= TRACK_FEED;
          end
        end
        TRACK_FEED: begin
          track_state_q <= TRACK_WAIT;
        end
        TRACK_WAIT: begin
          if (cordic_valid) begin
            track_state_q <= TRACK_NEXT;
            if (take_peak) begin
              best_mag_q   <= TrackMagW'(cordic_mag);
              best_phase_q <= cordic_phase;
              best_e_q     <= move_e_q;
              best_j_q     <= track_j_q;
            end
          end
        end
        TRACK_NEXT: begin
          if (track_j_q == JW'(PeakBins)) begin
            track_state_q <= TRACK_DIV;
            div_den_q     <= DivW'(den_product >> HalfGainShift);
            div_rem_q     <= best_mag_q;
            div_quot_q    <= '0;
            div_step_q    <= '0;
          end else begin
            track_state_q <= TRACK_ADD;
            move_re_q     <= move_re_q - MoveSumW'(read_re);
            move_im_q     <= move_im_q - MoveSumW'(read_im);
            move_e_q      <= move_e_q - MoveSumW'(read_energy);
          end
        end
        TRACK_ADD: begin
          track_state_q <= TRACK_FEED;
          track_j_q     <= track_j_q + 1'b1;
          move_re_q     <= move_re_q + MoveSumW'(read_re);
          move_im_q     <= move_im_q + MoveSumW'(read_im);
          move_e_q      <= move_e_q + MoveSumW'(read_energy);
        end
        TRACK_DIV: begin
          // restoring division of a magnitude below the divisor, one bit a clock
          if (div_step_q == '0 && (div_den_q == '0 || div_rem_q >= div_den_q)) begin
            div_quot_q    <= (div_den_q == '0) ? '0 : '1;
            track_state_q <= TRACK_PUBLISH;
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
              track_state_q <= TRACK_PUBLISH;
            end
          end
        end
        default: begin
          track_state_q <= TRACK_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Tracking status and loss
  // ===========================================================================
  logic                     publish;
  zb_win_stat_t             stat_q;
  logic         [      7:0] weak_count_q;
  logic         [      7:0] weak_next;
  logic                     below_threshold;
  logic         [JW+14-1:0] peak_pos;
  logic signed  [MoveW-1:0] fine_timing;

  assign publish = (track_state_q == TRACK_PUBLISH) && !clear_i;
  assign below_threshold = div_quot_q < loss_thresh_i;
  assign weak_next = (weak_count_q == '1) ? weak_count_q : weak_count_q + 1'b1;
  assign peak_pos = (JW + 14)'(best_j_q) * (JW + 14)'(track_glen_i);
  assign fine_timing = MoveW'(peak_pos >> 3) - MoveW'(track_glen_i >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q       <= '0;
      weak_count_q <= '0;
    end else begin
      stat_q.lost <= 1'b0;
      if (loss_clear_i) begin
        weak_count_q <= '0;
      end else if (publish) begin
        stat_q.fine_timing  <= fine_timing;
        stat_q.frac_off     <= -best_phase_q;
        stat_q.guard_metric <= div_quot_q;
        if (!below_threshold) begin
          weak_count_q <= '0;
        end else if (loss_syms_i != '0 && weak_next >= loss_syms_i) begin
          stat_q.lost  <= 1'b1;
          weak_count_q <= '0;
        end else begin
          weak_count_q <= weak_next;
        end
      end
    end
  end

  assign stat_o = stat_q;

  // ===========================================================================
  // Result
  // ===========================================================================
  logic       result_valid_q;
  logic       result_found_q;
  logic [2:0] result_guard_q;
  logic       seq_end;

  assign seq_end = seq_q && cand_last && (cand_skip || step_q == StepW'(StepEval));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_found_q <= 1'b0;
      result_guard_q <= '0;
    end else begin
      result_valid_q <= seq_end && !clear_i;
      if (seq_end) begin
        result_found_q <= best_valid_q || (!cand_skip && take);
        result_guard_q <= (!cand_skip && take) ? cand_q : best_guard_q;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_found_o = result_found_q;
  assign result_guard_o = result_found_q ? result_guard_q : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(term_during_decision, term_valid_i && seq_q)
  logic cordic_due;

  assign cordic_due = seq_q && !cand_skip && (take_mag || step_q == StepW'(StepAngleOut)
      || step_q == StepW'(StepAngleOut + CordicLat));

  `ZB_ASSERT(cordic_in_step, cordic_due |-> cordic_valid)
  `ZB_ASSERT_KNOWN(result_valid_known, result_valid_o)
  `ZB_ASSERT_NEVER(track_busy_term, track_valid_i && (track_state_q != TRACK_IDLE))
  `ZB_ASSERT_NEVER(track_feed_clash, track_feed && seq_q)
  `ZB_ASSERT_NEVER(cordic_feed_busy, feed_valid && cordic_busy_q)
  `ZB_ASSERT_KNOWN(lost_known, stat_o.lost)

endmodule
