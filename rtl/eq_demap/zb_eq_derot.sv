// =============================================================================
// zb_eq_derot.sv : common phase removal on shared multipliers
// =============================================================================

module zb_eq_derot
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [ StepW-1:0] step_i,
    input  logic                     in_valid_i,
    input  logic signed [   FdW-1:0] in_re_i,
    input  logic signed [   FdW-1:0] in_im_i,
    input  logic        [PhaseW-1:0] in_phase_i,
    input  logic signed [    HW-1:0] in_h_re_i,
    input  logic signed [    HW-1:0] in_h_im_i,
    input  logic signed [    HW-1:0] in_h2_re_i,
    input  logic signed [    HW-1:0] in_h2_im_i,
    input  zb_eq_tag_t               in_tag_i,
    output logic                     out_valid_o,
    output logic signed [  RotW-1:0] out_re_o,
    output logic signed [  RotW-1:0] out_im_o,
    output logic signed [    HW-1:0] out_h_re_o,
    output logic signed [    HW-1:0] out_h_im_o,
    output logic signed [    HW-1:0] out_h2_re_o,
    output logic signed [    HW-1:0] out_h2_im_o,
    output zb_eq_tag_t               out_tag_o
);

  `include "zb_assert.svh"

  localparam int IndexW = 7;  // phase bits per table
  localparam int CoefW = 20;  // unsigned, 19 fractional bits
  localparam int CoefFracW = 19;
  localparam int SCoefW = CoefW + 1;
  localparam int TurnW = FdW + 1;  // cell after the quarter turn
  localparam int MixW = 2 * SCoefW;
  localparam int RotFullW = TurnW + SCoefW + 1;
  localparam int RotShift = CoefFracW - RotFracW;

  // ===========================================================================
  // Tables, cos and sin of 2 pi i / 512 and of 2 pi i / 65536, scaled by 2^19
  // ===========================================================================
  // verilog_format: off
  localparam logic [CoefW-1:0] CoarseCos[2**IndexW] = '{
      20'd524288, 20'd524249, 20'd524130, 20'd523933, 20'd523656, 20'd523301, 20'd522867, 20'd522355,
      20'd521763, 20'd521093, 20'd520345, 20'd519518, 20'd518613, 20'd517630, 20'd516569, 20'd515430,
      20'd514214, 20'd512920, 20'd511549, 20'd510101, 20'd508576, 20'd506974, 20'd505296, 20'd503542,
      20'd501712, 20'd499807, 20'd497826, 20'd495771, 20'd493640, 20'd491436, 20'd489157, 20'd486805,
      20'd484379, 20'd481880, 20'd479309, 20'd476666, 20'd473951, 20'd471164, 20'd468307, 20'd465379,
      20'd462381, 20'd459313, 20'd456176, 20'd452971, 20'd449697, 20'd446355, 20'd442947, 20'd439471,
      20'd435930, 20'd432322, 20'd428650, 20'd424913, 20'd421112, 20'd417248, 20'd413321, 20'd409331,
      20'd405280, 20'd401168, 20'd396996, 20'd392763, 20'd388472, 20'd384122, 20'd379714, 20'd375249,
      20'd370728, 20'd366150, 20'd361518, 20'd356831, 20'd352090, 20'd347297, 20'd342451, 20'd337553,
      20'd332605, 20'd327606, 20'd322559, 20'd317462, 20'd312318, 20'd307127, 20'd301889, 20'd296606,
      20'd291279, 20'd285907, 20'd280493, 20'd275036, 20'd269538, 20'd263999, 20'd258421, 20'd252803,
      20'd247148, 20'd241455, 20'd235726, 20'd229961, 20'd224162, 20'd218329, 20'd212463, 20'd206565,
      20'd200636, 20'd194677, 20'd188689, 20'd182672, 20'd176627, 20'd170556, 20'd164460, 20'd158338,
      20'd152193, 20'd146025, 20'd139834, 20'd133623, 20'd127392, 20'd121141, 20'd114872, 20'd108586,
      20'd102284,  20'd95966,  20'd89633,  20'd83287,  20'd76929,  20'd70559,  20'd64178,  20'd57788,
       20'd51389,  20'd44983,  20'd38569,  20'd32150,  20'd25726,  20'd19298,  20'd12867,   20'd6434
  };
  // verilog_format: on

  // verilog_format: off
  localparam logic [CoefW-1:0] CoarseSin[2**IndexW] = '{
          20'd0,  20'd6434, 20'd12867, 20'd19298, 20'd25726, 20'd32150, 20'd38569, 20'd44983,
       20'd51389,  20'd57788,  20'd64178,  20'd70559,  20'd76929,  20'd83287,  20'd89633,  20'd95966,
      20'd102284, 20'd108586, 20'd114872, 20'd121141, 20'd127392, 20'd133623, 20'd139834, 20'd146025,
      20'd152193, 20'd158338, 20'd164460, 20'd170556, 20'd176627, 20'd182672, 20'd188689, 20'd194677,
      20'd200636, 20'd206565, 20'd212463, 20'd218329, 20'd224162, 20'd229961, 20'd235726, 20'd241455,
      20'd247148, 20'd252803, 20'd258421, 20'd263999, 20'd269538, 20'd275036, 20'd280493, 20'd285907,
      20'd291279, 20'd296606, 20'd301889, 20'd307127, 20'd312318, 20'd317462, 20'd322559, 20'd327606,
      20'd332605, 20'd337553, 20'd342451, 20'd347297, 20'd352090, 20'd356831, 20'd361518, 20'd366150,
      20'd370728, 20'd375249, 20'd379714, 20'd384122, 20'd388472, 20'd392763, 20'd396996, 20'd401168,
      20'd405280, 20'd409331, 20'd413321, 20'd417248, 20'd421112, 20'd424913, 20'd428650, 20'd432322,
      20'd435930, 20'd439471, 20'd442947, 20'd446355, 20'd449697, 20'd452971, 20'd456176, 20'd459313,
      20'd462381, 20'd465379, 20'd468307, 20'd471164, 20'd473951, 20'd476666, 20'd479309, 20'd481880,
      20'd484379, 20'd486805, 20'd489157, 20'd491436, 20'd493640, 20'd495771, 20'd497826, 20'd499807,
      20'd501712, 20'd503542, 20'd505296, 20'd506974, 20'd508576, 20'd510101, 20'd511549, 20'd512920,
      20'd514214, 20'd515430, 20'd516569, 20'd517630, 20'd518613, 20'd519518, 20'd520345, 20'd521093,
      20'd521763, 20'd522355, 20'd522867, 20'd523301, 20'd523656, 20'd523933, 20'd524130, 20'd524249
  };
  // verilog_format: on

  // verilog_format: off
  localparam logic [CoefW-1:0] FineCos[2**IndexW] = '{
      20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288,
      20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524288, 20'd524287,
      20'd524287, 20'd524287, 20'd524287, 20'd524287, 20'd524287, 20'd524287, 20'd524287, 20'd524287,
      20'd524287, 20'd524286, 20'd524286, 20'd524286, 20'd524286, 20'd524286, 20'd524286, 20'd524286,
      20'd524286, 20'd524285, 20'd524285, 20'd524285, 20'd524285, 20'd524285, 20'd524285, 20'd524284,
      20'd524284, 20'd524284, 20'd524284, 20'd524284, 20'd524283, 20'd524283, 20'd524283, 20'd524283,
      20'd524282, 20'd524282, 20'd524282, 20'd524282, 20'd524281, 20'd524281, 20'd524281, 20'd524281,
      20'd524280, 20'd524280, 20'd524280, 20'd524280, 20'd524279, 20'd524279, 20'd524279, 20'd524278,
      20'd524278, 20'd524278, 20'd524278, 20'd524277, 20'd524277, 20'd524277, 20'd524276, 20'd524276,
      20'd524276, 20'd524275, 20'd524275, 20'd524274, 20'd524274, 20'd524274, 20'd524273, 20'd524273,
      20'd524273, 20'd524272, 20'd524272, 20'd524271, 20'd524271, 20'd524271, 20'd524270, 20'd524270,
      20'd524269, 20'd524269, 20'd524268, 20'd524268, 20'd524268, 20'd524267, 20'd524267, 20'd524266,
      20'd524266, 20'd524265, 20'd524265, 20'd524264, 20'd524264, 20'd524263, 20'd524263, 20'd524262,
      20'd524262, 20'd524261, 20'd524261, 20'd524260, 20'd524260, 20'd524259, 20'd524259, 20'd524258,
      20'd524258, 20'd524257, 20'd524257, 20'd524256, 20'd524256, 20'd524255, 20'd524254, 20'd524254,
      20'd524253, 20'd524253, 20'd524252, 20'd524252, 20'd524251, 20'd524250, 20'd524250, 20'd524249
  };
  // verilog_format: on

  // verilog_format: off
  localparam logic [CoefW-1:0] FineSin[2**IndexW] = '{
        20'd0,  20'd50, 20'd101, 20'd151, 20'd201, 20'd251, 20'd302, 20'd352,
       20'd402,  20'd452,  20'd503,  20'd553,  20'd603,  20'd653,  20'd704,  20'd754,
       20'd804,  20'd855,  20'd905,  20'd955, 20'd1005, 20'd1056, 20'd1106, 20'd1156,
      20'd1206, 20'd1257, 20'd1307, 20'd1357, 20'd1407, 20'd1458, 20'd1508, 20'd1558,
      20'd1608, 20'd1659, 20'd1709, 20'd1759, 20'd1810, 20'd1860, 20'd1910, 20'd1960,
      20'd2011, 20'd2061, 20'd2111, 20'd2161, 20'd2212, 20'd2262, 20'd2312, 20'd2362,
      20'd2413, 20'd2463, 20'd2513, 20'd2564, 20'd2614, 20'd2664, 20'd2714, 20'd2765,
      20'd2815, 20'd2865, 20'd2915, 20'd2966, 20'd3016, 20'd3066, 20'd3116, 20'd3167,
      20'd3217, 20'd3267, 20'd3317, 20'd3368, 20'd3418, 20'd3468, 20'd3519, 20'd3569,
      20'd3619, 20'd3669, 20'd3720, 20'd3770, 20'd3820, 20'd3870, 20'd3921, 20'd3971,
      20'd4021, 20'd4071, 20'd4122, 20'd4172, 20'd4222, 20'd4273, 20'd4323, 20'd4373,
      20'd4423, 20'd4474, 20'd4524, 20'd4574, 20'd4624, 20'd4675, 20'd4725, 20'd4775,
      20'd4825, 20'd4876, 20'd4926, 20'd4976, 20'd5026, 20'd5077, 20'd5127, 20'd5177,
      20'd5228, 20'd5278, 20'd5328, 20'd5378, 20'd5429, 20'd5479, 20'd5529, 20'd5579,
      20'd5630, 20'd5680, 20'd5730, 20'd5780, 20'd5831, 20'd5881, 20'd5931, 20'd5981,
      20'd6032, 20'd6082, 20'd6132, 20'd6183, 20'd6233, 20'd6283, 20'd6333, 20'd6384
  };
  // verilog_format: on

  typedef struct packed {
    logic signed [HW-1:0] h_re;
    logic signed [HW-1:0] h_im;
    logic signed [HW-1:0] h2_re;
    logic signed [HW-1:0] h2_im;
    zb_eq_tag_t           tag;
  } side_t;

  logic tick;

  assign tick = (step_i == StepLast);

  // ===========================================================================
  // Window 1: quarter turns and angle sum
  // ===========================================================================
  // One multiplier forms the four products of the angle sum, one per step:
  // cos(a) cos(b), sin(a) sin(b), sin(a) cos(b) and cos(a) sin(b).
  logic        [ CoefW-1:0] coarse_cos;
  logic        [ CoefW-1:0] coarse_sin;
  logic        [ CoefW-1:0] fine_cos;
  logic        [ CoefW-1:0] fine_sin;
  logic        [ CoefW-1:0] mix_left;
  logic        [ CoefW-1:0] mix_right;
  logic        [  MixW-1:0] mix_product;
  logic        [  MixW-1:0] mix_first_q;
  logic        [  MixW-1:0] mix_cos;
  logic        [  MixW-1:0] mix_sin;
  logic signed [SCoefW-1:0] cos_early_q;
  logic signed [ TurnW-1:0] turn_re;
  logic signed [ TurnW-1:0] turn_im;

  assign coarse_cos = CoarseCos[in_phase_i[2*IndexW-1-:IndexW]];
  assign coarse_sin = CoarseSin[in_phase_i[2*IndexW-1-:IndexW]];
  assign fine_cos   = FineCos[in_phase_i[IndexW-1:0]];
  assign fine_sin   = FineSin[in_phase_i[IndexW-1:0]];

  always_comb begin
    case (step_i)
      2'd0: begin
        mix_left  = coarse_cos;
        mix_right = fine_cos;
      end
      2'd1: begin
        mix_left  = coarse_sin;
        mix_right = fine_sin;
      end
      2'd2: begin
        mix_left  = coarse_sin;
        mix_right = fine_cos;
      end
      default: begin
        mix_left  = coarse_cos;
        mix_right = fine_sin;
      end
    endcase
  end

  assign mix_product = MixW'(mix_left) * MixW'(mix_right);
  assign mix_cos = mix_first_q - mix_product + MixW'(1 << (CoefFracW - 1));
  assign mix_sin = mix_first_q + mix_product + MixW'(1 << (CoefFracW - 1));

  // Removing a quarter turn multiplies by -j, so (re, im) becomes (im, -re).
  always_comb begin
    case (in_phase_i[PhaseW-1-:2])
      2'd0: begin
        turn_re = TurnW'(in_re_i);
        turn_im = TurnW'(in_im_i);
      end
      2'd1: begin
        turn_re = TurnW'(in_im_i);
        turn_im = -TurnW'(in_re_i);
      end
      2'd2: begin
        turn_re = -TurnW'(in_re_i);
        turn_im = -TurnW'(in_im_i);
      end
      default: begin
        turn_re = -TurnW'(in_im_i);
        turn_im = TurnW'(in_re_i);
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (step_i == 2'd0 || step_i == 2'd2) begin
      mix_first_q <= mix_product;
    end
    if (step_i == 2'd1) begin
      cos_early_q <= SCoefW'(mix_cos >> CoefFracW);
    end
  end

  // ===========================================================================
  // Window 2: rotation by minus the remaining angle
  // ===========================================================================
  logic                       rot_valid_q;
  side_t                      rot_side_q;
  logic signed [   TurnW-1:0] rot_turn_re_q;
  logic signed [   TurnW-1:0] rot_turn_im_q;
  logic signed [  SCoefW-1:0] cos_q;
  logic signed [  SCoefW-1:0] sin_q;
  logic signed [   TurnW-1:0] rot_left;
  logic signed [  SCoefW-1:0] rot_right;
  logic signed [RotFullW-1:0] rot_product;
  logic signed [RotFullW-1:0] rot_first_q;
  logic signed [RotFullW-1:0] rot_re;
  logic signed [RotFullW-1:0] rot_im;
  logic signed [    RotW-1:0] re_early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_valid_q <= 1'b0;
    end else if (tick) begin
      rot_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      rot_side_q    <= '{
          h_re: in_h_re_i,
          h_im: in_h_im_i,
          h2_re: in_h2_re_i,
          h2_im: in_h2_im_i,
          tag: in_tag_i
      };
      rot_turn_re_q <= turn_re;
      rot_turn_im_q <= turn_im;
      cos_q         <= cos_early_q;
      sin_q         <= SCoefW'(mix_sin >> CoefFracW);
    end
  end

  always_comb begin
    case (step_i)
      2'd0: begin
        rot_left  = rot_turn_re_q;
        rot_right = cos_q;
      end
      2'd1: begin
        rot_left  = rot_turn_im_q;
        rot_right = sin_q;
      end
      2'd2: begin
        rot_left  = rot_turn_im_q;
        rot_right = cos_q;
      end
      default: begin
        rot_left  = rot_turn_re_q;
        rot_right = sin_q;
      end
    endcase
  end

  assign rot_product = RotFullW'(rot_left) * RotFullW'(rot_right);
  assign rot_re = rot_first_q + rot_product + RotFullW'(1 << (RotShift - 1));
  assign rot_im = rot_first_q - rot_product + RotFullW'(1 << (RotShift - 1));

  always_ff @(posedge clk_i) begin
    if (step_i == 2'd0 || step_i == 2'd2) begin
      rot_first_q <= rot_product;
    end
    if (step_i == 2'd1) begin
      re_early_q <= RotW'(rot_re >>> RotShift);
    end
  end

  // ===========================================================================
  // Window 3: output
  // ===========================================================================
  logic                   out_valid_q;
  side_t                  out_side_q;
  logic signed [RotW-1:0] out_re_q;
  logic signed [RotW-1:0] out_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (tick) begin
      out_valid_q <= rot_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      out_side_q <= rot_side_q;
      out_re_q   <= re_early_q;
      out_im_q   <= RotW'(rot_im >>> RotShift);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_re_o    = out_re_q;
  assign out_im_o    = out_im_q;
  assign out_h_re_o  = out_side_q.h_re;
  assign out_h_im_o  = out_side_q.h_im;
  assign out_h2_re_o = out_side_q.h2_re;
  assign out_h2_im_o = out_side_q.h2_im;
  assign out_tag_o   = out_side_q.tag;

  `ZB_ASSERT_KNOWN(derot_valid_known, out_valid_o)
  `ZB_ASSERT(derot_input_window, $changed(in_valid_i) |-> $past(tick))

endmodule
