// =============================================================================
// zb_sram_macro_2p.sv : one SG13G2 32-bit two-port macro
// =============================================================================

module zb_sram_macro_2p #(
    parameter  int Depth = 1024,
    localparam int AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [     31:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [     31:0] rd_data_o
);

  logic [31:0] unused_a_dout;

  // Port A writes and port B reads. BIST ports are tied off and the
  // delay inputs tied high as the macro documentation asks.
  `define ZB_SRAM_2P(name) \
    name u_sram ( \
        .A_CLK      (clk_i), \
        .A_MEN      (wr_en_i), \
        .A_WEN      (wr_en_i), \
        .A_REN      (1'b0), \
        .A_ADDR     (wr_addr_i), \
        .A_DIN      (wr_data_i), \
        .A_DLY      (1'b1), \
        .A_DOUT     (unused_a_dout), \
        .A_BM       ('1), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0), \
        .B_CLK      (clk_i), \
        .B_MEN      (rd_en_i), \
        .B_WEN      (1'b0), \
        .B_REN      (rd_en_i), \
        .B_ADDR     (rd_addr_i), \
        .B_DIN      ('0), \
        .B_DLY      (1'b1), \
        .B_DOUT     (rd_data_o), \
        .B_BM       ('0), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR('0), \
        .B_BIST_DIN ('0), \
        .B_BIST_BM  ('0) \
    );

  if (Depth == 1024) begin : g_1024
    `ZB_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else if (Depth == 512) begin : g_512
    `ZB_SRAM_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else begin : g_256
    `ZB_SRAM_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end

  `undef ZB_SRAM_2P

endmodule
