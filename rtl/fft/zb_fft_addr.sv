// =============================================================================
// zb_fft_addr.sv : sample and twiddle indices of one butterfly
// =============================================================================

module zb_fft_addr #(
    parameter  int Log2Max = zb_pkg::FftLog2Max,
    localparam int Log2W   = zb_fft_pkg::Log2W,
    localparam int PassW   = zb_fft_pkg::PassW,
    localparam int BflyW   = Log2Max - 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic [  Log2W-1:0] log2n_i,
    input  logic [  PassW-1:0] pass_i,
    input  logic [  BflyW-1:0] bfly_i,
    output logic               out_valid_o,
    output logic [Log2Max-1:0] idx_o      [4],
    output logic [Log2Max-1:0] tw_idx_o   [3],
    output logic               radix2_o
);

  `include "zb_assert.svh"

  localparam int SpanW = Log2W + 1;

  logic signed [SpanW-1:0] span_log2;
  logic radix2;
  logic [Log2W-1:0] span;
  logic [BflyW-1:0] low_mask;
  logic [BflyW-1:0] group;
  logic [BflyW-1:0] inner;
  logic [Log2Max-1:0] idx_d[4];
  logic [Log2Max-1:0] tw_unit;
  logic [Log2Max-1:0] tw_idx_d[3];
  logic valid_q;
  logic [Log2Max-1:0] idx_q[4];
  logic [Log2Max-1:0] tw_idx_q[3];
  logic radix2_q;

  // ===========================================================================
  // Quarter span of the pass
  // ===========================================================================
  assign span_log2 = SpanW'(log2n_i) - SpanW'(2) - SpanW'({pass_i, 1'b0});
  assign radix2 = log2n_i[0] && (pass_i == PassW'(log2n_i >> 1));
  assign span = (span_log2 < 0) ? '0 : Log2W'(span_log2);

  // ===========================================================================
  // Sample positions
  // ===========================================================================
  assign low_mask = ~(BflyW'('1) << span);
  assign inner = bfly_i & low_mask;
  assign group = bfly_i & ~low_mask;

  for (genvar m = 0; m < 4; m++) begin : g_idx
    assign idx_d[m] = (Log2Max'(group) << 2) | (Log2Max'(m) << span) | Log2Max'(inner);
  end

  // ===========================================================================
  // Twiddle indices
  // ===========================================================================
  assign tw_unit = radix2 ? '0 : Log2Max'(inner) << (Log2W'(Log2Max - 2) - span);
  assign tw_idx_d[0] = tw_unit;
  assign tw_idx_d[1] = tw_unit << 1;
  assign tw_idx_d[2] = tw_unit + (tw_unit << 1);

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    idx_q    <= idx_d;
    tw_idx_q <= tw_idx_d;
    radix2_q <= radix2;
  end

  assign out_valid_o = valid_q;
  assign idx_o = idx_q;
  assign tw_idx_o = tw_idx_q;
  assign radix2_o = radix2_q;

  `ZB_ASSERT(addr_log2_range, in_valid_i |-> log2n_i >= Log2W'(4))
  `ZB_ASSERT(addr_pass_range, in_valid_i |-> pass_i <= PassW'(log2n_i >> 1))
  `ZB_ASSERT(addr_bfly_range, in_valid_i |-> (Log2Max'(bfly_i) >> (log2n_i - Log2W'(2))) == '0)

endmodule
