// =============================================================================
// zb_eq_mmse.sv : MMSE and unbiased points, CSI, hard decision
// =============================================================================

module zb_eq_mmse
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [     StepW-1:0] step_i,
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
    input  logic signed [        HW-1:0] in_h2_re_i,
    input  logic signed [        HW-1:0] in_h2_im_i,
    input  zb_eq_tag_t                   in_tag_i,
    // shared reciprocal
    output logic                         recip_valid_o,
    output logic        [  RecipInW-1:0] recip_value_o,
    input  logic                         recip_valid_i,
    input  logic        [RecipMantW-1:0] recip_mant_i,
    input  logic        [ RecipExpW-1:0] recip_exp_i,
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
  localparam int SumW = ProdW + 2;  // pair sums before saturation

  typedef struct packed {
    zb_eq_tag_t             tag;
    logic signed [RotW-1:0] re;
    logic signed [RotW-1:0] im;
    logic signed [HW-1:0]   h_re;
    logic signed [HW-1:0]   h_im;
  } side_t;

  logic tick;

  assign tick = (step_i == StepLast);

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
  // Shared multipliers
  // ===========================================================================
  // Each multiplier serves one step of several windows, and no two uses share
  // a step, so cells one window apart never meet on a multiplier.
  //   cross    window 1: conj(H1) r' in steps 0 and 1, then H2 conj(r') in
  //            steps 2 and 3 (Large) or |H|^2 in step 2 (Small)
  //   scale    window 1 step 3, window 2 step 1, window 3 step 2: CSI, weight, K
  //   point    window 3 steps 0, 1 and 3, window 4 step 2: y and u
  logic signed [   ProdW-1:0] cross_a_left;
  logic signed [   ProdW-1:0] cross_a_right;
  logic signed [   ProdW-1:0] cross_b_left;
  logic signed [   ProdW-1:0] cross_b_right;
  logic signed [   ProdW-1:0] cross_a;
  logic signed [   ProdW-1:0] cross_b;
  logic        [  PowerW-1:0] scale_left;
  logic        [   InvEW-1:0] scale_right;
  logic        [CsiFullW-1:0] scale;
  logic signed [   ProdW-1:0] point_left;
  logic        [      KW-1:0] point_right;
  logic signed [  UFullW-1:0] point;

  assign cross_a = cross_a_left * cross_a_right;
  assign cross_b = cross_b_left * cross_b_right;
  assign scale   = CsiFullW'(scale_left) * CsiFullW'(scale_right);
  assign point   = UFullW'(point_left) * $signed(UFullW'(point_right));

  // ===========================================================================
  // Window 1: conj(H) r', |H|^2, denominator and CSI product
  // ===========================================================================
  // The Large build forms H2 conj(r') on the cross multipliers in steps 2
  // and 3 and the squares on a squarer of their own. A MISO cell squares H2
  // first, because its partner's gain must be ready for the CSI product in
  // step 3.
  logic signed [ ProdW-1:0] cross_a_first_q;
  logic signed [ ProdW-1:0] cross_b_first_q;
  logic signed [ ProdW-1:0] prod_re_early_q;
  logic signed [ ProdW-1:0] prod_im_early_q;
  logic        [PowerW-1:0] power_early_q;
  logic        [  PowerW:0] denom_sum;
  logic        [  PowerW:0] denom_noise;

  // cell handed to window 2
  logic                     load_valid;
  zb_eq_tag_t               load_tag;
  logic signed [  SumW-1:0] load_prod_re;
  logic signed [  SumW-1:0] load_prod_im;
  logic        [PowerW-1:0] load_power;
  logic        [PowerW-1:0] csi_power;

  function automatic logic [PowerW-1:0] sat_power(input logic [PowerW+1:0] value);
    return (value > (PowerW + 2)'({PowerW{1'b1}})) ? {PowerW{1'b1}} : value[PowerW-1:0];
  endfunction

  always_comb begin
    case (step_i)
      2'd0: begin
        cross_a_left  = ProdW'(in_h_re_i);
        cross_a_right = ProdW'(in_re_i);
        cross_b_left  = ProdW'(in_h_re_i);
        cross_b_right = ProdW'(in_im_i);
      end
      2'd1: begin
        cross_a_left  = ProdW'(in_h_im_i);
        cross_a_right = ProdW'(in_im_i);
        cross_b_left  = ProdW'(in_h_im_i);
        cross_b_right = ProdW'(in_re_i);
      end
      2'd2: begin
        cross_a_left  = ProdW'(BuildLarge ? in_h2_re_i : in_h_re_i);
        cross_a_right = ProdW'(BuildLarge ? in_re_i : ProdW'(in_h_re_i));
        cross_b_left  = ProdW'(BuildLarge ? in_h2_im_i : in_h_im_i);
        cross_b_right = ProdW'(BuildLarge ? in_re_i : ProdW'(in_h_im_i));
      end
      default: begin
        cross_a_left  = ProdW'(in_h2_im_i);
        cross_a_right = ProdW'(in_im_i);
        cross_b_left  = ProdW'(in_h2_re_i);
        cross_b_right = ProdW'(in_im_i);
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    case (step_i)
      2'd0: begin
        cross_a_first_q <= cross_a;
        cross_b_first_q <= cross_b;
      end
      2'd1: begin
        prod_re_early_q <= cross_a_first_q + cross_a;
        prod_im_early_q <= cross_b_first_q - cross_b;
      end
      default: ;
    endcase
  end

  // Zero-forcing point while s2 is still the register default, because that value
  // does not follow the signal level and would shrink the point.
  assign denom_noise = load_tag.csi_default ? '0 : (PowerW + 1)'(noise_var_i);
  assign denom_sum   = (PowerW + 1)'(load_power) + denom_noise;

  if (BuildLarge) begin : g_miso
    typedef struct packed {
      zb_eq_tag_t              tag;
      logic signed [ProdW-1:0] prod_re;  // conj(H1) r'
      logic signed [ProdW-1:0] prod_im;
      logic signed [ProdW-1:0] x_re;     // H2 conj(r')
      logic signed [ProdW-1:0] x_im;
      logic [PowerW-1:0]       power1;   // |H1|^2
      logic [PowerW-1:0]       power2;   // |H2|^2
    } first_t;

    typedef struct packed {
      zb_eq_tag_t             tag;
      logic signed [SumW-1:0] prod_re;
      logic signed [SumW-1:0] prod_im;
      logic [PowerW-1:0]      power;
    } second_t;

    logic signed [    HW-1:0] square_in;
    logic        [PowerW-1:0] square;
    logic        [PowerW-1:0] square_first_q;
    logic        [  PowerW:0] square_second_q;
    logic        [PowerW-1:0] power_last;
    logic        [PowerW-1:0] power_pair_q;
    logic signed [    SumW:0] sum_re_q;
    logic signed [    SumW:0] sum_im_q;
    logic signed [  SumW-1:0] sum_re;
    logic signed [  SumW-1:0] sum_im;
    logic                     h2_first;
    logic                     take_first;
    logic                     take_second;
    logic                     flush;
    logic                     first_valid_q;
    first_t                   first_q;
    logic                     second_valid_q;
    second_t                  second_q;

    // half an array: each magnitude bit adds only the bits below it
    function automatic logic [PowerW-1:0] square_of(input logic signed [HW-1:0] value);
      logic [    HW-1:0] magnitude;
      logic [PowerW-1:0] result;
      magnitude = value[HW-1] ? $unsigned(-value) : $unsigned(value);
      result = '0;
      for (int i = 0; i < HW; i++) begin
        result[2*i] = magnitude[i];
      end
      for (int i = 1; i < HW; i++) begin
        result = result + ((PowerW'(magnitude & HW'((1 << i) - 1)) << (i + 1))
                         & {PowerW{magnitude[i]}});
      end
      return result;
    endfunction

    assign h2_first    = in_tag_i.pair_first || in_tag_i.pair_second;
    assign take_first  = in_valid_i && in_tag_i.pair_first;
    assign take_second = in_valid_i && in_tag_i.pair_second;
    assign flush       = in_valid_i && first_valid_q && !in_tag_i.pair_second;

    // squares
    always_comb begin
      case (step_i)
        2'd0: square_in = h2_first ? in_h2_re_i : in_h_re_i;
        2'd1: square_in = h2_first ? in_h2_im_i : in_h_im_i;
        2'd2: square_in = h2_first ? in_h_re_i : in_h2_re_i;
        default: square_in = h2_first ? in_h_im_i : in_h2_im_i;
      endcase
    end

    assign square = square_of(square_in);
    assign power_last = sat_power((PowerW + 2)'(square_second_q) + (PowerW + 2)'(square));

    // partner sums: the first cell's product plus this cell's H2 conj(r')
    assign sum_re = SumW'(sum_re_q + (SumW + 1)'(cross_a));
    assign sum_im = SumW'(sum_im_q - (SumW + 1)'(cross_b));

    always_ff @(posedge clk_i) begin
      case (step_i)
        2'd0: begin
          square_first_q <= square;
        end
        2'd1: begin
          power_early_q <= square_first_q + square;
        end
        2'd2: begin
          square_second_q <= (PowerW + 1)'(square)
                           + (take_second ? (PowerW + 1)'(first_q.power2) : '0);
          power_pair_q <= sat_power((PowerW + 2)'(first_q.power1) + (PowerW + 2)'(power_early_q));
          sum_re_q <= (take_second ? (SumW + 1)'(first_q.prod_re) : '0) + (SumW + 1)'(cross_a);
          sum_im_q <= (take_second ? (SumW + 1)'(first_q.prod_im) : '0) + (SumW + 1)'(cross_b);
        end
        default: ;
      endcase
    end

    // pair registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_valid_q  <= 1'b0;
        second_valid_q <= 1'b0;
      end else if (tick) begin
        if (take_first) begin
          first_valid_q <= 1'b1;
        end else if (take_second || flush) begin
          first_valid_q <= 1'b0;
        end
        second_valid_q <= take_second || flush;
      end
    end

    always_ff @(posedge clk_i) begin
      if (tick && take_first) begin
        first_q <= '{
            tag: in_tag_i,
            prod_re: prod_re_early_q,
            prod_im: prod_im_early_q,
            x_re: ProdW'(sum_re),
            x_im: ProdW'(sum_im),
            power1: power_last,
            power2: power_early_q
        };
      end
      if (tick && take_second) begin
        second_q <= '{
            tag: in_tag_i,
            prod_re: SumW'(prod_re_early_q) - SumW'(first_q.x_re),
            prod_im: SumW'(prod_im_early_q) - SumW'(first_q.x_im),
            power: power_last
        };
      end else if (tick && flush) begin
        second_q <= '{
            tag: in_tag_i,
            prod_re: SumW'(prod_re_early_q),
            prod_im: SumW'(prod_im_early_q),
            power: power_early_q
        };
      end
    end

    // hand-over order: held second cell, completed pair, flushed half pair
    always_comb begin
      load_valid   = in_valid_i && !take_first;
      load_tag     = in_tag_i;
      load_prod_re = SumW'(prod_re_early_q);
      load_prod_im = SumW'(prod_im_early_q);
      load_power   = power_early_q;
      if (second_valid_q) begin
        load_valid   = 1'b1;
        load_tag     = second_q.tag;
        load_prod_re = second_q.prod_re;
        load_prod_im = second_q.prod_im;
        load_power   = second_q.power;
      end else if (take_second) begin
        load_tag     = first_q.tag;
        load_prod_re = sum_re;
        load_prod_im = sum_im;
        load_power   = power_pair_q;
      end else if (flush) begin
        load_tag        = first_q.tag;
        load_tag.erased = 1'b1;
        load_prod_re    = '0;
        load_prod_im    = '0;
        load_power      = '0;
      end
    end

    assign csi_power = load_power;

    `ZB_ASSERT_NEVER(mmse_second_meets_cell, tick && second_valid_q && in_valid_i && !take_first)
    `ZB_ASSERT_NEVER(mmse_second_without_first,
                     in_valid_i && in_tag_i.pair_second && !first_valid_q)
    `ZB_ASSERT_NEVER(mmse_first_twice, in_valid_i && in_tag_i.pair_first && first_valid_q)
    `ZB_COVER(mmse_pair_flush, tick && flush)
    `ZB_COVER(mmse_pair_done, tick && take_second)
  end else begin : g_siso
    always_ff @(posedge clk_i) begin
      if (step_i == 2'd2) begin
        power_early_q <= PowerW'(cross_a + cross_b);
      end
    end

    assign load_valid   = in_valid_i;
    assign load_tag     = in_tag_i;
    assign load_prod_re = SumW'(prod_re_early_q);
    assign load_prod_im = SumW'(prod_im_early_q);
    assign load_power   = power_early_q;
    assign csi_power    = power_early_q;
  end

  // ===========================================================================
  // Window 2: reciprocals issued, CSI and its weight
  // ===========================================================================
  logic                         w2_valid_q;
  side_t                        w2_side_q;
  logic signed [      SumW-1:0] w2_prod_re_q;
  logic signed [      SumW-1:0] w2_prod_im_q;
  logic        [    PowerW-1:0] w2_power_q;
  logic        [    PowerW-1:0] w2_denom_q;
  logic        [  CsiFullW-1:0] w2_csi_full_q;
  logic        [    CsiFullW:0] csi_shifted;
  logic        [   CsiIntW-1:0] csi_early_q;
  logic        [    WFullW-1:0] w_full_early_q;
  logic        [RecipMantW-1:0] recip_mant;
  logic        [ RecipExpW-1:0] recip_exp;

  localparam logic signed [SumW-1:0] ProdMax = (SumW'(1) <<< (ProdW - 1)) - SumW'(1);
  localparam logic signed [SumW-1:0] ProdMin = -(SumW'(1) <<< (ProdW - 1));

  function automatic logic signed [ProdW-1:0] sat_prod(input logic signed [SumW-1:0] value);
    if (value > ProdMax) begin
      return ProdMax[ProdW-1:0];
    end else if (value < ProdMin) begin
      return ProdMin[ProdW-1:0];
    end
    return value[ProdW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_valid_q <= 1'b0;
    end else if (tick) begin
      w2_valid_q <= load_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      w2_side_q <= '{tag: load_tag, re: in_re_i, im: in_im_i, h_re: in_h_re_i, h_im: in_h_im_i};
      w2_prod_re_q  <= load_prod_re;
      w2_prod_im_q  <= load_prod_im;
      w2_power_q    <= load_power;
      w2_denom_q    <= denom_sum[PowerW] ? {PowerW{1'b1}} : denom_sum[PowerW-1:0];
      w2_csi_full_q <= scale;
    end
  end

  // one reciprocal unit takes 1/(|H|^2 + s2) at step 0 and 1/|H|^2 at step 1
  assign recip_valid_o = w2_valid_q && (step_i == 2'd0 || step_i == 2'd1);
  assign recip_value_o = (step_i == 2'd0) ? w2_denom_q : w2_power_q;
  assign recip_mant = recip_mant_i;
  assign recip_exp = recip_exp_i;


  assign csi_shifted = ((CsiFullW + 1)'(w2_csi_full_q)
                     + ((CsiFullW + 1)'(1) << (CsiShift + int'(noise_exp_i) - 1)))
                     >> (CsiShift + int'(noise_exp_i));

  always_ff @(posedge clk_i) begin
    if (step_i == 2'd0) begin
      csi_early_q <= (csi_shifted > (CsiFullW + 1)'({CsiIntW{1'b1}})) ? {CsiIntW{1'b1}} :
          csi_shifted[CsiIntW-1:0];
    end
    if (step_i == 2'd1) begin
      w_full_early_q <= WFullW'(scale);
    end
  end

  // ===========================================================================
  // Window 3: MMSE point, level-grid scale, unbiased product (real part)
  // ===========================================================================
  logic                         w3_valid_q;
  side_t                        w3_side_q;
  logic signed [     ProdW-1:0] w3_prod_re_q;
  logic signed [     ProdW-1:0] w3_prod_im_q;
  logic        [        WW-1:0] w3_w_q;
  logic        [      CsiW-1:0] w3_csi_q;
  logic        [      WFullW:0] w_shifted;
  logic        [     CsiIntW:0] csi_out_shifted;
  logic        [RecipMantW-1:0] denom_mant_q;
  logic        [RecipMantW-1:0] power_mant_q;
  logic        [    ShiftW-1:0] y_shift_q;
  logic        [    ShiftW-1:0] u_shift_early_q;
  logic signed [    YFullW-1:0] y_full_q;
  logic signed [        YW-1:0] y_re_early_q;
  logic signed [        YW-1:0] y_im_early_q;
  logic        [        KW-1:0] k_early_q;
  logic        [    KFullW-1:0] k_full;

  assign w_shifted = ((WFullW + 1)'(w_full_early_q) + ((WFullW + 1)'(1) << (WShift - 1))) >> WShift;
  assign csi_out_shifted = ((CsiIntW + 1)'(csi_early_q) + ((CsiIntW + 1)'(1) << (CsiOutShift - 1)))
                         >> CsiOutShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w3_valid_q <= 1'b0;
    end else if (tick) begin
      w3_valid_q <= w2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      w3_side_q <= w2_side_q;
      w3_prod_re_q <= sat_prod(w2_prod_re_q);
      w3_prod_im_q <= sat_prod(w2_prod_im_q);
      w3_w_q <= (w_shifted > (WFullW + 1)'({WW{1'b1}})) ? {WW{1'b1}} : w_shifted[WW-1:0];
      w3_csi_q     <= (csi_out_shifted > (CsiIntW + 1)'({CsiW{1'b1}})) ? {CsiW{1'b1}} :
          csi_out_shifted[CsiW-1:0];
    end
  end

  assign k_full = KFullW'(scale) + KFullW'(1 << (KShift - 1));

  always_ff @(posedge clk_i) begin
    case (step_i)
      2'd0: begin
        denom_mant_q <= recip_mant;
        y_shift_q    <= ShiftW'(recip_exp) + ShiftW'(YShift);
        y_full_q     <= YFullW'(point);
      end
      2'd1: begin
        power_mant_q    <= recip_mant;
        u_shift_early_q <= ShiftW'(recip_exp) + ShiftW'(UShift);
        y_re_early_q    <= round_y(y_full_q, y_shift_q);
        y_full_q        <= YFullW'(point);
      end
      2'd2: begin
        y_im_early_q <= round_y(y_full_q, y_shift_q);
        k_early_q    <= KW'(k_full >> KShift);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Window 4: level grid
  // ===========================================================================
  logic                     w4_valid_q;
  side_t                    w4_side_q;
  logic signed [ ProdW-1:0] w4_prod_im_q;
  logic        [    WW-1:0] w4_w_q;
  logic        [  CsiW-1:0] w4_csi_q;
  logic signed [    YW-1:0] w4_y_re_q;
  logic signed [    YW-1:0] w4_y_im_q;
  logic        [    KW-1:0] w4_k_q;
  logic        [ShiftW-1:0] w4_u_shift_q;
  logic signed [UFullW-1:0] w4_u_re_full_q;
  logic signed [    UW-1:0] u_re_early_q;
  logic signed [LevelW-1:0] level_re_early_q;
  logic signed [UFullW-1:0] u_im_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w4_valid_q <= 1'b0;
    end else if (tick) begin
      w4_valid_q <= w3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      w4_side_q      <= w3_side_q;
      w4_prod_im_q   <= w3_prod_im_q;
      w4_w_q         <= w3_w_q;
      w4_csi_q       <= w3_csi_q;
      w4_y_re_q      <= y_re_early_q;
      w4_y_im_q      <= y_im_early_q;
      w4_k_q         <= k_early_q;
      w4_u_shift_q   <= u_shift_early_q;
      w4_u_re_full_q <= point;
    end
  end

  always_ff @(posedge clk_i) begin
    case (step_i)
      2'd0: u_re_early_q <= round_u(w4_u_re_full_q, w4_u_shift_q);
      2'd1: level_re_early_q <= decide(u_re_early_q, dim_bits(w4_side_q.tag.cons));
      2'd2: u_im_full_q <= point;
      default: ;
    endcase
  end

  // ===========================================================================
  // Scale and point multiplier operands
  // ===========================================================================
  always_comb begin
    case (step_i)
      2'd1: begin
        scale_left  = PowerW'(csi_early_q);
        scale_right = inv_e(w2_side_q.tag.cons);
      end
      2'd2: begin
        scale_left  = PowerW'(power_mant_q);
        scale_right = InvEW'(sqrt_e(w3_side_q.tag.cons));
      end
      default: begin
        scale_left  = csi_power;
        scale_right = InvEW'(noise_mant_i);
      end
    endcase
  end

  always_comb begin
    case (step_i)
      2'd0: begin
        point_left  = w3_prod_re_q;
        point_right = KW'(recip_mant);
      end
      2'd1: begin
        point_left  = w3_prod_im_q;
        point_right = KW'(denom_mant_q);
      end
      2'd2: begin
        point_left  = w4_prod_im_q;
        point_right = w4_k_q;
      end
      default: begin
        point_left  = w3_prod_re_q;
        point_right = k_early_q;
      end
    endcase
  end

  // ===========================================================================
  // Window 5: outputs
  // ===========================================================================
  logic                     out_valid_q;
  side_t                    out_side_q;
  logic        [    WW-1:0] out_w_q;
  logic        [  CsiW-1:0] out_csi_q;
  logic signed [    YW-1:0] out_y_re_q;
  logic signed [    YW-1:0] out_y_im_q;
  logic signed [    UW-1:0] out_u_re_q;
  logic signed [    UW-1:0] out_u_im_q;
  logic signed [LevelW-1:0] out_level_re_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (tick) begin
      out_valid_q <= w4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      out_side_q     <= w4_side_q;
      out_w_q        <= w4_w_q;
      out_csi_q      <= w4_csi_q;
      out_y_re_q     <= w4_y_re_q;
      out_y_im_q     <= w4_y_im_q;
      out_u_re_q     <= u_re_early_q;
      out_u_im_q     <= round_u(u_im_full_q, w4_u_shift_q);
      out_level_re_q <= level_re_early_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_cell_o.tag = out_side_q.tag;
  assign out_cell_o.y_re = out_y_re_q;
  assign out_cell_o.y_im = out_y_im_q;
  assign out_cell_o.u_re = out_u_re_q;
  assign out_cell_o.u_im = out_u_im_q;
  assign out_cell_o.w = out_w_q;
  assign out_cell_o.csi = out_csi_q;
  assign out_level_re_o = out_level_re_q;
  assign out_level_im_o = (out_side_q.tag.cons == CONST_BPSK) ? '0 : decide(
      out_u_im_q, dim_bits(out_side_q.tag.cons)
  );
  assign out_re_o = out_side_q.re;
  assign out_im_o = out_side_q.im;
  assign out_h_re_o = out_side_q.h_re;
  assign out_h_im_o = out_side_q.h_im;

  `ZB_ASSERT(mmse_recip_aligned, recip_valid_i == (w3_valid_q && (step_i inside {2'd0, 2'd1})))
  `ZB_ASSERT(mmse_input_window, $changed(in_valid_i) |-> $past(tick))
  `ZB_ASSERT_KNOWN(mmse_valid_known, out_valid_o)

endmodule
