// =============================================================================
// zb_cpe_phase.sv : angles of the sums, common phase and slope
// =============================================================================

module zb_cpe_phase
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
#(
    localparam int SumW = PowW
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      rec_valid_i,
    input  zb_cpe_kind_e              rec_kind_i,
    input  logic                      rec_adjacent_i,
    input  logic         [  SeqW-1:0] rec_seq_i,
    input  logic signed  [  SumW-1:0] rec_re_i,
    input  logic signed  [  SumW-1:0] rec_im_i,
    input  logic signed  [  SumW-1:0] rec_step_re_i,
    input  logic signed  [  SumW-1:0] rec_step_im_i,
    input  logic         [  SumW-1:0] rec_norm_i,
    input  logic         [  SumW-1:0] rec_coh_i,
    input  zb_fft_size_e              rec_size_i,
    input  logic                      diff_valid_i,
    input  zb_diff_t                  diff_i,
    output logic                      cpe_valid_o,
    output zb_cpe_t                   cpe_o,
    // per-symbol errors for the loop filters
    output logic                      delta_valid_o,
    output logic signed  [PhaseW-1:0] delta_o,
    output logic                      slope_valid_o,
    output logic signed  [SlopeW-1:0] slope_o,
    output logic                      coherent_o,
    output zb_fft_size_e              size_o
);

  `include "zb_assert.svh"

  localparam int CordicIter = 14;
  localparam int HistLog2 = $clog2(PhaseHist);

  // ===========================================================================
  // Waiting for a differential sum
  // ===========================================================================
  logic                    diff_valid_q;
  zb_diff_t                diff_q;
  logic                    wait_q;
  logic         [SeqW-1:0] wait_seq_q;
  zb_fft_size_e            wait_size_q;
  logic                    wait_adjacent_q;
  logic                    diff_go;

  assign diff_go = wait_q && diff_valid_q && (diff_q.seq == wait_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q    <= 1'b0;
      diff_q          <= '0;
      wait_q          <= 1'b0;
      wait_seq_q      <= '0;
      wait_size_q     <= FFT_1K;
      wait_adjacent_q <= 1'b0;
    end else begin
      if (diff_valid_i) begin
        diff_valid_q <= 1'b1;
        diff_q       <= diff_i;
      end else if (diff_go) begin
        diff_valid_q <= 1'b0;
      end
      if (rec_valid_i && rec_kind_i == KIND_DIFF) begin
        wait_q          <= 1'b1;
        wait_seq_q      <= rec_seq_i;
        wait_size_q     <= rec_size_i;
        wait_adjacent_q <= rec_adjacent_i;
      end else if (diff_go) begin
        wait_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Angle
  // ===========================================================================
  logic                      go;
  logic signed  [  SumW-1:0] in_re;
  logic signed  [  SumW-1:0] in_im;
  logic                      cordic_valid;
  logic         [    SumW:0] cordic_mag;
  logic         [PhaseW-1:0] cordic_phase;
  logic                      side_first_q;
  logic                      side_zero_q;
  logic         [  SeqW-1:0] side_seq_q;
  zb_fft_size_e              side_size_q;
  logic                      side_adjacent_q;
  logic                      side_slope_q;
  logic         [  SumW+1:0] side_bar_q;
  logic                      side_group_q;
  logic                      coh_take_q;
  logic         [  SumW-1:0] side_coh_q;
  logic         [  SumW-1:0] norm;
  logic                      main_valid;
  logic                      inflight_q;

  assign go = diff_go || (rec_valid_i && rec_kind_i != KIND_DIFF);

  // The step sum of a CP symbol is complete two clocks after its record and
  // enters the CORDIC then. No other sum can enter in that clock, because the
  // next record is a symbol away and a differential sum waits only after a
  // differential record.
  logic                   step_wait_q;
  logic                   feed_step_q;
  logic                   step_zero_q;
  logic                   slope_due_q;
  logic                   slope_start;

  assign slope_start = rec_valid_i && (rec_kind_i == KIND_CP) && rec_adjacent_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_wait_q <= 1'b0;
      feed_step_q <= 1'b0;
    end else begin
      step_wait_q <= slope_start;
      feed_step_q <= step_wait_q;
    end
  end

  always_comb begin
    if (feed_step_q) begin
      in_re = rec_step_re_i;
      in_im = rec_step_im_i;
    end else if (diff_go) begin
      in_re = diff_q.re;
      in_im = diff_q.im;
    end else begin
      in_re = rec_re_i;
      in_im = rec_im_i;
    end
  end

  zb_cordic_vec #(
      .Width(SumW),
      .Iter (CordicIter)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (go || feed_step_q),
      .in_re_i    (in_re),
      .in_im_i    (in_im),
      .out_valid_o(cordic_valid),
      .out_mag_o  (cordic_mag),
      .out_phase_o(cordic_phase)
  );

  // one sum is in the CORDIC at a time, so its tags wait in flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else if (go) begin
      inflight_q <= 1'b1;
    end else if (cordic_valid) begin
      inflight_q <= 1'b0;
    end
  end

  // The group total of a CP or differential sum is read against 0.875 times
  // its norm, and the CORDIC magnitude of any other sum against 1.25 times.
  assign norm = diff_go ? diff_q.norm : rec_norm_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_first_q <= 1'b0;
      side_zero_q <= 1'b0;
      side_seq_q <= '0;
      side_size_q <= FFT_1K;
      side_adjacent_q <= 1'b0;
      side_slope_q <= 1'b0;
      side_bar_q <= '0;
      side_group_q <= 1'b0;
    end else if (go) begin
      side_first_q <= !diff_go && (rec_kind_i == KIND_FIRST);
      side_zero_q <= (in_re == '0) && (in_im == '0);
      side_seq_q <= diff_go ? wait_seq_q : rec_seq_i;
      side_size_q <= diff_go ? wait_size_q : rec_size_i;
      side_adjacent_q <= diff_go ? wait_adjacent_q : rec_adjacent_i;
      side_slope_q <= slope_start;
      side_group_q <= diff_go || (rec_kind_i == KIND_CP);
      if (diff_go || (rec_kind_i == KIND_CP)) begin
        side_bar_q <= (SumW + 2)'(norm) - (SumW + 2)'(norm >> 3);
      end else begin
        side_bar_q <= (SumW + 2)'(norm) + (SumW + 2)'(norm >> 2);
      end
    end
  end

  // the group total follows its record by one clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_take_q <= 1'b0;
      side_coh_q <= '0;
    end else begin
      coh_take_q <= rec_valid_i && (rec_kind_i == KIND_CP);
      if (go && diff_go) begin
        side_coh_q <= diff_q.total;
      end else if (coh_take_q) begin
        side_coh_q <= rec_coh_i;
      end
    end
  end

  // the first result after a sum entered is that sum's angle
  assign main_valid = cordic_valid && inflight_q;

  // ===========================================================================
  // Accumulation
  // ===========================================================================
  logic                   cpe_valid_q;
  zb_cpe_t                cpe_q;
  logic    [  PhaseW-1:0] phase_prev_q;
  logic    [  PhaseW-1:0] delta;
  logic    [  PhaseW-1:0] phase;
  logic    [  PhaseW-1:0] hist_q       [PhaseHist];
  logic    [HistLog2-1:0] last_seq_q;
  logic                   last_valid_q;

  assign delta = side_zero_q ? '0 : cordic_phase;
  assign phase = side_first_q ? '0 : phase_prev_q + delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpe_valid_q  <= 1'b0;
      cpe_q        <= '0;
      phase_prev_q <= '0;
      last_seq_q   <= '0;
      last_valid_q <= 1'b0;
    end else begin
      cpe_valid_q <= main_valid;
      if (main_valid) begin
        cpe_q.phase  <= phase;
        cpe_q.seq    <= side_seq_q;
        phase_prev_q <= phase;
        last_seq_q   <= side_seq_q[HistLog2-1:0];
        last_valid_q <= 1'b1;
      end
    end
  end

  // phase history for the timing loop
  always_ff @(posedge clk_i) begin
    if (main_valid) begin
      hist_q[side_seq_q[HistLog2-1:0]] <= phase;
    end
  end

  assign cpe_valid_o = cpe_valid_q;
  assign cpe_o = cpe_q;

  // ===========================================================================
  // Loop errors
  // ===========================================================================
  logic                      delta_valid_q;
  logic signed  [PhaseW-1:0] delta_q;
  logic                      slope_valid_q;
  logic signed  [SlopeW-1:0] slope_q;
  logic                      coherent_q;
  logic                      delta_wait_q;
  logic                      delta_due;
  logic                      step_result;
  logic         [       3:0] step_log2;
  zb_fft_size_e              size_q;

  // The phase step of a symbol with a slope waits for the slope, so that
  // both loops take the updates of one symbol in one clock.
  assign delta_due  = main_valid && !side_first_q && !side_zero_q && side_adjacent_q;
  assign step_result = cordic_valid && !inflight_q && slope_due_q;
  assign step_log2   = 4'(fft_log2(size_q));

  // A symbol whose groups hold no adjacent pair has a step sum of 0. It
  // still releases its phase step, but it gives no slope.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_due_q <= 1'b0;
      step_zero_q <= 1'b0;
    end else if (feed_step_q) begin
      slope_due_q <= 1'b1;
      step_zero_q <= (rec_step_re_i == '0) && (rec_step_im_i == '0);
    end else if (step_result) begin
      slope_due_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q <= 1'b0;
      delta_q       <= '0;
      slope_valid_q <= 1'b0;
      slope_q       <= '0;
      coherent_q    <= 1'b0;
      delta_wait_q  <= 1'b0;
      size_q        <= FFT_1K;
    end else begin
      delta_valid_q <= (delta_due && !side_slope_q) || (step_result && delta_wait_q);
      slope_valid_q <= step_result && !step_zero_q;
      if (main_valid) begin
        delta_q      <= delta;
        size_q       <= side_size_q;
        delta_wait_q <= delta_due && side_slope_q;
        coherent_q   <= side_group_q ? (SumW + 2)'(side_coh_q) >= side_bar_q :
            (SumW + 2)'(cordic_mag) >= side_bar_q;
      end else if (step_result) begin
        delta_wait_q <= 1'b0;
      end
      // turn over N carriers, from the turn over 512 of them
      if (step_result) begin
        slope_q <= (SlopeW'(signed'(cordic_phase)) <<< (step_log2 - 4'd9));
      end
    end
  end

  assign delta_valid_o = delta_valid_q;
  assign delta_o = delta_q;
  assign slope_valid_o = slope_valid_q;
  assign slope_o = slope_q;
  assign coherent_o = coherent_q;
  assign size_o = size_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(wait_overrun, rec_valid_i && wait_q)
  `ZB_ASSERT_NEVER(cordic_overlap, go && inflight_q && !cordic_valid)
  `ZB_ASSERT_NEVER(slope_feed_clash, feed_step_q && go)
  `ZB_ASSERT(hist_chain,
             main_valid && !side_first_q && last_valid_q |-> hist_q[last_seq_q] == phase_prev_q)
  `ZB_ASSERT_KNOWN(cpe_valid_known, cpe_valid_o)

endmodule
