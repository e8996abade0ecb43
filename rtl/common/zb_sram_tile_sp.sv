// =============================================================================
// zb_sram_tile_sp.sv : single-port array tiled from SG13G2 macros
// =============================================================================

module zb_sram_tile_sp #(
    parameter  int Depth = 4096,
    parameter  int Width = 64,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wmask_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int MacroW = 64;
  localparam int MacroDepth = (Depth >= 2048) ? 2048 : (Depth >= 1024) ? 1024 :
                              (Depth >= 512) ? 512 : (Depth >= 256) ? 256 : 64;
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (Width + MacroW - 1) / MacroW;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int PadW = Cols * MacroW;

  logic [PadW-1:0] wdata_pad;
  logic [PadW-1:0] wmask_pad;
  logic [PadW-1:0] rdata_row[Rows];
  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [MacroAddrW-1:0] macro_addr;

  assign wdata_pad  = PadW'(wdata_i);
  assign wmask_pad  = PadW'(wmask_i);
  assign macro_addr = addr_i[MacroAddrW-1:0];

  if (Rows > 1) begin : g_row_sel
    assign row = RowW'(addr_i >> MacroAddrW);
  end else begin : g_one_row
    assign row = '0;
  end

  // output row of the last read
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_q <= row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Cols; c++) begin : g_cols
      zb_sram_macro_1p #(
          .Depth(MacroDepth)
      ) u_macro (
          .clk_i  (clk_i),
          .en_i   (en_i && (row == RowW'(r))),
          .we_i   (we_i),
          .addr_i (macro_addr),
          .wmask_i(wmask_pad[c*MacroW+:MacroW]),
          .wdata_i(wdata_pad[c*MacroW+:MacroW]),
          .rdata_o(rdata_row[r][c*MacroW+:MacroW])
      );
    end
  end

  assign rdata_o = rdata_row[row_q][Width-1:0];

endmodule
