// =============================================================================
// zb_eq_reserve_fifo.sv : FIFO with slots reserved ahead of the push
// =============================================================================

module zb_eq_reserve_fifo #(
    parameter  int Width  = 8,
    parameter  int Depth  = 8,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // reservation, one slot per take
    output logic             slot_free_o,
    input  logic             slot_take_i,
    // push of a reserved slot
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_data_i,
    // pop
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  `include "zb_assert.svh"

  logic [CountW-1:0] reserved_q;
  logic [CountW-1:0] count;
  logic              in_ready;
  logic              pop;

  assign pop = out_valid_o && out_ready_i;
  assign slot_free_o = (reserved_q != CountW'(Depth));

  // reservations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CountW'(slot_take_i) - CountW'(pop);
    end
  end

  zb_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count)
  );

  `ZB_ASSERT_NEVER(reserve_fifo_take_full, slot_take_i && !slot_free_o)
  `ZB_ASSERT_NEVER(reserve_fifo_push_full, in_valid_i && !in_ready)
  `ZB_ASSERT(reserve_fifo_count_covered, count <= reserved_q)
  `ZB_ASSERT_HOLD(reserve_fifo_out_hold, out_valid_o, out_ready_i, out_data_o)

endmodule
