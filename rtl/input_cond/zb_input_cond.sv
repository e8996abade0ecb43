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
  localparam int Taps = 8;
  localparam int Order = 3;
  localparam int Delay = 2;
  localparam int CoefW = 20;
  localparam int ProdW = CoefW + MuW + 1;
  localparam int SumW = ProdW + $clog2(Taps);
  localparam int RotW = 16;
  localparam int RotIter = 14;
  localparam int MinStrobeGap = 5;
  localparam logic [RatioW-1:0] RatioOne = 1 << RatioFracW;

  typedef logic signed [InW-1:0] sample_t;
  typedef logic signed [TdW-1:0] td_comp_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [ProdW-1:0] prod_t;

  typedef struct packed {
    logic              valid;
    logic [MuW-1:0]    mu;
    logic [PhaseW-1:0] phase;
  } decision_t;

  // Q16 coefficients of mu^p (row p) for tap x(t - 3) (column t)
  localparam coef_t FarrowC[Order+1][Taps] = '{
      '{20'sd0, 20'sd0, 20'sd0, 20'sd65536, 20'sd0, 20'sd0, 20'sd0, 20'sd0},
      '{
          -20'sd7449,
          20'sd21775,
          -20'sd59607,
          -20'sd2429,
          20'sd66527,
          -20'sd30933,
          20'sd15296,
          -20'sd6011
      },
      '{
          20'sd8888,
          -20'sd28254,
          20'sd88280,
          -20'sd125223,
          20'sd61126,
          20'sd2260,
          -20'sd8817,
          20'sd4572
      },
      '{
          -20'sd1439,
          20'sd6479,
          -20'sd28673,
          20'sd62116,
          -20'sd62117,
          20'sd28673,
          -20'sd6479,
          20'sd1439
      }
  };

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
  // Timing accumulator, decisions and tap line
  // ===========================================================================
  // A sample decided at strobe n is made at strobe n + 2, when its last tap
  // has arrived, so the queue holds the two latest decisions.
  logic [RatioW-1:0] timing_q;
  logic [RatioW-1:0] timing_d;
  logic [NcoW-1:0] phase_q;
  logic [NcoW-1:0] phase_d;
  logic emit;
  decision_t decision;
  decision_t queue_q[Delay];
  sample_t tap_re_q[Taps];
  sample_t tap_im_q[Taps];
  logic s0_valid_q;
  logic [PhaseW-1:0] s0_phase_q;
  logic [5:1] step_q;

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

  assign decision.valid = emit;
  assign decision.mu    = timing_q[RatioFracW-1-:MuW];
  assign decision.phase = phase_d[NcoW-1-:PhaseW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q   <= '0;
      phase_q    <= '0;
      s0_valid_q <= 1'b0;
      step_q     <= '0;
      for (int d = 0; d < Delay; d++) begin
        queue_q[d] <= '0;
      end
      for (int t = 0; t < Taps; t++) begin
        tap_re_q[t] <= '0;
        tap_im_q[t] <= '0;
      end
    end else begin
      timing_q   <= timing_d;
      phase_q    <= phase_d;
      s0_valid_q <= in_valid_i && queue_q[Delay-1].valid;
      step_q     <= {step_q[4:1], in_valid_i};
      if (in_valid_i) begin
        queue_q[0] <= decision;
        for (int d = 1; d < Delay; d++) begin
          queue_q[d] <= queue_q[d-1];
        end
        tap_re_q[Taps-1] <= in_sample_i.re;
        tap_im_q[Taps-1] <= in_sample_i.im;
        for (int t = 0; t < Taps - 1; t++) begin
          tap_re_q[t] <= tap_re_q[t+1];
          tap_im_q[t] <= tap_im_q[t+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s0_phase_q <= queue_q[Delay-1].phase;
    end
  end

  // ===========================================================================
  // Farrow interpolator
  // ===========================================================================
  // One multiplier per tap serves five products per strobe. Steps 1 and 2
  // weight the taps of the sample made at this strobe, using the weights
  // left by steps 3 to 5 of the previous strobe, and steps 3 to 5 run
  // Horner's rule for the sample decided at the previous strobe. Strobes
  // are at least five clocks apart, so the steps of two strobes never
  // overlap and the weights are final before they are used.
  // the product of a Horner step is below 2**35, so its top bits are copies
  // of the sign
  function automatic coef_t rnd16(input prod_t value);
    /* verilator lint_off UNUSEDSIGNAL */
    prod_t rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = value + (ProdW'(1) <<< 15);
    return rounded[16+:CoefW];
  endfunction

  function automatic td_comp_t farrow_out(input logic signed [SumW-1:0] total);
    logic signed [SumW-1:0] sum;
    sum = (total + (SumW'(1) <<< 13)) >>> 14;
    if (sum > SumW'((1 <<< (TdW - 1)) - 1)) begin
      return td_comp_t'((1 <<< (TdW - 1)) - 1);
    end else if (sum < -SumW'(1 <<< (TdW - 1))) begin
      return td_comp_t'(-(1 <<< (TdW - 1)));
    end
    return sum[TdW-1:0];
  endfunction

  logic [MuW-1:0] horner_mu;
  coef_t weight[Taps];
  coef_t mul_a[Taps];
  logic signed [MuW:0] mul_b[Taps];
  prod_t acc_q[Taps];
  prod_t prod_q[Taps];
  logic signed [SumW-1:0] tap_sum;
  td_comp_t y_re_q, y_im_q;
  logic [5:1] pipe_valid_q;
  logic [PhaseW-1:0] phase_pipe_q[1:4];

  // the sample made at the next strobe sits at the tail of the queue
  assign horner_mu = queue_q[Delay-1].mu;

  always_comb begin
    for (int t = 0; t < Taps; t++) begin
      weight[t] = FarrowC[0][t] + rnd16(acc_q[t]);
      mul_a[t]  = weight[t];
      mul_b[t]  = (MuW + 1)'(tap_re_q[t]);
      if (step_q[2]) begin
        mul_b[t] = (MuW + 1)'(tap_im_q[t]);
      end else if (step_q[3]) begin
        mul_a[t] = FarrowC[3][t];
        mul_b[t] = $signed({1'b0, horner_mu});
      end else if (step_q[4]) begin
        mul_a[t] = FarrowC[2][t] + rnd16(acc_q[t]);
        mul_b[t] = $signed({1'b0, horner_mu});
      end else if (step_q[5]) begin
        mul_a[t] = FarrowC[1][t] + rnd16(acc_q[t]);
        mul_b[t] = $signed({1'b0, horner_mu});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Taps; t++) begin
      if (step_q[1] || step_q[2]) begin
        prod_q[t] <= ProdW'(mul_a[t]) * ProdW'(mul_b[t]);
      end
      if (step_q[3] || step_q[4] || step_q[5]) begin
        acc_q[t] <= ProdW'(mul_a[t]) * ProdW'(mul_b[t]);
      end
    end
  end

  // tap sum
  always_comb begin
    tap_sum = '0;
    for (int t = 0; t < Taps; t++) begin
      tap_sum = tap_sum + SumW'(prod_q[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[2]) begin
      y_re_q <= farrow_out(tap_sum);
    end
    if (step_q[3]) begin
      y_im_q <= farrow_out(tap_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[4:1], s0_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    phase_pipe_q[1] <= s0_phase_q;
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
