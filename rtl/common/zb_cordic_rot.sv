// =============================================================================
// zb_cordic_rot.sv : pipelined CORDIC, rotation mode, gain removed
// =============================================================================

module zb_cordic_rot #(
    parameter  int Width  = 16,
    parameter  int Iter   = 14,
    parameter  int Guard  = 4,
    localparam int PhaseW = zb_pkg::PhaseW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  logic signed [ Width-1:0] in_re_i,
    input  logic signed [ Width-1:0] in_im_i,
    input  logic        [PhaseW-1:0] in_phase_i,   // rotate by +phase
    output logic                     out_valid_o,
    output logic signed [ Width-1:0] out_re_o,
    output logic signed [ Width-1:0] out_im_o
);

  `include "zb_assert.svh"

  localparam int IntW = Width + 3 + Guard;
  localparam int GainW = 16;
  // 1/1.6468 in Q1.15
  localparam logic signed [GainW-1:0] InvGain = 16'sd19898;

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
  logic [Iter+1:0] valid_q;
  logic signed [IntW+GainW-1:0] re_scaled;
  logic signed [IntW+GainW-1:0] im_scaled;
  logic signed [Width-1:0] re_q;
  logic signed [Width-1:0] im_q;

  // Guard bits below the input LSB keep the truncation of the shifted terms
  // from piling up over the iterations.

  // quadrant fold: rotations beyond +-90 degrees start from the negated input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_phase_i[PhaseW-1] != in_phase_i[PhaseW-2]) begin
      x_q[0] <= -(IntW'(in_re_i) <<< Guard);
      y_q[0] <= -(IntW'(in_im_i) <<< Guard);
      z_q[0] <= in_phase_i + (PhaseW'(1) << (PhaseW - 1));
    end else begin
      x_q[0] <= IntW'(in_re_i) <<< Guard;
      y_q[0] <= IntW'(in_im_i) <<< Guard;
      z_q[0] <= in_phase_i;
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
      if (!z_q[i][PhaseW-1]) begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - AtanTable[i];
      end else begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + AtanTable[i];
      end
    end
  end

  // gain correction, round half up, saturate
  assign re_scaled = x_q[Iter] * InvGain + (IntW + GainW)'(1 << (GainW - 2 + Guard));
  assign im_scaled = y_q[Iter] * InvGain + (IntW + GainW)'(1 << (GainW - 2 + Guard));

  function automatic logic signed [Width-1:0] sat(input logic signed [IntW+GainW-1:0] value);
    logic signed [IntW+GainW-1:0] shifted;
    shifted = value >>> (GainW - 1 + Guard);
    if (shifted > (IntW + GainW)'((1 << (Width - 1)) - 1)) begin
      return Width'((1 << (Width - 1)) - 1);
    end else if (shifted < -(IntW + GainW)'(1 << (Width - 1))) begin
      return Width'(-(1 << (Width - 1)));
    end
    return shifted[Width-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[Iter+1] <= 1'b0;
    end else begin
      valid_q[Iter+1] <= valid_q[Iter];
    end
  end

  always_ff @(posedge clk_i) begin
    re_q <= sat(re_scaled);
    im_q <= sat(im_scaled);
  end

  assign out_valid_o = valid_q[Iter+1];
  assign out_re_o    = re_q;
  assign out_im_o    = im_q;

  `ZB_ASSERT_KNOWN(cordic_rot_valid_known, out_valid_o)

endmodule
