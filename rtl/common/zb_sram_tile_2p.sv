// =============================================================================
// zb_sram_tile_2p.sv : two-port array tiled from SG13G2 macros
// =============================================================================

module zb_sram_tile_2p #(
    parameter  int Depth = 2048,
    parameter  int Width = 32,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int MacroW = 32;
  localparam int MacroDepth = (Depth >= 1024) ? 1024 : (Depth >= 512) ? 512 : 256;
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (Width + MacroW - 1) / MacroW;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int PadW = Cols * MacroW;

  logic [PadW-1:0] wr_data_pad;
  logic [PadW-1:0] rd_data_row [Rows];
  logic [RowW-1:0] wr_row;
  logic [RowW-1:0] rd_row;
  logic [RowW-1:0] rd_row_q;

  assign wr_data_pad = PadW'(wr_data_i);

  if (Rows > 1) begin : g_row_sel
    assign wr_row = RowW'(wr_addr_i >> MacroAddrW);
    assign rd_row = RowW'(rd_addr_i >> MacroAddrW);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Cols; c++) begin : g_cols
      zb_sram_macro_2p #(
          .Depth(MacroDepth)
      ) u_macro (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en_i && (wr_row == RowW'(r))),
          .wr_addr_i(wr_addr_i[MacroAddrW-1:0]),
          .wr_data_i(wr_data_pad[c*MacroW+:MacroW]),
          .rd_en_i  (rd_en_i && (rd_row == RowW'(r))),
          .rd_addr_i(rd_addr_i[MacroAddrW-1:0]),
          .rd_data_o(rd_data_row[r][c*MacroW+:MacroW])
      );
    end
  end

  assign rd_data_o = rd_data_row[rd_row_q][Width-1:0];

endmodule
