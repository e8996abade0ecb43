// =============================================================================
// zb_ram_2p.sv : two-port RAM wrapper, one write and one read port
// =============================================================================

module zb_ram_2p #(
    parameter int Depth = 1024,
    parameter int Width = 32,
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

`ifdef ZB_SG13G2_MACROS
  if (Depth * Width > 4096) begin : g_macro
    zb_sram_tile_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_tile (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rdata_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rdata_q;
  end

endmodule
