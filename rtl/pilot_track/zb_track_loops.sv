// =============================================================================
// zb_track_loops.sv : carrier and timing loop filters
// =============================================================================

module zb_track_loops
  import zb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      hold_i,
    input  logic         [RatioW-1:0] cfg_ratio_i,
    input  logic                      delta_valid_i,
    input  logic signed  [PhaseW-1:0] delta_i,
    input  logic                      slope_valid_i,
    input  logic signed  [PhaseW-1:0] slope_i,
    input  zb_fft_size_e              size_i,
    output logic signed  [  NcoW-1:0] carrier_o,
    output logic signed  [RatioW-1:0] timing_o
);

  `include "zb_assert.svh"

  localparam int CarrierGainShift = 5;
  localparam int TimingGainShift = 2;
  localparam int TimingLimitShift = 11;
  localparam int ScaleW = 16;
  localparam int ProdW = PhaseW + ScaleW + 1;

  localparam logic signed [NcoW-1:0] CarrierOne = 1;

  logic [3:0] log2_size;

  assign log2_size = 4'(fft_log2(size_i));

  // ===========================================================================
  // Carrier loop
  // ===========================================================================
  // The word step that cancels a phase step d per symbol is d 2^16 / Ns, so
  // a step of d 2^(14 - log2 N) corrects about a quarter of it.
  logic signed [NcoW-1:0] carrier_q;
  logic signed [NcoW-1:0] carrier_step;
  logic        [     2:0] carrier_shift;

  assign carrier_shift = 3'(log2_size - 4'd9);
  assign carrier_step = ((NcoW'(delta_i) <<< CarrierGainShift) +
                         (CarrierOne <<< (carrier_shift - 1'b1))) >>> carrier_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
    end else if (delta_valid_i && !hold_i) begin
      carrier_q <= carrier_q + carrier_step;
    end
  end

  // ===========================================================================
  // Timing loop
  // ===========================================================================
  logic                     product_valid_q;
  logic signed [ ProdW-1:0] product_q;
  logic        [       3:0] product_log2_q;
  logic signed [RatioW-1:0] timing_q;
  logic signed [ ProdW-1:0] timing_step;
  logic        [       4:0] timing_shift;
  logic signed [RatioW-1:0] timing_limit;
  logic signed [  RatioW:0] timing_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= slope_valid_i && !hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slope_valid_i) begin
      product_q      <= ProdW'(slope_i) * $signed({1'b0, cfg_ratio_i[RatioW-1-:ScaleW]});
      product_log2_q <= log2_size;
    end
  end

  assign timing_shift = 5'(product_log2_q) + 5'(TimingGainShift);
  assign timing_step  = (product_q + (ProdW'(1) <<< (timing_shift - 1'b1))) >>> timing_shift;
  assign timing_limit = signed'(cfg_ratio_i >> TimingLimitShift);
  assign timing_next  = (RatioW + 1)'(timing_q) - timing_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= '0;
    end else if (product_valid_q) begin
      if (timing_next > (RatioW + 1)'(timing_limit)) begin
        timing_q <= timing_limit;
      end else if (timing_next < -(RatioW + 1)'(timing_limit)) begin
        timing_q <= -timing_limit;
      end else begin
        timing_q <= timing_next[RatioW-1:0];
      end
    end
  end

  assign carrier_o = carrier_q;
  assign timing_o  = timing_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(hold_moves_carrier, $past(hold_i) && $past(rst_ni) && $changed(carrier_o))

endmodule
