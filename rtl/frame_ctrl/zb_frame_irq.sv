// =============================================================================
// zb_frame_irq.sv : sticky interrupt status, mask and output
// =============================================================================

module zb_frame_irq
  import zb_frame_regs_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumIrq-1:0] event_i,
    input  logic              clear_i,
    input  logic [NumIrq-1:0] clear_bits_i,
    input  logic [NumIrq-1:0] mask_i,
    output logic [      31:0] status_o,
    output logic              irq_o
);

  `include "zb_assert.svh"

  logic [NumIrq-1:0] status_q;
  logic [NumIrq-1:0] status_d;
  logic              irq_q;

  // an event wins over a clear of its own bit in the same cycle
  always_comb begin
    status_d = status_q;
    if (clear_i) begin
      status_d = status_d & ~clear_bits_i;
    end
    status_d = status_d | event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_d & mask_i);
    end
  end

  assign status_o = 32'(status_q);
  assign irq_o    = irq_q;

  `ZB_ASSERT(irq_follows_status, irq_q == |(status_q & $past(mask_i)))
  `ZB_ASSERT_KNOWN(irq_known, irq_o)

endmodule
