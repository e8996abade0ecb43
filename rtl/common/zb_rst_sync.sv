// =============================================================================
// zb_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

module zb_rst_sync #(
    parameter int Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // The input is ANDed in so that reset asserts at once, even before the first
  // clock edge of a power-up, while release stays synchronous.
  assign rst_no = sync_q[Stages-1] && rst_ni;

endmodule
