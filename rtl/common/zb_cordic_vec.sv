// =============================================================================
// zb_cordic_vec.sv : pipelined CORDIC, vectoring mode
// =============================================================================

module zb_cordic_vec #(
    parameter  int Width  = 24,
    parameter  int Iter   = 14,
    localparam int PhaseW = zb_pkg::PhaseW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  logic signed [ Width-1:0] in_re_i,
    input  logic signed [ Width-1:0] in_im_i,
    output logic                     out_valid_o,
    output logic        [   Width:0] out_mag_o,    // magnitude times 1.6468
    output logic        [PhaseW-1:0] out_phase_o   // full turn = 2**PhaseW
);

  `include "zb_assert.svh"

  localparam int IntW = Width + 2;

  // atan(2**-i) in units of 2**-16 turn
  localparam logic [PhaseW-1:0] AtanTable[16] = '{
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
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  logic signed [IntW-1:0] x_q[Iter+1];
  logic signed [IntW-1:0] y_q[Iter+1];
  logic [PhaseW-1:0] z_q[Iter+1];
  logic [Iter:0] valid_q;

  // fold into the right half-plane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_re_i < 0) begin
      x_q[0] <= -IntW'(in_re_i);
      y_q[0] <= -IntW'(in_im_i);
      z_q[0] <= PhaseW'(1) << (PhaseW - 1);
    end else begin
      x_q[0] <= IntW'(in_re_i);
      y_q[0] <= IntW'(in_im_i);
      z_q[0] <= '0;
    end
  end

  // micro-rotations
  for (genvar i = 0; i < Iter; i++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (y_q[i] > 0) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + AtanTable[i];
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - AtanTable[i];
      end
    end
  end

  assign out_valid_o = valid_q[Iter];
  assign out_mag_o   = x_q[Iter][Width:0];
  assign out_phase_o = z_q[Iter];

  `ZB_ASSERT_KNOWN(cordic_vec_valid_known, out_valid_o)

endmodule
