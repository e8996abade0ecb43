// =============================================================================
// zb_frame_tbl.sv : table loader, APB words to table write strobes
// =============================================================================

module zb_frame_tbl
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tbl_req_i,
    input  zb_tbl_e                   tbl_id_i,
    input  logic       [TblAddrW-1:0] tbl_word_i,
    input  logic       [        31:0] tbl_data_i,
    input  logic                      shadow_i,
    output logic                      tbl_wr_valid_o,
    output zb_tbl_wr_t                tbl_wr_o
);

  `include "zb_assert.svh"

  logic       valid_q;
  zb_tbl_wr_t wr_q;

  // P1 tables have one bank, the per-frame tables are written to the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      wr_q    <= '0;
    end else begin
      valid_q <= tbl_req_i;
      if (tbl_req_i) begin
        wr_q.tbl  <= tbl_id_i;
        wr_q.bank <= tbl_is_p1(tbl_id_i) ? 1'b0 : shadow_i;
        wr_q.addr <= tbl_word_i;
        wr_q.data <= tbl_data_i;
      end
    end
  end

  assign tbl_wr_valid_o = valid_q;
  assign tbl_wr_o       = wr_q;

  `ZB_ASSERT(tbl_strobe_one_cycle, valid_q |=> !valid_q)
  `ZB_ASSERT(tbl_known_id, valid_q |-> wr_q.tbl != TBL_NONE && {1'b0, wr_q.addr} < tbl_words(
                           wr_q.tbl))

endmodule
