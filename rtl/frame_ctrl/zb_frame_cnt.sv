// =============================================================================
// zb_frame_cnt.sv : saturating event counters
// =============================================================================

module zb_frame_cnt
  import zb_frame_regs_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic [NumCnt-1:0] event_i,
    output logic [      31:0] cnt_o  [NumCnt]
);

  `include "zb_assert.svh"

  logic [31:0] cnt_q[NumCnt];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCnt; i++) begin
        cnt_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumCnt; i++) begin
        if (clear_i) begin
          cnt_q[i] <= '0;
        end else if (event_i[i] && cnt_q[i] != '1) begin
          cnt_q[i] <= cnt_q[i] + 1'b1;
        end
      end
    end
  end

  assign cnt_o = cnt_q;

  `ZB_ASSERT_KNOWN(cnt_event_known, event_i)
  `ZB_ASSERT(cnt_saturates, cnt_q[0] == '1 && !clear_i |=> cnt_q[0] == '1)

endmodule
