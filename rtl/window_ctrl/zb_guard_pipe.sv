// =============================================================================
// zb_guard_pipe.sv : segment buffer FIFO and correlation products
// =============================================================================

module zb_guard_pipe
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int BufDepth = BuildLarge ? 4096 : 2048,
    localparam int BufAddrW = $clog2(BufDepth),
    localparam int SampleW  = 2 * TdW
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         ptr_reset_i,
    // partner lags of a trial read each side of its own
    input  logic          [LagSpanW-1:0] lag_span_i,
    // s2: one sample with its write and read requests
    input  logic                         s2_valid_i,
    input  logic                         wr_i,
    input  logic                         rd_i,
    input  logic signed   [     TdW-1:0] s2_re_i,
    input  logic signed   [     TdW-1:0] s2_im_i,
    input  zb_guard_tag_t                tag_i,
    // s7: the term of the stored sample and its partner
    output logic                         term_valid_o,
    output zb_guard_tag_t                term_tag_o,
    output logic signed   [   TermW-1:0] term_re_o,
    output logic signed   [   TermW-1:0] term_im_o,
    output logic          [   TermW-1:0] term_energy_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // FIFO pointers and buffer requests
  // ===========================================================================
  logic          [BufAddrW-1:0] fifo_wr_ptr_q;
  logic          [BufAddrW-1:0] fifo_rd_ptr_q;
  logic                         s3_wr_q;
  logic                         s3_rd_q;
  logic          [BufAddrW-1:0] s3_wr_addr_q;
  logic          [BufAddrW-1:0] s3_rd_addr_q;
  zb_guard_tag_t                s3_tag_q;
  logic signed   [     TdW-1:0] s3_re_q;
  logic signed   [     TdW-1:0] s3_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= 1'b0;
      s3_rd_q       <= 1'b0;
    end else if (flush_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= 1'b0;
      s3_rd_q       <= 1'b0;
    end else if (ptr_reset_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= wr_i;
      s3_rd_q       <= rd_i;
    end else begin
      s3_wr_q <= wr_i;
      s3_rd_q <= rd_i;
      if (wr_i) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (rd_i) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      s3_wr_addr_q <= fifo_wr_ptr_q;
      s3_rd_addr_q <= fifo_rd_ptr_q;
      s3_tag_q     <= tag_i;
      s3_re_q      <= s2_re_i;
      s3_im_q      <= s2_im_i;
    end
  end

  // ===========================================================================
  // Partner history of the lag trial
  // ===========================================================================
  // A trial read is issued by its latest partner, which enters the history in
  // the same clock, so partner j of the read sits at history entry j. One more
  // sample can arrive before the last trial step, and the steps then read one
  // entry further back.
  localparam int HistDepth = 2 * MaxLagSpan + 2;
  localparam int HistIndexW = $clog2(HistDepth);

  logic signed [TdW-1:0] hist_re_q    [HistDepth];
  logic signed [TdW-1:0] hist_im_q    [HistDepth];
  logic                  hist_moved_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      hist_re_q[0] <= s2_re_i;
      hist_im_q[0] <= s2_im_i;
      for (int k = 1; k < HistDepth; k++) begin
        hist_re_q[k] <= hist_re_q[k-1];
        hist_im_q[k] <= hist_im_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_moved_q <= 1'b0;
    end else if (s2_valid_i) begin
      hist_moved_q <= !(rd_i && tag_i.trial);
    end
  end

  // ===========================================================================
  // Segment buffer
  // ===========================================================================
  // A window sample is written in s3 and its partner read in s4, both from
  // registered requests, so one port serves both and no logic sits in front
  // of the macro. The read data is registered before any arithmetic.
  logic                         s4_rd_q;
  logic          [BufAddrW-1:0] s4_rd_addr_q;
  zb_guard_tag_t                s4_tag_q;
  logic signed   [     TdW-1:0] s4_re_q;
  logic signed   [     TdW-1:0] s4_im_q;
  logic                         s5_valid_q;
  zb_guard_tag_t                s5_tag_q;
  logic signed   [     TdW-1:0] s5_re_q;
  logic signed   [     TdW-1:0] s5_im_q;
  logic                         s6_valid_q;
  zb_guard_tag_t                s6_tag_q;
  logic signed   [     TdW-1:0] s6_re_q;
  logic signed   [     TdW-1:0] s6_im_q;
  logic          [ SampleW-1:0] buf_rdata;
  logic          [ SampleW-1:0] buf_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_rd_q    <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_rd_q    <= s3_rd_q && !flush_i;
      s5_valid_q <= s4_rd_q && !flush_i;
      s6_valid_q <= s5_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_rd_q) begin
      s4_rd_addr_q <= s3_rd_addr_q;
      s4_tag_q     <= s3_tag_q;
      s4_re_q      <= s3_re_q;
      s4_im_q      <= s3_im_q;
    end
    if (s4_rd_q) begin
      s5_tag_q <= s4_tag_q;
      s5_re_q  <= s4_re_q;
      s5_im_q  <= s4_im_q;
    end
    if (s5_valid_q) begin
      buf_rdata_q <= buf_rdata;
      s6_tag_q    <= s5_tag_q;
      s6_re_q     <= s5_re_q;
      s6_im_q     <= s5_im_q;
    end
  end

  zb_ram_sp #(
      .Depth(BufDepth),
      .Width(SampleW)
  ) u_segment_buf (
      .clk_i  (clk_i),
      .en_i   (s3_wr_q || s4_rd_q),
      .we_i   (s3_wr_q),
      .addr_i (s3_wr_q ? s3_wr_addr_q : s4_rd_addr_q),
      .wmask_i('1),
      .wdata_i({s3_im_q, s3_re_q}),
      .rdata_o(buf_rdata)
  );

  // ===========================================================================
  // Products
  // ===========================================================================
  logic                           s7_valid_q;
  zb_guard_tag_t                  s7_tag_q;
  logic signed   [     TermW-1:0] s7_corr_re_q;
  logic signed   [     TermW-1:0] s7_corr_im_q;
  logic          [     TermW-1:0] s7_energy_q;
  logic signed   [     TermW-1:0] a_re;
  logic signed   [     TermW-1:0] a_im;
  logic signed   [     TermW-1:0] b_re;
  logic signed   [     TermW-1:0] b_im;
  logic signed   [     TermW-1:0] corr_re;
  logic signed   [     TermW-1:0] corr_im;
  logic          [     TermW-1:0] energy;
  logic signed   [     TermW-1:0] gauss_common;
  logic signed   [     TermW-1:0] gauss_re;
  logic signed   [     TermW-1:0] gauss_im;
  logic signed   [     TermW-1:0] diff_re;
  logic signed   [     TermW-1:0] diff_im;

  // ===========================================================================
  // Trial steps
  // ===========================================================================
  // Step j pairs the stored sample of a trial read with the partner j
  // samples before the one that issued it. The next read leaves the buffer
  // at least five clocks after its own sample, so the steps never meet it,
  // and at most one sample follows the trial read before the last step.
  logic          [ LagIndexW-1:0] trial_step_q;
  zb_guard_tag_t                  trial_tag_q;
  logic          [ LagIndexW-1:0] trial_count;
  logic                           trial_busy;
  zb_guard_tag_t                  step_tag;
  logic          [HistIndexW-1:0] trial_slot;

  assign trial_count = LagIndexW'(lag_span_i) << 1;
  assign trial_busy  = trial_step_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_step_q <= '0;
    end else if (flush_i) begin
      trial_step_q <= '0;
    end else if (s6_valid_q && s6_tag_q.trial && trial_count != '0) begin
      trial_step_q <= LagIndexW'(1);
    end else if (trial_busy) begin
      trial_step_q <= (trial_step_q == trial_count) ? '0 : trial_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      trial_tag_q <= s6_tag_q;
    end
  end

  // the last trial term of the search closes its last step
  always_comb begin
    step_tag = s6_tag_q;
    if (trial_busy) begin
      step_tag            = trial_tag_q;
      step_tag.add        = NumGuards'(1) << trial_step_q;
      step_tag.trial_last = trial_tag_q.trial_last && (trial_step_q == trial_count);
    end else if (s6_tag_q.trial) begin
      step_tag.trial_last = s6_tag_q.trial_last && (trial_count == '0);
    end
  end

  assign a_re = TermW'(signed'(buf_rdata_q[TdW-1:0]));
  assign a_im = TermW'(signed'(buf_rdata_q[SampleW-1:TdW]));
  assign trial_slot = trial_step_q + HistIndexW'(hist_moved_q);
  assign b_re = trial_busy ? TermW'(hist_re_q[trial_slot]) : TermW'(s6_re_q);
  assign b_im = trial_busy ? TermW'(hist_im_q[trial_slot]) : TermW'(s6_im_q);

  // a conj(b) from three products
  assign gauss_common = b_re * (a_re + a_im);
  assign gauss_re = a_im * (b_re - b_im);
  assign gauss_im = a_re * (b_re + b_im);
  assign corr_re = gauss_common - gauss_re;
  assign corr_im = gauss_common - gauss_im;

  // |a|^2 + |b|^2 = |a - b|^2 + 2 Re(a conj(b)), exact modulo 2**TermW.
  // The sum reaches 2**28 for full-scale negative samples, so it is unsigned.
  assign diff_re = a_re - b_re;
  assign diff_im = a_im - b_im;
  assign energy = diff_re * diff_re + diff_im * diff_im + (gauss_common <<< 1) - (gauss_re <<< 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= (s6_valid_q || trial_busy) && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q || trial_busy) begin
      s7_tag_q     <= step_tag;
      s7_corr_re_q <= corr_re;
      s7_corr_im_q <= corr_im;
      s7_energy_q  <= energy;
    end
  end

  assign term_valid_o  = s7_valid_q;
  assign term_tag_o    = s7_tag_q;
  assign term_re_o     = s7_corr_re_q;
  assign term_im_o     = s7_corr_im_q;
  assign term_energy_o = s7_energy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(buf_port_clash, s3_wr_q && s4_rd_q)
  `ZB_ASSERT_NEVER(trial_step_clash, trial_busy && s6_valid_q)
  `ZB_ASSERT_NEVER(trial_span_range, lag_span_i > LagSpanW'(MaxLagSpan))
  `ZB_ASSERT_NEVER(fifo_overrun, wr_i && !ptr_reset_i && (fifo_wr_ptr_q + 1'b1 == fifo_rd_ptr_q))

endmodule
