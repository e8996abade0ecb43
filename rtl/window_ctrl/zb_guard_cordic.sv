// =============================================================================
// zb_guard_cordic.sv : folded vectoring CORDIC of the guard correlator
// =============================================================================

module zb_guard_cordic
  import zb_pkg::*;
#(
    parameter  int W    = 46,
    localparam int IntW = W + 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     feed_valid_i,
    input  logic signed [     W-1:0] feed_re_i,
    input  logic signed [     W-1:0] feed_im_i,
    output logic                     valid_o,
    output logic        [       W:0] mag_o,
    output logic        [PhaseW-1:0] phase_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Micro-rotations
  // ===========================================================================
  // The steps of zb_cordic_vec on one register set, three micro-rotations a
  // clock. The input is folded in the first clock and the result is valid
  // Passes + 1 clocks after it.
  localparam int Iter = 12;
  localparam int Fold = 3;
  localparam int Passes = Iter / Fold;
  localparam logic [PhaseW-1:0] AtanTable[Iter] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5
  };

  // Each micro-rotation adds through a Han-Carlson prefix adder. The generic
  // mapping builds Brent-Kung carry trees, and three of those in a row miss
  // the clock in the flat top.
  function automatic logic signed [IntW-1:0] prefix_add(
      input logic [IntW-1:0] a, input logic [IntW-1:0] b, input logic subtract);
    logic [IntW-1:0] addend;
    logic [IntW-1:0] propagate;
    logic [IntW-1:0] group_generate;
    logic [IntW-1:0] group_propagate;
    addend = subtract ? ~b : b;
    propagate = a ^ addend;
    group_generate = a & addend;
    group_propagate = propagate;
    group_generate[0] = group_generate[0] | (propagate[0] & subtract);

    // odd bits by Kogge-Stone
    for (int span = 1; span < IntW; span = span * 2) begin
      for (int i = IntW - 1; i >= span; i--) begin
        if (i % 2 == 1) begin
          group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
          group_propagate[i] = group_propagate[i] & group_propagate[i-span];
        end
      end
    end

    // even bits from their odd neighbour
    for (int i = IntW - 2; i >= 2; i -= 2) begin
      group_generate[i] = group_generate[i] | (group_propagate[i] & group_generate[i-1]);
    end

    return signed'(propagate ^ {group_generate[IntW-2:0], subtract});
  endfunction

  logic                     busy_q;
  logic                     valid_q;
  logic        [       1:0] pass_q;
  logic signed [  IntW-1:0] x_q;
  logic signed [  IntW-1:0] y_q;
  logic        [PhaseW-1:0] z_q;
  logic signed [  IntW-1:0] pass_x;
  logic signed [  IntW-1:0] pass_y;
  logic        [PhaseW-1:0] pass_z;

  // micro-rotations Fold p to Fold p + Fold - 1 of pass p
  always_comb begin
    logic signed [  IntW-1:0] x;
    logic signed [  IntW-1:0] y;
    logic signed [  IntW-1:0] x_shift;
    logic signed [  IntW-1:0] y_shift;
    logic        [PhaseW-1:0] atan;
    x = x_q;
    y = y_q;
    pass_z = z_q;
    for (int k = 0; k < Fold; k++) begin
      x_shift = '0;
      y_shift = '0;
      atan = '0;
      for (int p = 0; p < Passes; p++) begin
        if (pass_q == 2'(p)) begin
          x_shift = x >>> (Fold * p + k);
          y_shift = y >>> (Fold * p + k);
          atan = AtanTable[Fold*p+k];
        end
      end
      if (y > 0) begin
        x = prefix_add(x, y_shift, 1'b0);
        y = prefix_add(y, x_shift, 1'b1);
        pass_z = pass_z + atan;
      end else begin
        x = prefix_add(x, y_shift, 1'b1);
        y = prefix_add(y, x_shift, 1'b0);
        pass_z = pass_z - atan;
      end
    end
    pass_x = x;
    pass_y = y;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      valid_q <= 1'b0;
      pass_q  <= '0;
    end else begin
      valid_q <= busy_q && (pass_q == 2'(Passes - 1));
      if (feed_valid_i) begin
        busy_q <= 1'b1;
        pass_q <= '0;
      end else if (busy_q) begin
        pass_q <= pass_q + 1'b1;
        if (pass_q == 2'(Passes - 1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // fold into the right half-plane, then rotate
  always_ff @(posedge clk_i) begin
    if (feed_valid_i) begin
      if (feed_re_i < 0) begin
        x_q <= -IntW'(feed_re_i);
        y_q <= -IntW'(feed_im_i);
        z_q <= PhaseW'(1) << (PhaseW - 1);
      end else begin
        x_q <= IntW'(feed_re_i);
        y_q <= IntW'(feed_im_i);
        z_q <= '0;
      end
    end else if (busy_q) begin
      x_q <= pass_x;
      y_q <= pass_y;
      z_q <= pass_z;
    end
  end

  assign valid_o = valid_q;
  assign mag_o   = x_q[W:0];
  assign phase_o = z_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(cordic_feed_busy, feed_valid_i && busy_q)
  `ZB_ASSERT_KNOWN(cordic_valid_known, valid_o)

endmodule
