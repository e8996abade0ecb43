// =============================================================================
// zb_cpe_phase.sv : angle of the sums and common phase accumulation
// =============================================================================

module zb_cpe_phase
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
#(
    localparam int SumW = PowW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    rec_valid_i,
    input  zb_cpe_kind_e            rec_kind_i,
    input  logic         [SeqW-1:0] rec_seq_i,
    input  logic signed  [SumW-1:0] rec_re_i,
    input  logic signed  [SumW-1:0] rec_im_i,
    input  logic                    diff_valid_i,
    input  zb_diff_t                diff_i,
    output logic                    cpe_valid_o,
    output zb_cpe_t                 cpe_o
);

  `include "zb_assert.svh"

  localparam int CordicIter = 14;
  localparam int HistLog2 = $clog2(PhaseHist);

  // ===========================================================================
  // Waiting for a differential sum
  // ===========================================================================
  logic                diff_valid_q;
  zb_diff_t            diff_q;
  logic                wait_q;
  logic     [SeqW-1:0] wait_seq_q;
  logic                diff_go;

  assign diff_go = wait_q && diff_valid_q && (diff_q.seq == wait_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      diff_q       <= '0;
      wait_q       <= 1'b0;
      wait_seq_q   <= '0;
    end else begin
      if (diff_valid_i) begin
        diff_valid_q <= 1'b1;
        diff_q       <= diff_i;
      end else if (diff_go) begin
        diff_valid_q <= 1'b0;
      end
      if (rec_valid_i && rec_kind_i == KIND_DIFF) begin
        wait_q     <= 1'b1;
        wait_seq_q <= rec_seq_i;
      end else if (diff_go) begin
        wait_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Angle
  // ===========================================================================
  logic                     go;
  logic signed [  SumW-1:0] in_re;
  logic signed [  SumW-1:0] in_im;
  logic                     cordic_valid;
  logic        [    SumW:0] unused_cordic_mag;
  logic        [PhaseW-1:0] cordic_phase;
  logic                     side_first_q;
  logic                     side_zero_q;
  logic        [  SeqW-1:0] side_seq_q;
  logic                     inflight_q;

  assign go = diff_go || (rec_valid_i && rec_kind_i != KIND_DIFF);
  assign in_re = diff_go ? diff_q.re : rec_re_i;
  assign in_im = diff_go ? diff_q.im : rec_im_i;

  zb_cordic_vec #(
      .Width(SumW),
      .Iter (CordicIter)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (go),
      .in_re_i    (in_re),
      .in_im_i    (in_im),
      .out_valid_o(cordic_valid),
      .out_mag_o  (unused_cordic_mag),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_first_q <= 1'b0;
      side_zero_q  <= 1'b0;
      side_seq_q   <= '0;
    end else if (go) begin
      side_first_q <= !diff_go && (rec_kind_i == KIND_FIRST);
      side_zero_q  <= (in_re == '0) && (in_im == '0);
      side_seq_q   <= diff_go ? wait_seq_q : rec_seq_i;
    end
  end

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
      cpe_valid_q <= cordic_valid;
      if (cordic_valid) begin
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
    if (cordic_valid) begin
      hist_q[side_seq_q[HistLog2-1:0]] <= phase;
    end
  end

  assign cpe_valid_o = cpe_valid_q;
  assign cpe_o = cpe_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(wait_overrun, rec_valid_i && wait_q)
  `ZB_ASSERT_NEVER(cordic_overlap, go && inflight_q && !cordic_valid)
  `ZB_ASSERT(hist_chain,
             cordic_valid && !side_first_q && last_valid_q |-> hist_q[last_seq_q] == phase_prev_q)
  `ZB_ASSERT_KNOWN(cpe_valid_known, cpe_valid_o)

endmodule
