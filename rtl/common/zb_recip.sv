// =============================================================================
// zb_recip.sv : pipelined reciprocal, seed table and Newton step
// =============================================================================

module zb_recip #(
    localparam int InW   = 32,
    localparam int MantW = 18,
    localparam int ExpW  = 5
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [  InW-1:0] in_value_i,
    output logic             out_valid_o,
    output logic [MantW-1:0] out_mant_o,   // 1/value = mant * 2^-18 * 2^-exp
    output logic [ ExpW-1:0] out_exp_o
);

  `include "zb_assert.svh"

  localparam int Stages = 4;
  localparam int SeedW = 12;
  localparam int IndexW = 8;
  localparam int MW = 20;  // normalized input, Q1.19
  localparam int TW = MW + SeedW;  // m * seed, Q1.31
  localparam int TFracW = MW - 1 + SeedW;
  localparam int DW = TW + 1;  // 2 - m * seed, Q1.31 with headroom
  localparam int QW = SeedW + DW;  // seed * (2 - m * seed), Q1.43
  localparam int QShift = SeedW + TFracW - MantW;  // Q1.43 to Q0.18

  // ===========================================================================
  // Seed table, T[i] = round(2^21 / (513 + 2i))
  // ===========================================================================
  // verilog_format: off
  localparam logic [SeedW-1:0] SeedTable[2**IndexW] = '{
      12'd4088, 12'd4072, 12'd4056, 12'd4041, 12'd4025, 12'd4010, 12'd3995, 12'd3979,
      12'd3964, 12'd3949, 12'd3935, 12'd3920, 12'd3905, 12'd3891, 12'd3876, 12'd3862,
      12'd3848, 12'd3834, 12'd3820, 12'd3806, 12'd3792, 12'd3779, 12'd3765, 12'd3752,
      12'd3738, 12'd3725, 12'd3712, 12'd3699, 12'd3686, 12'd3673, 12'd3660, 12'd3647,
      12'd3635, 12'd3622, 12'd3610, 12'd3597, 12'd3585, 12'd3573, 12'd3561, 12'd3548,
      12'd3537, 12'd3525, 12'd3513, 12'd3501, 12'd3489, 12'd3478, 12'd3466, 12'd3455,
      12'd3444, 12'd3432, 12'd3421, 12'd3410, 12'd3399, 12'd3388, 12'd3377, 12'd3366,
      12'd3355, 12'd3345, 12'd3334, 12'd3324, 12'd3313, 12'd3303, 12'd3292, 12'd3282,
      12'd3272, 12'd3262, 12'd3251, 12'd3241, 12'd3231, 12'd3221, 12'd3212, 12'd3202,
      12'd3192, 12'd3182, 12'd3173, 12'd3163, 12'd3154, 12'd3144, 12'd3135, 12'd3125,
      12'd3116, 12'd3107, 12'd3098, 12'd3089, 12'd3080, 12'd3071, 12'd3062, 12'd3053,
      12'd3044, 12'd3035, 12'd3026, 12'd3017, 12'd3009, 12'd3000, 12'd2992, 12'd2983,
      12'd2975, 12'd2966, 12'd2958, 12'd2950, 12'd2941, 12'd2933, 12'd2925, 12'd2917,
      12'd2909, 12'd2901, 12'd2893, 12'd2885, 12'd2877, 12'd2869, 12'd2861, 12'd2853,
      12'd2846, 12'd2838, 12'd2830, 12'd2823, 12'd2815, 12'd2807, 12'd2800, 12'd2792,
      12'd2785, 12'd2778, 12'd2770, 12'd2763, 12'd2756, 12'd2749, 12'd2741, 12'd2734,
      12'd2727, 12'd2720, 12'd2713, 12'd2706, 12'd2699, 12'd2692, 12'd2685, 12'd2678,
      12'd2672, 12'd2665, 12'd2658, 12'd2651, 12'd2645, 12'd2638, 12'd2631, 12'd2625,
      12'd2618, 12'd2612, 12'd2605, 12'd2599, 12'd2592, 12'd2586, 12'd2580, 12'd2573,
      12'd2567, 12'd2561, 12'd2554, 12'd2548, 12'd2542, 12'd2536, 12'd2530, 12'd2524,
      12'd2518, 12'd2512, 12'd2506, 12'd2500, 12'd2494, 12'd2488, 12'd2482, 12'd2476,
      12'd2470, 12'd2464, 12'd2459, 12'd2453, 12'd2447, 12'd2441, 12'd2436, 12'd2430,
      12'd2424, 12'd2419, 12'd2413, 12'd2408, 12'd2402, 12'd2397, 12'd2391, 12'd2386,
      12'd2380, 12'd2375, 12'd2370, 12'd2364, 12'd2359, 12'd2354, 12'd2348, 12'd2343,
      12'd2338, 12'd2333, 12'd2328, 12'd2322, 12'd2317, 12'd2312, 12'd2307, 12'd2302,
      12'd2297, 12'd2292, 12'd2287, 12'd2282, 12'd2277, 12'd2272, 12'd2267, 12'd2262,
      12'd2257, 12'd2253, 12'd2248, 12'd2243, 12'd2238, 12'd2233, 12'd2229, 12'd2224,
      12'd2219, 12'd2215, 12'd2210, 12'd2205, 12'd2201, 12'd2196, 12'd2191, 12'd2187,
      12'd2182, 12'd2178, 12'd2173, 12'd2169, 12'd2164, 12'd2160, 12'd2155, 12'd2151,
      12'd2147, 12'd2142, 12'd2138, 12'd2133, 12'd2129, 12'd2125, 12'd2120, 12'd2116,
      12'd2112, 12'd2108, 12'd2103, 12'd2099, 12'd2095, 12'd2091, 12'd2087, 12'd2083,
      12'd2078, 12'd2074, 12'd2070, 12'd2066, 12'd2062, 12'd2058, 12'd2054, 12'd2050
  };
  // verilog_format: on

  function automatic logic [ExpW-1:0] lead_zeros(input logic [InW-1:0] word);
    logic [ExpW-1:0] count;
    count = ExpW'(InW - 1);
    for (int i = 0; i < InW; i++) begin
      if (word[i]) begin
        count = ExpW'(InW - 1 - i);
      end
    end
    return count;
  endfunction

  logic [Stages-1:0] valid_q;
  logic [   InW-1:0] value;
  logic [  ExpW-1:0] zeros;
  logic [    MW-1:0] norm_q;
  logic [  ExpW-1:0] exp_q      [Stages];
  logic [ SeedW-1:0] seed;
  logic [ SeedW-1:0] seed_q;
  logic [    TW-1:0] product_q;
  logic [    DW-1:0] correction;
  logic [    QW-1:0] refined_q;
  logic [    QW-1:0] rounded;
  logic [ MantW-1:0] mant_q;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // ===========================================================================
  // Normalize
  // ===========================================================================
  // a zero input is taken as one, so the result stays finite
  assign value = (in_value_i == '0) ? InW'(1'b1) : in_value_i;
  assign zeros = lead_zeros(value);

  always_ff @(posedge clk_i) begin
    norm_q   <= MW'((value << zeros) >> (InW - MW));
    exp_q[0] <= ExpW'(InW - 1) - zeros;
  end

  // ===========================================================================
  // Seed and first product
  // ===========================================================================
  assign seed = SeedTable[norm_q[MW-2-:IndexW]];

  always_ff @(posedge clk_i) begin
    seed_q    <= seed;
    product_q <= TW'(norm_q) * TW'(seed);
    exp_q[1]  <= exp_q[0];
  end

  // ===========================================================================
  // Newton step
  // ===========================================================================
  assign correction = (DW'(2) << TFracW) - DW'(product_q);

  always_ff @(posedge clk_i) begin
    refined_q <= QW'(seed_q) * QW'(correction);
    exp_q[2]  <= exp_q[1];
  end

  // ===========================================================================
  // Round and clamp
  // ===========================================================================
  assign rounded = (refined_q + (QW'(1) << (QShift - 1))) >> QShift;

  always_ff @(posedge clk_i) begin
    mant_q   <= (rounded > QW'({MantW{1'b1}})) ? {MantW{1'b1}} : rounded[MantW-1:0];
    exp_q[3] <= exp_q[2];
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_mant_o  = mant_q;
  assign out_exp_o   = exp_q[Stages-1];

  `ZB_ASSERT_KNOWN(recip_valid_known, out_valid_o)
  `ZB_ASSERT(recip_mant_normal, out_valid_o |-> out_mant_o[MantW-1])

endmodule
