// =============================================================================
// zb_eq_mmse.sv : MMSE and unbiased points, CSI, hard decision
// =============================================================================

module zb_eq_mmse
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // noise of the current symbol
    input  logic        [      PowW-1:0] noise_var_i,
    input  logic        [RecipMantW-1:0] noise_mant_i,
    input  logic        [ RecipExpW-1:0] noise_exp_i,
    // derotated cell
    input  logic                         in_valid_i,
    input  logic signed [      RotW-1:0] in_re_i,
    input  logic signed [      RotW-1:0] in_im_i,
    input  logic signed [        HW-1:0] in_h_re_i,
    input  logic signed [        HW-1:0] in_h_im_i,
    input  zb_eq_tag_t                   in_tag_i,
    // equalized cell
    output logic                         out_valid_o,
    output zb_eq_cell_t                  out_cell_o,
    output logic signed [    LevelW-1:0] out_level_re_o,
    output logic signed [    LevelW-1:0] out_level_im_o,
    output logic signed [      RotW-1:0] out_re_o,
    output logic signed [      RotW-1:0] out_im_o,
    output logic signed [        HW-1:0] out_h_re_o,
    output logic signed [        HW-1:0] out_h_im_o
);

  `include "zb_assert.svh"

  localparam int Stages = 10;
  localparam int RecipStage = 2;  // reciprocal inputs are stage 2 registers
  localparam int RecipLatency = 4;
  localparam int ProductStage = RecipStage + RecipLatency;
  localparam int PowerW = 2 * HW;
  localparam int YFullW = ProdW + RecipMantW + 1;
  localparam int KFullW = RecipMantW + SqrtEW;
  localparam int UFullW = ProdW + KW + 1;
  localparam int CsiFullW = PowerW + RecipMantW;
  localparam int WFullW = CsiIntW + InvEW;
  localparam int YShift = RotFracW + RecipMantW - YFracW;
  localparam int KShift = RecipMantW + SqrtEW - KW;
  localparam int UShift = RotFracW + RecipMantW + SqrtEFracW - KShift - UFracW;
  localparam int CsiShift = RecipMantW - CsiIntFracW;
  localparam int WShift = CsiIntFracW + InvEFracW - WFracW;
  localparam int CsiOutShift = CsiIntFracW - CsiOutFracW;
  localparam int ShiftW = 6;

  typedef struct packed {
    zb_eq_tag_t             tag;
    logic signed [RotW-1:0] re;
    logic signed [RotW-1:0] im;
    logic signed [HW-1:0]   h_re;
    logic signed [HW-1:0]   h_im;
  } side_t;

  logic        [    Stages-1:0] valid_q;
  side_t                        side_q            [          Stages];

  // stage 1
  logic signed [     ProdW-1:0] prod_re_q         [1:ProductStage+1];
  logic signed [     ProdW-1:0] prod_im_q         [1:ProductStage+1];
  logic        [    PowerW-1:0] power_q;

  // stage 2
  logic        [      PowerW:0] denom_sum;
  logic        [    PowerW-1:0] denom_q;
  logic        [    PowerW-1:0] power2_q;
  logic        [  CsiFullW-1:0] csi_full_q;

  // stages 3 to 5, CSI and weight
  logic        [    CsiFullW:0] csi_shifted;
  logic        [   CsiIntW-1:0] csi_q;
  logic        [    WFullW-1:0] w_full_q;
  logic        [      WFullW:0] w_shifted;
  logic        [        WW-1:0] w_q               [        5:Stages];
  logic        [     CsiIntW:0] csi_out_shifted;
  logic        [      CsiW-1:0] csi_out_q         [        4:Stages];

  // reciprocals, valid at stage 6
  logic                         recip_denom_valid;
  logic        [RecipMantW-1:0] recip_denom_mant;
  logic        [ RecipExpW-1:0] recip_denom_exp;
  logic                         recip_power_valid;
  logic        [RecipMantW-1:0] recip_power_mant;
  logic        [ RecipExpW-1:0] recip_power_exp;

  // stage 7
  logic        [    KFullW-1:0] k_full;
  logic signed [    YFullW-1:0] y_re_full_q;
  logic signed [    YFullW-1:0] y_im_full_q;
  logic        [        KW-1:0] k_q;
  logic        [    ShiftW-1:0] y_shift_q;
  logic        [    ShiftW-1:0] u_shift_q         [             7:8];

  // stage 8
  logic signed [        YW-1:0] y_re_q            [        8:Stages];
  logic signed [        YW-1:0] y_im_q            [        8:Stages];
  logic signed [    UFullW-1:0] u_re_full_q;
  logic signed [    UFullW-1:0] u_im_full_q;

  // stage 9
  logic signed [        UW-1:0] u_re_q            [        9:Stages];
  logic signed [        UW-1:0] u_im_q            [        9:Stages];

  // stage 10
  logic signed [    LevelW-1:0] level_re_q;
  logic signed [    LevelW-1:0] level_im_q;

  // ===========================================================================
  // Rounding helpers
  // ===========================================================================
  function automatic logic signed [YW-1:0] round_y(input logic signed [YFullW-1:0] value,
                                                   input logic [ShiftW-1:0] shift);
    logic signed [YFullW:0] shifted;
    shifted = ((YFullW + 1)'(value) + ((YFullW + 1)'(1) << (shift - 1'b1))) >>> shift;
    if (shifted > (YFullW + 1)'(2 ** (YW - 1) - 1)) begin
      return YW'(2 ** (YW - 1) - 1);
    end else if (shifted < -(YFullW + 1)'(2 ** (YW - 1))) begin
      return YW'(-(2 ** (YW - 1)));
    end
    return shifted[YW-1:0];
  endfunction

  function automatic logic signed [UW-1:0] round_u(input logic signed [UFullW-1:0] value,
                                                   input logic [ShiftW-1:0] shift);
    logic signed [UFullW:0] shifted;
    shifted = ((UFullW + 1)'(value) + ((UFullW + 1)'(1) << (shift - 1'b1))) >>> shift;
    if (shifted > (UFullW + 1)'(2 ** (UW - 1) - 1)) begin
      return UW'(2 ** (UW - 1) - 1);
    end else if (shifted < -(UFullW + 1)'(2 ** (UW - 1))) begin
      return UW'(-(2 ** (UW - 1)));
    end
    return shifted[UW-1:0];
  endfunction

  // nearest odd level, clamped to the constellation
  function automatic logic signed [LevelW-1:0] decide(input logic signed [UW-1:0] value,
                                                      input logic [2:0] bits);
    logic signed [UW-UFracW:0] level;
    logic signed [UW-UFracW:0] top;
    level = (UW - UFracW + 1)'(value >>> (UFracW + 1)) * 2 + 1;
    top   = (UW - UFracW + 1)'((1 << bits) - 1);
    if (level > top) begin
      level = top;
    end else if (level < -top) begin
      level = -top;
    end
    return level[LevelW-1:0];
  endfunction

  // ===========================================================================
  // Valid and side data
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= '{tag: in_tag_i, re: in_re_i, im: in_im_i, h_re: in_h_re_i, h_im: in_h_im_i};
    for (int i = 1; i < Stages; i++) begin
      side_q[i] <= side_q[i-1];
    end
  end

  // ===========================================================================
  // Stage 1: conj(H) r' and |H|^2
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    prod_re_q[1] <= ProdW'(in_h_re_i) * ProdW'(in_re_i) + ProdW'(in_h_im_i) * ProdW'(in_im_i);
    prod_im_q[1] <= ProdW'(in_h_re_i) * ProdW'(in_im_i) - ProdW'(in_h_im_i) * ProdW'(in_re_i);
    power_q      <= PowerW'(ProdW'(in_h_re_i) * ProdW'(in_h_re_i)
                  + ProdW'(in_h_im_i) * ProdW'(in_h_im_i));
    for (int i = 2; i <= ProductStage + 1; i++) begin
      prod_re_q[i] <= prod_re_q[i-1];
      prod_im_q[i] <= prod_im_q[i-1];
    end
  end

  // ===========================================================================
  // Stage 2: denominator and CSI product
  // ===========================================================================
  assign denom_sum = (PowerW + 1)'(power_q) + (PowerW + 1)'(noise_var_i);

  always_ff @(posedge clk_i) begin
    denom_q    <= denom_sum[PowerW] ? {PowerW{1'b1}} : denom_sum[PowerW-1:0];
    power2_q   <= power_q;
    csi_full_q <= CsiFullW'(power_q) * CsiFullW'(noise_mant_i);
  end

  // ===========================================================================
  // Reciprocals
  // ===========================================================================
  zb_recip u_recip_denom (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[RecipStage-1]),
      .in_value_i (denom_q),
      .out_valid_o(recip_denom_valid),
      .out_mant_o (recip_denom_mant),
      .out_exp_o  (recip_denom_exp)
  );

  zb_recip u_recip_power (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[RecipStage-1]),
      .in_value_i (power2_q),
      .out_valid_o(recip_power_valid),
      .out_mant_o (recip_power_mant),
      .out_exp_o  (recip_power_exp)
  );

  // ===========================================================================
  // Stages 3 to 5: CSI and its weight
  // ===========================================================================
  assign csi_shifted = ((CsiFullW + 1)'(csi_full_q)
                     + ((CsiFullW + 1)'(1) << (CsiShift + int'(noise_exp_i) - 1)))
                     >> (CsiShift + int'(noise_exp_i));

  always_ff @(posedge clk_i) begin
    csi_q <= (csi_shifted > (CsiFullW + 1)'({CsiIntW{1'b1}})) ? {CsiIntW{1'b1}} :
        csi_shifted[CsiIntW-1:0];
    w_full_q <= WFullW'(csi_q) * WFullW'(inv_e(side_q[2].tag.cons));
  end

  assign w_shifted = ((WFullW + 1)'(w_full_q) + ((WFullW + 1)'(1) << (WShift - 1))) >> WShift;
  assign csi_out_shifted = ((CsiIntW + 1)'(csi_q) + ((CsiIntW + 1)'(1) << (CsiOutShift - 1)))
                         >> CsiOutShift;

  always_ff @(posedge clk_i) begin
    csi_out_q[4] <= (csi_out_shifted > (CsiIntW + 1)'({CsiW{1'b1}})) ? {CsiW{1'b1}} :
        csi_out_shifted[CsiW-1:0];
    w_q[5] <= (w_shifted > (WFullW + 1)'({WW{1'b1}})) ? {WW{1'b1}} : w_shifted[WW-1:0];
    for (int i = 5; i <= Stages; i++) begin
      csi_out_q[i] <= csi_out_q[i-1];
    end
    for (int i = 6; i <= Stages; i++) begin
      w_q[i] <= w_q[i-1];
    end
  end

  // ===========================================================================
  // Stage 7: MMSE product and level-grid scale
  // ===========================================================================
  assign k_full = KFullW'(recip_power_mant) * KFullW'(sqrt_e(
      side_q[ProductStage-1].tag.cons
  )) + KFullW'(1 << (KShift - 1));

  always_ff @(posedge clk_i) begin
    y_re_full_q  <= YFullW'(prod_re_q[ProductStage]) * $signed(YFullW'(recip_denom_mant));
    y_im_full_q  <= YFullW'(prod_im_q[ProductStage]) * $signed(YFullW'(recip_denom_mant));
    k_q          <= KW'(k_full >> KShift);
    y_shift_q    <= ShiftW'(recip_denom_exp) + ShiftW'(YShift);
    u_shift_q[7] <= ShiftW'(recip_power_exp) + ShiftW'(UShift);
  end

  // ===========================================================================
  // Stage 8: MMSE point and unbiased product
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    y_re_q[8]    <= round_y(y_re_full_q, y_shift_q);
    y_im_q[8]    <= round_y(y_im_full_q, y_shift_q);
    u_re_full_q  <= UFullW'(prod_re_q[ProductStage+1]) * $signed(UFullW'(k_q));
    u_im_full_q  <= UFullW'(prod_im_q[ProductStage+1]) * $signed(UFullW'(k_q));
    u_shift_q[8] <= u_shift_q[7];
    for (int i = 9; i <= Stages; i++) begin
      y_re_q[i] <= y_re_q[i-1];
      y_im_q[i] <= y_im_q[i-1];
    end
  end

  // ===========================================================================
  // Stage 9: level grid
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    u_re_q[9]  <= round_u(u_re_full_q, u_shift_q[8]);
    u_im_q[9]  <= round_u(u_im_full_q, u_shift_q[8]);
    u_re_q[10] <= u_re_q[9];
    u_im_q[10] <= u_im_q[9];
  end

  // ===========================================================================
  // Stage 10: hard decision
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    level_re_q <= decide(u_re_q[9], dim_bits(side_q[8].tag.cons));
    level_im_q <= (side_q[8].tag.cons == CONST_BPSK) ? '0 : decide(
        u_im_q[9], dim_bits(side_q[8].tag.cons)
    );
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign out_valid_o     = valid_q[Stages-1];
  assign out_cell_o.tag  = side_q[Stages-1].tag;
  assign out_cell_o.y_re = y_re_q[Stages];
  assign out_cell_o.y_im = y_im_q[Stages];
  assign out_cell_o.u_re = u_re_q[Stages];
  assign out_cell_o.u_im = u_im_q[Stages];
  assign out_cell_o.w    = w_q[Stages];
  assign out_cell_o.csi  = csi_out_q[Stages];
  assign out_level_re_o  = level_re_q;
  assign out_level_im_o  = level_im_q;
  assign out_re_o        = side_q[Stages-1].re;
  assign out_im_o        = side_q[Stages-1].im;
  assign out_h_re_o      = side_q[Stages-1].h_re;
  assign out_h_im_o      = side_q[Stages-1].h_im;

  `ZB_ASSERT(mmse_recip_aligned, recip_denom_valid == valid_q[ProductStage-1])
  `ZB_ASSERT(mmse_recip_pair, recip_denom_valid == recip_power_valid)
  `ZB_ASSERT_KNOWN(mmse_valid_known, out_valid_o)

endmodule
