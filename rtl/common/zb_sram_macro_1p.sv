// =============================================================================
// zb_sram_macro_1p.sv : one SG13G2 64-bit single-port macro
// =============================================================================

module zb_sram_macro_1p #(
    parameter  int Depth = 2048,
    localparam int AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [     63:0] wmask_i,
    input  logic [     63:0] wdata_i,
    output logic [     63:0] rdata_o
);

  // The BIST port is tied off and A_DLY is tied high as the macro
  // documentation asks for functional use.
  `define ZB_SRAM_1P(name) \
    name u_sram ( \
        .A_CLK      (clk_i), \
        .A_MEN      (en_i), \
        .A_WEN      (en_i && we_i), \
        .A_REN      (en_i && !we_i), \
        .A_ADDR     (addr_i), \
        .A_DIN      (wdata_i), \
        .A_DLY      (1'b1), \
        .A_DOUT     (rdata_o), \
        .A_BM       (wmask_i), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0) \
    );

  if (Depth == 2048) begin : g_2048
    `ZB_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (Depth == 1024) begin : g_1024
    `ZB_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Depth == 512) begin : g_512
    `ZB_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Depth == 256) begin : g_256
    `ZB_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else begin : g_64
    `ZB_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end

  `undef ZB_SRAM_1P

endmodule
