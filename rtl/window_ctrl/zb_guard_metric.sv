// =============================================================================
// zb_guard_metric.sv : per-guard correlation sums and guard decision
// =============================================================================

module zb_guard_metric
  import zb_pkg::*;
#(
    localparam int NumGuards = 7,
    localparam int TermW     = 2 * TdW + 1,
    localparam int SumW      = TermW + 12
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic        [NumGuards-1:0] mask_i,
    input  logic        [          2:0] longest_i,
    // one correlation term, added to the window of every marked guard
    input  logic                        term_valid_i,
    input  logic        [NumGuards-1:0] term_add_i,
    input  logic        [NumGuards-1:0] term_end_i,
    input  logic signed [    TermW-1:0] term_re_i,
    input  logic signed [    TermW-1:0] term_im_i,
    input  logic        [    TermW-1:0] term_energy_i,
    // decision after the window of the longest guard
    output logic                        round_valid_o,
    output logic                        round_found_o,
    output logic        [          2:0] round_guard_o
);

  `include "zb_assert.svh"

  localparam int MagW = SumW + 1;
  localparam int LikeW = SumW + 3;
  localparam int CordicIter = 12;
  localparam int CordicLat = CordicIter + 1;

  // ===========================================================================
  // Window sums
  // ===========================================================================
  logic signed [     SumW-1:0] acc_re_q  [NumGuards];
  logic signed [     SumW-1:0] acc_im_q  [NumGuards];
  logic        [     SumW-1:0] acc_phi_q [NumGuards];
  logic        [NumGuards-1:0] pend_q;
  logic        [NumGuards-1:0] clear_acc;

  for (genvar g = 0; g < NumGuards; g++) begin : g_acc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_re_q[g]  <= '0;
        acc_im_q[g]  <= '0;
        acc_phi_q[g] <= '0;
      end else if (clear_i || clear_acc[g]) begin
        acc_re_q[g]  <= '0;
        acc_im_q[g]  <= '0;
        acc_phi_q[g] <= '0;
      end else if (term_valid_i && term_add_i[g]) begin
        acc_re_q[g]  <= acc_re_q[g] + SumW'(term_re_i);
        acc_im_q[g]  <= acc_im_q[g] + SumW'(term_im_i);
        acc_phi_q[g] <= acc_phi_q[g] + SumW'(term_energy_i);
      end
    end
  end

  // ===========================================================================
  // Magnitude of each closed window
  // ===========================================================================
  logic                        feed_valid;
  logic        [          2:0] feed_guard;
  logic        [NumGuards-1:0] feed_onehot;
  logic signed [     SumW-1:0] feed_re;
  logic signed [     SumW-1:0] feed_im;

  // lowest closed window first
  always_comb begin
    feed_valid = 1'b0;
    feed_guard = '0;
    for (int g = NumGuards - 1; g >= 0; g--) begin
      if (pend_q[g]) begin
        feed_valid = 1'b1;
        feed_guard = 3'(g);
      end
    end
    feed_onehot = feed_valid ? (NumGuards'(1) << feed_guard) : '0;
    feed_re = acc_re_q[feed_guard];
    feed_im = acc_im_q[feed_guard];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (clear_i) begin
      pend_q <= '0;
    end else begin
      pend_q <= (pend_q & ~feed_onehot) | (term_valid_i ? term_end_i : '0);
    end
  end

  logic                 cordic_valid;
  logic [     MagW-1:0] cordic_mag;
  logic [   PhaseW-1:0] unused_cordic_phase;
  logic [CordicLat-1:0] tag_valid_q;
  logic [          2:0] tag_guard_q         [CordicLat];

  zb_cordic_vec #(
      .Width(SumW),
      .Iter (CordicIter)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed_valid),
      .in_re_i    (feed_re),
      .in_im_i    (feed_im),
      .out_valid_o(cordic_valid),
      .out_mag_o  (cordic_mag),
      .out_phase_o(unused_cordic_phase)
  );

  // tags travel beside the CORDIC so a search restart drops its results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else if (clear_i) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[CordicLat-2:0], feed_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_guard_q[0] <= feed_guard;
    for (int i = 1; i < CordicLat; i++) begin
      tag_guard_q[i] <= tag_guard_q[i-1];
    end
  end

  // ===========================================================================
  // Window metric
  // ===========================================================================
  logic                    out_valid;
  logic        [      2:0] out_guard;
  logic                    like_valid_q;
  logic signed [LikeW-1:0] like_q;
  logic        [ SumW-1:0] like_phi_q;
  logic        [      2:0] like_guard_q;
  logic        [LikeW-1:0] phi_scaled;

  assign out_valid  = cordic_valid && tag_valid_q[CordicLat-1];
  assign out_guard  = tag_guard_q[CordicLat-1];
  assign phi_scaled = (LikeW'(acc_phi_q[out_guard]) * LikeW'(13)) >> 5;

  always_comb begin
    clear_acc = '0;
    if (out_valid) begin
      clear_acc[out_guard] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      like_valid_q <= 1'b0;
    end else begin
      like_valid_q <= out_valid && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      like_q       <= signed'(LikeW'(cordic_mag)) - signed'(phi_scaled);
      like_phi_q   <= acc_phi_q[out_guard];
      like_guard_q <= out_guard;
    end
  end

  // ===========================================================================
  // Metric of the symbol tried
  // ===========================================================================
  // Each symbol is judged on its own, so an impulse burst over one prefix
  // cannot outweigh a clean symbol that follows it.
  logic signed [LikeW-1:0] round_like_q[NumGuards];
  logic        [ SumW-1:0] round_phi_q [NumGuards];
  logic                    scan_q;
  logic        [      2:0] scan_idx_q;

  for (genvar g = 0; g < NumGuards; g++) begin : g_round
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_like_q[g] <= '0;
        round_phi_q[g]  <= '0;
      end else if (like_valid_q && like_guard_q == 3'(g)) begin
        round_like_q[g] <= like_q;
        round_phi_q[g]  <= like_phi_q;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  // The candidates are scanned one per clock in order of length, which keeps
  // the compare chain short and gives ties to the shorter guard.
  logic                    best_valid_q;
  logic signed [LikeW-1:0] best_like_q;
  logic        [ SumW-1:0] best_phi_q;
  logic        [      2:0] best_guard_q;
  logic                    scan_last;
  logic                    take;
  logic signed [LikeW-1:0] pick_like;
  logic        [ SumW-1:0] pick_phi;
  logic        [      2:0] pick_guard;

  assign scan_last = scan_idx_q == 3'(NumGuards - 1);
  assign take = mask_i[scan_idx_q] && (!best_valid_q || (round_like_q[scan_idx_q] > best_like_q));
  assign pick_like = take ? round_like_q[scan_idx_q] : best_like_q;
  assign pick_phi = take ? round_phi_q[scan_idx_q] : best_phi_q;
  assign pick_guard = take ? scan_idx_q : best_guard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q       <= 1'b0;
      scan_idx_q   <= '0;
      best_valid_q <= 1'b0;
      best_like_q  <= '0;
      best_phi_q   <= '0;
      best_guard_q <= '0;
    end else if (clear_i) begin
      scan_q       <= 1'b0;
      scan_idx_q   <= '0;
      best_valid_q <= 1'b0;
    end else if (scan_q) begin
      scan_idx_q   <= scan_idx_q + 1'b1;
      best_valid_q <= best_valid_q || take;
      best_like_q  <= pick_like;
      best_phi_q   <= pick_phi;
      best_guard_q <= pick_guard;
      if (scan_last) begin
        scan_q <= 1'b0;
      end
    end else if (like_valid_q && like_guard_q == longest_i) begin
      scan_q       <= 1'b1;
      scan_idx_q   <= '0;
      best_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Round result
  // ===========================================================================
  logic       round_valid_q;
  logic       round_found_q;
  logic [2:0] round_guard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
      round_found_q <= 1'b0;
      round_guard_q <= '0;
    end else begin
      round_valid_q <= scan_q && scan_last && !clear_i;
      if (scan_q && scan_last) begin
        round_found_q <= (pick_like + signed'(LikeW'(pick_phi >> 3))) > 0;
        round_guard_q <= pick_guard;
      end
    end
  end

  assign round_valid_o = round_valid_q;
  assign round_found_o = round_found_q;
  assign round_guard_o = round_guard_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(term_on_closed_window, term_valid_i && |(term_add_i & (pend_q | clear_acc)))
  `ZB_ASSERT_NEVER(round_overlap, scan_q && like_valid_q && like_guard_q == longest_i)
  `ZB_ASSERT_KNOWN(round_valid_known, round_valid_o)

endmodule
