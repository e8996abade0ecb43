// =============================================================================
// zb_ram_sp.sv : single-port RAM wrapper with bit mask
// =============================================================================

module zb_ram_sp #(
    parameter int Depth = 1024,
    parameter int Width = 32,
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

`ifdef ZB_SG13G2_MACROS
  if (Depth * Width > 4096) begin : g_macro
    zb_sram_tile_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_tile (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wmask_i(wmask_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
