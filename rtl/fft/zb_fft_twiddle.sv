// =============================================================================
// zb_fft_twiddle.sv : twiddle factor from an angle index
// =============================================================================

module zb_fft_twiddle #(
    parameter int Log2Max = zb_pkg::FftLog2Max,
    localparam int TwW = zb_fft_pkg::TwW
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic        [Log2Max-1:0] idx_i,
    output logic signed [    TwW-1:0] tw_re_o,
    output logic signed [    TwW-1:0] tw_im_o
);

  `include "zb_assert.svh"

  localparam int TableLog2 = 15;
  localparam int OctantW = TableLog2 - 3;
  localparam int EntryW = 16;

  logic [TableLog2-1:0] table_idx;
  logic [2:0] octant;
  logic [OctantW-1:0] remainder;
  logic [OctantW:0] entry_d;
  logic [OctantW:0] entry_q;
  logic [2:0] octant_q;
  logic [2:0] octant_rom_q;
  logic [2*EntryW-1:0] rom_data;
  logic signed [TwW-1:0] cos_value;
  logic signed [TwW-1:0] sin_value;

  // ===========================================================================
  // Octant fold
  // ===========================================================================
  always_comb begin
    table_idx = '0;
    table_idx[TableLog2-1-:Log2Max] = idx_i;
  end
  assign octant = table_idx[TableLog2-1-:3];
  assign remainder = table_idx[OctantW-1:0];
  assign entry_d = octant[0] ? (OctantW + 1)'(1 << OctantW) - (OctantW + 1)'(remainder)
                             : (OctantW + 1)'(remainder);

  always_ff @(posedge clk_i) begin
    entry_q  <= entry_d;
    octant_q <= octant;
  end

  // ===========================================================================
  // Table
  // ===========================================================================
  zb_fft_twiddle_rom u_rom (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_i(entry_q),
      .data_o(rom_data)
  );

  always_ff @(posedge clk_i) begin
    octant_rom_q <= octant_q;
  end

  // ===========================================================================
  // Unfold to exp(-j theta)
  // ===========================================================================
  assign cos_value = $signed({1'b0, rom_data[2*EntryW-1-:EntryW]});
  assign sin_value = $signed({1'b0, rom_data[EntryW-1:0]});

  always_comb begin
    case (octant_rom_q)
      3'd0: begin
        tw_re_o = cos_value;
        tw_im_o = -sin_value;
      end
      3'd1: begin
        tw_re_o = sin_value;
        tw_im_o = -cos_value;
      end
      3'd2: begin
        tw_re_o = -sin_value;
        tw_im_o = -cos_value;
      end
      3'd3: begin
        tw_re_o = -cos_value;
        tw_im_o = -sin_value;
      end
      3'd4: begin
        tw_re_o = -cos_value;
        tw_im_o = sin_value;
      end
      3'd5: begin
        tw_re_o = -sin_value;
        tw_im_o = cos_value;
      end
      3'd6: begin
        tw_re_o = sin_value;
        tw_im_o = cos_value;
      end
      default: begin
        tw_re_o = cos_value;
        tw_im_o = sin_value;
      end
    endcase
  end

  `ZB_ASSERT(twiddle_log2_param, Log2Max <= TableLog2)

endmodule
