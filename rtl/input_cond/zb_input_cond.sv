// =============================================================================
// zb_input_cond.sv : Farrow resampler and NCO derotator
// =============================================================================

module zb_input_cond
  import zb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // down-converter samples
    input  logic                       in_valid_i,
    input  zb_in_sample_t              in_sample_i,
    // steering, taken on the load strobes only
    input  logic          [RatioW-1:0] ratio_i,
    input  logic                       ratio_load_i,
    input  logic signed   [  NcoW-1:0] nco_freq_i,
    input  logic                       nco_load_i,
    // time-domain stream
    output logic                       td_valid_o,
    output zb_td_t                     td_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int MuW = 16;
  localparam int DW = InW + 5;
  localparam int E2W = InW + 6;
  localparam int E1W = InW + 7;
  localparam int E0W = InW + 9;
  localparam int RotW = 16;
  localparam int RotIter = 14;
  localparam int MinStrobeGap = 5;
  // 2**16 / 6, turns 24 times the offset into 4 times the offset
  localparam logic signed [15:0] SixthQ16 = 16'sd10923;
  localparam logic [RatioW-1:0] RatioOne = 1 << RatioFracW;

  typedef logic signed [InW-1:0] sample_t;
  typedef logic signed [TdW-1:0] td_comp_t;

  // ===========================================================================
  // Steering registers
  // ===========================================================================
  logic [RatioW-1:0] ratio_q;
  logic signed [NcoW-1:0] freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q <= RatioOne;
      freq_q  <= '0;
    end else begin
      if (ratio_load_i) begin
        ratio_q <= ratio_i;
      end
      if (nco_load_i) begin
        freq_q <= nco_freq_i;
      end
    end
  end

  // ===========================================================================
  // Timing accumulator and tap line
  // ===========================================================================
  logic [RatioW-1:0] timing_q;
  logic [RatioW-1:0] timing_d;
  logic [NcoW-1:0] phase_q;
  logic [NcoW-1:0] phase_d;
  logic emit;
  sample_t tap_re_q[4];
  sample_t tap_im_q[4];
  logic s0_valid_q;
  logic [MuW-1:0] mu_q;
  logic [PhaseW-1:0] s0_phase_q;

  assign emit = (timing_q[RatioW-1:RatioFracW] == '0);

  always_comb begin
    timing_d = timing_q;
    phase_d  = phase_q;
    if (in_valid_i) begin
      if (emit) begin
        timing_d = timing_q + ratio_q - RatioOne;
        phase_d  = phase_q + $unsigned(freq_q);
      end else begin
        timing_d = timing_q - RatioOne;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q   <= '0;
      phase_q    <= '0;
      s0_valid_q <= 1'b0;
      for (int t = 0; t < 4; t++) begin
        tap_re_q[t] <= '0;
        tap_im_q[t] <= '0;
      end
    end else begin
      timing_q   <= timing_d;
      phase_q    <= phase_d;
      s0_valid_q <= in_valid_i && emit;
      if (in_valid_i) begin
        tap_re_q[3] <= in_sample_i.re;
        tap_im_q[3] <= in_sample_i.im;
        for (int t = 0; t < 3; t++) begin
          tap_re_q[t] <= tap_re_q[t+1];
          tap_im_q[t] <= tap_im_q[t+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && emit) begin
      mu_q       <= timing_q[RatioFracW-1-:MuW];
      s0_phase_q <= phase_d[NcoW-1-:PhaseW];
    end
  end

  // ===========================================================================
  // Farrow interpolator
  // ===========================================================================
  function automatic logic signed [DW-1:0] ext(input sample_t value);
    return DW'(value);
  endfunction

  function automatic logic signed [E0W+MuW-1:0] mul_mu(input logic signed [E1W-1:0] value,
                                                       input logic [MuW-1:0] mu);
    return (E0W + MuW)'(value) * $signed({1'b0, mu});
  endfunction

  function automatic logic signed [E0W+MuW-1:0] rnd(input logic signed [E0W+MuW-1:0] value,
                                                    input int shift);
    return (value + ((E0W + MuW)'(1) <<< (shift - 1))) >>> shift;
  endfunction

  logic [5:1] pipe_valid_q;
  logic signed [DW-1:0] d3_re_q, d3_im_q;
  logic signed [DW-1:0] d2_re_q, d2_im_q;
  logic signed [DW-1:0] d1_re_q, d1_im_q;
  sample_t x0_re_q[2:5];
  sample_t x0_im_q[2:5];
  logic signed [DW-1:0] d1_re_2q, d1_im_2q;
  logic [PhaseW-1:0] phase_pipe_q[1:4];
  logic signed [E2W-1:0] e2_re_q, e2_im_q;
  logic signed [E1W-1:0] e1_re_q, e1_im_q;
  logic signed [E0W-1:0] e0_re_q, e0_im_q;
  td_comp_t y_re_q, y_im_q;

  function automatic td_comp_t farrow_out(input sample_t x0, input logic signed [E0W-1:0] e0);
    logic signed [E0W+MuW+2:0] sum;
    sum = ((E0W + MuW + 3)'(e0) * (E0W + MuW + 3)'(SixthQ16) + (E0W + MuW + 3)'(1 <<< 15)) >>> 16;
    sum = sum + ((E0W + MuW + 3)'(x0) <<< 2);
    if (sum > (E0W + MuW + 3)'((1 <<< (TdW - 1)) - 1)) begin
      return td_comp_t'((1 <<< (TdW - 1)) - 1);
    end else if (sum < -(E0W + MuW + 3)'(1 <<< (TdW - 1))) begin
      return td_comp_t'(-(1 <<< (TdW - 1)));
    end
    return sum[TdW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[4:1], s0_valid_q};
    end
  end

  // coefficients at six times their value
  always_ff @(posedge clk_i) begin
    d3_re_q <= -ext(tap_re_q[0]) + 3 * ext(tap_re_q[1]) - 3 * ext(tap_re_q[2]) + ext(tap_re_q[3]);
    d3_im_q <= -ext(tap_im_q[0]) + 3 * ext(tap_im_q[1]) - 3 * ext(tap_im_q[2]) + ext(tap_im_q[3]);
    d2_re_q <= 3 * ext(tap_re_q[0]) - 6 * ext(tap_re_q[1]) + 3 * ext(tap_re_q[2]);
    d2_im_q <= 3 * ext(tap_im_q[0]) - 6 * ext(tap_im_q[1]) + 3 * ext(tap_im_q[2]);
    d1_re_q <= -2 * ext(
        tap_re_q[0]
    ) - 3 * ext(
        tap_re_q[1]
    ) + 6 * ext(
        tap_re_q[2]
    ) - ext(
        tap_re_q[3]
    );
    d1_im_q <= -2 * ext(
        tap_im_q[0]
    ) - 3 * ext(
        tap_im_q[1]
    ) + 6 * ext(
        tap_im_q[2]
    ) - ext(
        tap_im_q[3]
    );
    x0_re_q[2] <= tap_re_q[1];
    x0_im_q[2] <= tap_im_q[1];
    phase_pipe_q[1] <= s0_phase_q;
  end

  // Horner steps
  always_ff @(posedge clk_i) begin
    e2_re_q  <= E2W'(d2_re_q) + E2W'(rnd(mul_mu(E1W'(d3_re_q), mu_q), MuW));
    e2_im_q  <= E2W'(d2_im_q) + E2W'(rnd(mul_mu(E1W'(d3_im_q), mu_q), MuW));
    d1_re_2q <= d1_re_q;
    d1_im_2q <= d1_im_q;

    e1_re_q  <= E1W'(d1_re_2q) + E1W'(rnd(mul_mu(E1W'(e2_re_q), mu_q), MuW));
    e1_im_q  <= E1W'(d1_im_2q) + E1W'(rnd(mul_mu(E1W'(e2_im_q), mu_q), MuW));

    e0_re_q  <= E0W'(rnd(mul_mu(e1_re_q, mu_q), MuW - 2));
    e0_im_q  <= E0W'(rnd(mul_mu(e1_im_q, mu_q), MuW - 2));

    y_re_q   <= farrow_out(x0_re_q[5], e0_re_q);
    y_im_q   <= farrow_out(x0_im_q[5], e0_im_q);

    for (int s = 3; s <= 5; s++) begin
      x0_re_q[s] <= x0_re_q[s-1];
      x0_im_q[s] <= x0_im_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      phase_pipe_q[s] <= phase_pipe_q[s-1];
    end
  end

  // ===========================================================================
  // Derotator
  // ===========================================================================
  logic rot_valid;
  logic signed [RotW-1:0] rot_re;
  logic signed [RotW-1:0] rot_im;
  logic [PhaseW-1:0] rot_phase_q;

  always_ff @(posedge clk_i) begin
    rot_phase_q <= -phase_pipe_q[4];
  end

  zb_cordic_rot #(
      .Width(RotW),
      .Iter (RotIter)
  ) u_derotate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_valid_q[5]),
      .in_re_i    (RotW'(y_re_q) <<< 2),
      .in_im_i    (RotW'(y_im_q) <<< 2),
      .in_phase_i (rot_phase_q),
      .out_valid_o(rot_valid),
      .out_re_o   (rot_re),
      .out_im_o   (rot_im)
  );

  // ===========================================================================
  // Output stream
  // ===========================================================================
  function automatic td_comp_t round_td(input logic signed [RotW-1:0] value);
    logic signed [RotW:0] sum;
    sum = ((RotW + 1)'(value) + (RotW + 1)'(2)) >>> 2;
    if (sum > (RotW + 1)'((1 <<< (TdW - 1)) - 1)) begin
      return td_comp_t'((1 <<< (TdW - 1)) - 1);
    end
    return sum[TdW-1:0];
  endfunction

  logic td_valid_q;
  logic [SidxW-1:0] idx_q;
  zb_td_t td_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_valid_q <= 1'b0;
      idx_q      <= '0;
      td_q       <= '0;
    end else begin
      td_valid_q <= rot_valid;
      if (rot_valid) begin
        td_q.re  <= round_td(rot_re);
        td_q.im  <= round_td(rot_im);
        td_q.idx <= idx_q;
        idx_q    <= idx_q + 1'b1;
      end
    end
  end

  assign td_valid_o = td_valid_q;
  assign td_o       = td_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(in_strobe_gap, in_valid_i |=> !in_valid_i [* (MinStrobeGap - 1)])
  `ZB_ASSERT(td_strobe_gap, td_valid_o |=> !td_valid_o [* (MinStrobeGap - 1)])
  `ZB_ASSERT(ratio_at_least_one, ratio_load_i |-> ratio_i >= RatioOne)
  `ZB_ASSERT_KNOWN(td_valid_known, td_valid_o)

endmodule
