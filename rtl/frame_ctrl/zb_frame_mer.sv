// =============================================================================
// zb_frame_mer.sv : per-symbol MER from error power, with history
// =============================================================================

module zb_frame_mer
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           err_valid_i,
    input  zb_err_t        err_i,
    output logic    [31:0] mer_last_o,
    output logic    [31:0] mer_ptr_o,
    output logic    [31:0] mer_hist_o [MerHistDepth]
);

  `include "zb_assert.svh"

  localparam int LogW = 17;  // Q5.12
  localparam int DiffW = LogW + 1;
  localparam int GainW = 18;
  localparam int ProdW = DiffW + GainW;
  localparam int MerShift = 20;
  // 10 log10(2) in Q2.16
  localparam logic [GainW-1:0] DbPerOctave = 18'd197283;

  typedef struct packed {
    logic [SymW-1:0] sym_idx;
    logic [3:0]      frame_idx;
  } zb_mer_tag_t;

  // ===========================================================================
  // Stage 1, capture
  // ===========================================================================
  logic                   valid1_q;
  logic        [PowW-1:0] sig1_q;
  logic        [PowW-1:0] err1_q;
  zb_mer_tag_t            tag1_q;

  // cell count and upper frame bits are not reported
  logic                   unused_err_fields;
  assign unused_err_fields = ^{err_i.cells, err_i.frame_idx[FrmW-1:4]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      sig1_q   <= '0;
      err1_q   <= '0;
      tag1_q   <= '0;
    end else begin
      valid1_q <= err_valid_i;
      if (err_valid_i) begin
        sig1_q <= err_i.sig;
        err1_q <= err_i.err;
        tag1_q <= {err_i.sym_idx, err_i.frame_idx[3:0]};
      end
    end
  end

  // ===========================================================================
  // Stage 2, leading one and mantissa
  // ===========================================================================
  function automatic logic [4:0] lead_one(logic [PowW-1:0] value);
    logic [4:0] position;
    position = '0;
    for (int i = 0; i < PowW; i++) begin
      if (value[i]) begin
        position = 5'(i);
      end
    end
    return position;
  endfunction

  function automatic logic [6:0] mantissa(logic [PowW-1:0] value, logic [4:0] position);
    return 7'((value << (5'd31 - position)) >> 24);
  endfunction

  logic        [4:0] sig_lead;
  logic        [4:0] err_lead;
  logic              valid2_q;
  logic        [4:0] sig_lead2_q;
  logic        [4:0] err_lead2_q;
  logic        [6:0] sig_index2_q;
  logic        [6:0] err_index2_q;
  logic              sig_zero2_q;
  logic              err_zero2_q;
  zb_mer_tag_t       tag2_q;

  assign sig_lead = lead_one(sig1_q);
  assign err_lead = lead_one(err1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q     <= 1'b0;
      sig_lead2_q  <= '0;
      err_lead2_q  <= '0;
      sig_index2_q <= '0;
      err_index2_q <= '0;
      sig_zero2_q  <= 1'b0;
      err_zero2_q  <= 1'b0;
      tag2_q       <= '0;
    end else begin
      valid2_q <= valid1_q;
      if (valid1_q) begin
        sig_lead2_q  <= sig_lead;
        err_lead2_q  <= err_lead;
        sig_index2_q <= mantissa(sig1_q, sig_lead);
        err_index2_q <= mantissa(err1_q, err_lead);
        sig_zero2_q  <= (sig1_q == '0);
        err_zero2_q  <= (err1_q == '0);
        tag2_q       <= tag1_q;
      end
    end
  end

  // ===========================================================================
  // Stage 3, table
  // ===========================================================================
  logic        [11:0] sig_frac3;
  logic        [11:0] err_frac3;
  logic               valid3_q;
  logic        [ 4:0] sig_lead3_q;
  logic        [ 4:0] err_lead3_q;
  logic               sig_zero3_q;
  logic               err_zero3_q;
  zb_mer_tag_t        tag3_q;

  zb_frame_log2_table u_sig_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (valid2_q),
      .index_i(sig_index2_q),
      .frac_o (sig_frac3)
  );

  zb_frame_log2_table u_err_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (valid2_q),
      .index_i(err_index2_q),
      .frac_o (err_frac3)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q    <= 1'b0;
      sig_lead3_q <= '0;
      err_lead3_q <= '0;
      sig_zero3_q <= 1'b0;
      err_zero3_q <= 1'b0;
      tag3_q      <= '0;
    end else begin
      valid3_q <= valid2_q;
      if (valid2_q) begin
        sig_lead3_q <= sig_lead2_q;
        err_lead3_q <= err_lead2_q;
        sig_zero3_q <= sig_zero2_q;
        err_zero3_q <= err_zero2_q;
        tag3_q      <= tag2_q;
      end
    end
  end

  // ===========================================================================
  // Stage 4, log difference
  // ===========================================================================
  logic signed [DiffW-1:0] diff;
  logic                    valid4_q;
  logic signed [DiffW-1:0] diff4_q;
  logic                    sig_zero4_q;
  logic                    err_zero4_q;
  zb_mer_tag_t             tag4_q;

  assign diff = $signed({1'b0, sig_lead3_q, sig_frac3}) - $signed({1'b0, err_lead3_q, err_frac3});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q    <= 1'b0;
      diff4_q     <= '0;
      sig_zero4_q <= 1'b0;
      err_zero4_q <= 1'b0;
      tag4_q      <= '0;
    end else begin
      valid4_q <= valid3_q;
      if (valid3_q) begin
        diff4_q     <= diff;
        sig_zero4_q <= sig_zero3_q;
        err_zero4_q <= err_zero3_q;
        tag4_q      <= tag3_q;
      end
    end
  end

  // ===========================================================================
  // Stage 5, scale to dB
  // ===========================================================================
  logic                    valid5_q;
  logic        [ProdW-1:0] prod5_q;
  logic                    positive5_q;
  logic                    sig_zero5_q;
  logic                    err_zero5_q;
  zb_mer_tag_t             tag5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q    <= 1'b0;
      prod5_q     <= '0;
      positive5_q <= 1'b0;
      sig_zero5_q <= 1'b0;
      err_zero5_q <= 1'b0;
      tag5_q      <= '0;
    end else begin
      valid5_q <= valid4_q;
      if (valid4_q) begin
        prod5_q     <= ProdW'(diff4_q[DiffW-2:0]) * ProdW'(DbPerOctave);
        positive5_q <= (diff4_q > 0);
        sig_zero5_q <= sig_zero4_q;
        err_zero5_q <= err_zero4_q;
        tag5_q      <= tag4_q;
      end
    end
  end

  // ===========================================================================
  // Stage 6, round, saturate and store
  // ===========================================================================
  logic [ProdW-1:0] rounded;
  logic [     15:0] mer;

  assign rounded = (prod5_q + ProdW'(1 << (MerShift - 1))) >> MerShift;

  always_comb begin
    if (sig_zero5_q || (!positive5_q && !err_zero5_q)) begin
      mer = '0;
    end else if (err_zero5_q || rounded > ProdW'(16'hFFFF)) begin
      mer = 16'hFFFF;
    end else begin
      mer = rounded[15:0];
    end
  end

  logic [31:0] hist_q [MerHistDepth];
  logic [31:0] last_q;
  logic [ 3:0] ptr_q;
  logic [31:0] entry;

  always_comb begin
    entry                  = '0;
    entry[MerValueLsb+:16] = mer;
    entry[MerSymLsb+:SymW] = tag5_q.sym_idx;
    entry[MerFrameLsb+:4]  = tag5_q.frame_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MerHistDepth; i++) begin
        hist_q[i] <= '0;
      end
      last_q <= '0;
      ptr_q  <= '0;
    end else if (valid5_q) begin
      hist_q[ptr_q] <= entry;
      last_q        <= entry;
      ptr_q         <= ptr_q + 1'b1;
    end
  end

  assign mer_last_o = last_q;
  assign mer_ptr_o  = 32'(ptr_q);
  assign mer_hist_o = hist_q;

  `ZB_ASSERT_KNOWN(mer_valid_known, err_valid_i)
  `ZB_ASSERT(mer_last_in_history, hist_q[ptr_q-1'b1] == last_q)

endmodule
