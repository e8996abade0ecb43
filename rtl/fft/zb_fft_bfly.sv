// =============================================================================
// zb_fft_bfly.sv : pipelined radix-4 butterfly with radix-2 mode
// =============================================================================

module zb_fft_bfly
  import zb_fft_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  logic                     radix2_i,
    input  logic        [ShiftW-1:0] shift_i,
    input  logic signed [  SmpW-1:0] x_re_i     [4],
    input  logic signed [  SmpW-1:0] x_im_i     [4],
    input  logic signed [   TwW-1:0] tw_re_i    [3],
    input  logic signed [   TwW-1:0] tw_im_i    [3],
    output logic                     out_valid_o,
    output logic signed [  SmpW-1:0] y_re_o     [4],
    output logic signed [  SmpW-1:0] y_im_o     [4],
    output logic                     sat_o
);

  `include "zb_assert.svh"

  localparam int Stages = 4;
  localparam int SumW = SmpW + 1;
  localparam int BflyW = SmpW + 2;
  localparam int ProdW = BflyW + TwW;
  localparam int AccW = ProdW + 1;
  localparam int OutMax = (1 << (SmpW - 1)) - 1;
  localparam logic signed [TwW-1:0] TwOne = TwW'(1 << TwFracW);

  logic [Stages-1:0] valid_q;
  logic radix2_q[2];
  logic [ShiftW-1:0] shift_q[3];

  logic signed [SumW-1:0] a_re_d[4];
  logic signed [SumW-1:0] a_im_d[4];
  logic signed [SumW-1:0] a_re_q[4];
  logic signed [SumW-1:0] a_im_q[4];
  logic signed [TwW-1:0] tw_re_q[3];
  logic signed [TwW-1:0] tw_im_q[3];

  logic signed [BflyW-1:0] b_re_d[4];
  logic signed [BflyW-1:0] b_im_d[4];
  logic signed [BflyW-1:0] b_re_q[4];
  logic signed [BflyW-1:0] b_im_q[4];
  logic signed [TwW-1:0] w_re_q[3];
  logic signed [TwW-1:0] w_im_q[3];

  logic signed [ProdW-1:0] p_rr_q[3];
  logic signed [ProdW-1:0] p_ii_q[3];
  logic signed [ProdW-1:0] p_ri_q[3];
  logic signed [ProdW-1:0] p_ir_q[3];
  logic signed [BflyW-1:0] dc_re_q;
  logic signed [BflyW-1:0] dc_im_q;

  logic signed [AccW-1:0] z_re[4];
  logic signed [AccW-1:0] z_im[4];
  logic signed [SmpW-1:0] y_re_d[4];
  logic signed [SmpW-1:0] y_im_d[4];
  logic [7:0] clip_d;
  logic signed [SmpW-1:0] y_re_q[4];
  logic signed [SmpW-1:0] y_im_q[4];
  logic sat_q;

  // round half to even by TwFracW + shift, then clip to the sample range
  function automatic logic signed [SmpW:0] round_clip(logic signed [AccW-1:0] value,
                                                      logic [ShiftW-1:0] shift);
    logic [4:0] amount;
    logic signed [AccW-1:0] bias;
    logic signed [AccW-1:0] rounded;
    amount = 5'(TwFracW) + 5'(shift);
    bias = (AccW'(1) <<< (amount - 5'd1)) - AccW'(1) + ((value >>> amount) & AccW'(1));
    rounded = (value + bias) >>> amount;
    if (rounded > AccW'(OutMax)) begin
      return {1'b1, SmpW'(OutMax)};
    end else if (rounded < -AccW'(OutMax + 1)) begin
      return {1'b1, SmpW'(-(OutMax + 1))};
    end
    return {1'b0, rounded[SmpW-1:0]};
  endfunction

  // ===========================================================================
  // Valid and control pipeline
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    radix2_q[0] <= radix2_i;
    radix2_q[1] <= radix2_q[0];
    shift_q[0]  <= shift_i;
    shift_q[1]  <= shift_q[0];
    shift_q[2]  <= shift_q[1];
  end

  // ===========================================================================
  // Stage 1: first adders
  // ===========================================================================
  always_comb begin
    if (radix2_i) begin
      a_re_d[0] = SumW'(x_re_i[0]) + SumW'(x_re_i[1]);
      a_im_d[0] = SumW'(x_im_i[0]) + SumW'(x_im_i[1]);
      a_re_d[1] = SumW'(x_re_i[0]) - SumW'(x_re_i[1]);
      a_im_d[1] = SumW'(x_im_i[0]) - SumW'(x_im_i[1]);
      a_re_d[2] = SumW'(x_re_i[2]) + SumW'(x_re_i[3]);
      a_im_d[2] = SumW'(x_im_i[2]) + SumW'(x_im_i[3]);
      a_re_d[3] = SumW'(x_re_i[2]) - SumW'(x_re_i[3]);
      a_im_d[3] = SumW'(x_im_i[2]) - SumW'(x_im_i[3]);
    end else begin
      a_re_d[0] = SumW'(x_re_i[0]) + SumW'(x_re_i[2]);
      a_im_d[0] = SumW'(x_im_i[0]) + SumW'(x_im_i[2]);
      a_re_d[1] = SumW'(x_re_i[0]) - SumW'(x_re_i[2]);
      a_im_d[1] = SumW'(x_im_i[0]) - SumW'(x_im_i[2]);
      a_re_d[2] = SumW'(x_re_i[1]) + SumW'(x_re_i[3]);
      a_im_d[2] = SumW'(x_im_i[1]) + SumW'(x_im_i[3]);
      a_re_d[3] = SumW'(x_re_i[1]) - SumW'(x_re_i[3]);
      a_im_d[3] = SumW'(x_im_i[1]) - SumW'(x_im_i[3]);
    end
  end

  always_ff @(posedge clk_i) begin
    a_re_q  <= a_re_d;
    a_im_q  <= a_im_d;
    tw_re_q <= tw_re_i;
    tw_im_q <= tw_im_i;
  end

  // ===========================================================================
  // Stage 2: second adders, multiply by -j folded in
  // ===========================================================================
  always_comb begin
    if (radix2_q[0]) begin
      for (int m = 0; m < 4; m++) begin
        b_re_d[m] = BflyW'(a_re_q[m]);
        b_im_d[m] = BflyW'(a_im_q[m]);
      end
    end else begin
      b_re_d[0] = BflyW'(a_re_q[0]) + BflyW'(a_re_q[2]);
      b_im_d[0] = BflyW'(a_im_q[0]) + BflyW'(a_im_q[2]);
      b_re_d[1] = BflyW'(a_re_q[1]) + BflyW'(a_im_q[3]);
      b_im_d[1] = BflyW'(a_im_q[1]) - BflyW'(a_re_q[3]);
      b_re_d[2] = BflyW'(a_re_q[0]) - BflyW'(a_re_q[2]);
      b_im_d[2] = BflyW'(a_im_q[0]) - BflyW'(a_im_q[2]);
      b_re_d[3] = BflyW'(a_re_q[1]) - BflyW'(a_im_q[3]);
      b_im_d[3] = BflyW'(a_im_q[1]) + BflyW'(a_re_q[3]);
    end
  end

  always_ff @(posedge clk_i) begin
    b_re_q <= b_re_d;
    b_im_q <= b_im_d;
    for (int k = 0; k < 3; k++) begin
      w_re_q[k] <= radix2_q[0] ? TwOne : tw_re_q[k];
      w_im_q[k] <= radix2_q[0] ? '0 : tw_im_q[k];
    end
  end

  // ===========================================================================
  // Stage 3: twiddle products
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    dc_re_q <= b_re_q[0];
    dc_im_q <= b_im_q[0];
    for (int k = 0; k < 3; k++) begin
      p_rr_q[k] <= ProdW'(b_re_q[k+1]) * ProdW'(w_re_q[k]);
      p_ii_q[k] <= ProdW'(b_im_q[k+1]) * ProdW'(w_im_q[k]);
      p_ri_q[k] <= ProdW'(b_re_q[k+1]) * ProdW'(w_im_q[k]);
      p_ir_q[k] <= ProdW'(b_im_q[k+1]) * ProdW'(w_re_q[k]);
    end
  end

  // ===========================================================================
  // Stage 4: sums, rounding, clipping
  // ===========================================================================
  always_comb begin
    z_re[0] = AccW'(dc_re_q) <<< TwFracW;
    z_im[0] = AccW'(dc_im_q) <<< TwFracW;
    for (int k = 0; k < 3; k++) begin
      z_re[k+1] = AccW'(p_rr_q[k]) - AccW'(p_ii_q[k]);
      z_im[k+1] = AccW'(p_ri_q[k]) + AccW'(p_ir_q[k]);
    end
    for (int m = 0; m < 4; m++) begin
      {clip_d[2*m], y_re_d[m]}   = round_clip(z_re[m], shift_q[2]);
      {clip_d[2*m+1], y_im_d[m]} = round_clip(z_im[m], shift_q[2]);
    end
  end

  always_ff @(posedge clk_i) begin
    y_re_q <= y_re_d;
    y_im_q <= y_im_d;
    sat_q  <= |clip_d;
  end

  assign out_valid_o = valid_q[Stages-1];
  assign y_re_o = y_re_q;
  assign y_im_o = y_im_q;
  assign sat_o = out_valid_o && sat_q;

  `ZB_ASSERT_KNOWN(bfly_valid_known, out_valid_o)

endmodule
