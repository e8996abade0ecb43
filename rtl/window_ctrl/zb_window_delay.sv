// =============================================================================
// zb_window_delay.sv : TD sample delay ahead of the FFT
// =============================================================================

module zb_window_delay
  import zb_pkg::*;
#(
    parameter  int DelaySamples = 256,
    localparam int Words        = DelaySamples / 2,
    localparam int WordAW       = $clog2(Words),
    localparam int PosW         = $clog2(DelaySamples),
    localparam int SampleW      = 2 * TdW
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   td_valid_i,
    input  zb_td_t td_i,
    output logic   td_valid_o,
    output zb_td_t td_o
);

  `include "zb_assert.svh"

  localparam logic [SidxW-1:0] DelayIdx = DelaySamples;

  // ===========================================================================
  // Position and fill
  // ===========================================================================
  logic [   PosW-1:0] pos_q;
  logic [     PosW:0] fill_q;
  logic               full;
  logic               read_q;
  logic               write_q;
  logic               out_q;
  logic [   PosW-1:0] slot_q;
  logic [SampleW-1:0] sample_q;
  logic [  SidxW-1:0] idx_q;

  assign full = fill_q[PosW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      fill_q  <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      out_q   <= 1'b0;
    end else begin
      read_q  <= td_valid_i;
      write_q <= read_q;
      out_q   <= write_q && full;
      if (td_valid_i) begin
        pos_q <= pos_q + 1'b1;
      end
      if (write_q && !full) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (td_valid_i) begin
      slot_q   <= pos_q;
      sample_q <= {td_i.im, td_i.re};
      idx_q    <= td_i.idx - DelayIdx;
    end
  end

  // ===========================================================================
  // Sample buffer
  // ===========================================================================
  // Two samples share a word. The old sample of a slot is read one clock
  // before the new one is written into its half, so one port serves both.
  logic [2*SampleW-1:0] buf_rdata;
  logic [  SampleW-1:0] old_sample;
  logic [  SampleW-1:0] old_q;

  zb_ram_sp #(
      .Depth(Words),
      .Width(2 * SampleW)
  ) u_sample_buf (
      .clk_i(clk_i),
      .en_i(read_q || write_q),
      .we_i(write_q),
      .addr_i(WordAW'(slot_q >> 1)),
      .wmask_i(slot_q[0] ? {{SampleW{1'b1}}, {SampleW{1'b0}}} : {{SampleW{1'b0}}, {SampleW{1'b1}}}),
      .wdata_i({sample_q, sample_q}),
      .rdata_o(buf_rdata)
  );

  assign old_sample = slot_q[0] ? buf_rdata[2*SampleW-1:SampleW] : buf_rdata[SampleW-1:0];

  always_ff @(posedge clk_i) begin
    if (write_q) begin
      old_q <= old_sample;
    end
  end

  assign td_valid_o = out_q;
  assign td_o.re    = signed'(old_q[TdW-1:0]);
  assign td_o.im    = signed'(old_q[SampleW-1:TdW]);
  assign td_o.idx   = idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(delay_port_clash, read_q && write_q)
  `ZB_ASSERT(delay_spacing, td_valid_i |=> !td_valid_i [* 2])
  `ZB_ASSERT_KNOWN(delay_valid_known, td_valid_o)

endmodule
