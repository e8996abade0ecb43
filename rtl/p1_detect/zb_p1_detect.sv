// =============================================================================
// zb_p1_detect.sv : P1 correlator, aux transform and S1/S2 decoder
// =============================================================================

module zb_p1_detect
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Only the P1 fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     tbl_wr_valid_i,
    input  zb_tbl_wr_t               tbl_wr_i,
    input  logic                     td_valid_i,
    input  zb_td_t                   td_i,
    // correlator armed by the frame controller
    input  logic                     search_en_i,
    // fractional offset of the result
    output logic                     frac_valid_o,
    output logic signed [PhaseW-1:0] frac_o,
    // P1 end at the peak decision, ahead of the decode
    output logic                     peak_valid_o,
    output logic        [ SidxW-1:0] peak_end_o,
    // decode result, one per detected peak
    output logic                     p1_valid_o,
    output zb_p1_res_t               p1_o,
    // aux transform lent to window control between decodes
    input  zb_aux_req_t              aux_req_i,
    output zb_aux_rsp_t              aux_rsp_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int RW = 12;
  localparam int SmpW = zb_fft_pkg::SmpW;
  localparam int Log2N = 10;
  localparam int MetricSumW = 29;
  localparam int WordW = 32;
  localparam int PatternCount = 16;
  localparam int GroupW = 4;
  // first sample of part A, counted back from the last sample of B
  localparam int PartABack = 1505;
  // history word address and half
  localparam int HistoryIdxW = 11;
  // covers the history rotators and the aux butterflies still in flight
  localparam int FlushClocks = 32;
  localparam int FlushW = $clog2(FlushClocks + 1);
  // Every result leaves this many clocks after its decision, and the search
  // treats the decode as running until then. The decode itself ends at most
  // about 4,040 clocks after its decision, a restart and a loan flush
  // included. Not a multiple of 5, so no TD strobe ties with the end.
  localparam int WindowClocks = 4102;
  localparam int WindowW = $clog2(WindowClocks + 1);

  typedef enum logic [2:0] {
    P1_IDLE,
    P1_FLUSH,
    P1_LOAD,
    P1_XFORM,
    P1_SEARCH,
    P1_DECODE
  } p1_state_e;

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic cds_start;
  logic [Log2N-1:0] cds_first;
  logic cds_pop;
  logic cds_valid;
  logic cds_bit;
  logic search_cds_start;
  logic [Log2N-1:0] search_cds_first;
  logic search_cds_pop;
  logic decode_cds_start;
  logic decode_cds_pop;
  logic group_start;
  logic group_take;
  logic group_valid;
  logic [GroupW-1:0] group_idx;
  logic [WordW-1:0] group_mss;
  logic [PatternCount-1:0][WordW-1:0] group_pattern;

  // the search fills its window during the transform, the decode walks later
  assign cds_start = search_cds_start || decode_cds_start;
  assign cds_first = search_cds_start ? search_cds_first : '0;
  assign cds_pop   = search_cds_pop || decode_cds_pop;

  zb_p1_tables u_tables (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tbl_wr_valid_i (tbl_wr_valid_i),
      .tbl_wr_i       (tbl_wr_i),
      .cds_start_i    (cds_start),
      .cds_first_i    (cds_first),
      .cds_pop_i      (cds_pop),
      .cds_valid_o    (cds_valid),
      .cds_bit_o      (cds_bit),
      .group_start_i  (group_start),
      .group_take_i   (group_take),
      .group_valid_o  (group_valid),
      .group_idx_o    (group_idx),
      .group_mss_o    (group_mss),
      .group_pattern_o(group_pattern)
  );

  // ===========================================================================
  // History
  // ===========================================================================
  logic r_valid;
  logic [SidxW-1:0] r_idx;
  logic signed [RW-1:0] r_re;
  logic signed [RW-1:0] r_im;
  logic signed [RW-1:0] lag_re;
  logic signed [RW-1:0] lag_im;
  logic load_start;
  logic [HistoryIdxW-1:0] load_first;
  logic signed [PhaseW-1:0] load_frac;
  logic load_valid;
  logic [Log2N-1:0] load_pos;
  logic signed [1:0][SmpW-1:0] load_re;
  logic signed [1:0][SmpW-1:0] load_im;
  logic load_busy;
  logic flush;

  zb_p1_history u_history (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .td_valid_i  (td_valid_i),
      .td_i        (td_i),
      .r_valid_o   (r_valid),
      .r_idx_o     (r_idx),
      .r_re_o      (r_re),
      .r_im_o      (r_im),
      .lag_re_o    (lag_re),
      .lag_im_o    (lag_im),
      .load_start_i(load_start),
      .load_flush_i(flush),
      .load_first_i(load_first),
      .load_frac_i (load_frac),
      .load_valid_o(load_valid),
      .load_pos_o  (load_pos),
      .load_re_o   (load_re),
      .load_im_o   (load_im),
      .load_busy_o (load_busy)
  );

  // ===========================================================================
  // Correlator and peak search
  // ===========================================================================
  logic corr_valid;
  logic [SidxW-1:0] corr_idx;
  logic [MetricSumW-1:0] corr_metric;
  logic corr_above;
  logic [PhaseW-1:0] corr_angle1;
  logic [PhaseW-1:0] corr_angle2;
  logic [MetricSumW-2:0] corr_early;
  logic decide;
  logic [SidxW-1:0] peak_idx;
  logic signed [PhaseW-1:0] peak_frac;
  logic decode_done;
  logic decode_busy;

  zb_p1_corr u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .threshold_i (cfg_i.p1_threshold),
      .r_valid_i   (r_valid),
      .r_idx_i     (r_idx),
      .r_re_i      (r_re),
      .r_im_i      (r_im),
      .lag_re_i    (lag_re),
      .lag_im_i    (lag_im),
      .out_valid_o (corr_valid),
      .out_idx_o   (corr_idx),
      .out_metric_o(corr_metric),
      .out_above_o (corr_above),
      .out_angle1_o(corr_angle1),
      .out_angle2_o(corr_angle2),
      .out_early_o (corr_early)
  );

  zb_p1_peak u_peak (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .search_en_i  (search_en_i),
      .in_valid_i   (corr_valid),
      .in_idx_i     (corr_idx),
      .in_metric_i  (corr_metric),
      .in_above_i   (corr_above),
      .in_angle1_i  (corr_angle1),
      .in_angle2_i  (corr_angle2),
      .in_early_i   (corr_early),
      .decode_busy_i(decode_busy),
      .decide_o     (decide),
      .peak_idx_o   (peak_idx),
      .frac_o       (peak_frac)
  );

  // ===========================================================================
  // Decode sequencing
  // ===========================================================================
  p1_state_e state_q;
  logic [FlushW-1:0] flush_q;
  logic [SidxW-1:0] dec_idx_q;
  logic signed [PhaseW-1:0] dec_frac_q;
  logic aux_start;
  logic aux_done;
  logic aux_busy;
  logic search_start;
  logic search_done;
  logic signed [7:0] search_shift;
  logic decode_start;
  logic signed [7:0] int_off_q;
  logic lent_q;
  logic [FlushW-1:0] lend_drain_q;

  logic [WindowW-1:0] window_q;
  logic result_held_q;
  logic decode_run;

  // A decision inside the window of a decode abandons that decode and
  // restarts on the new peak once the pipelines behind the flush have drained.
  assign decode_run   = (state_q != P1_IDLE);
  assign decode_busy  = (window_q != '0);
  assign flush        = decide && decode_run;
  assign load_start   = (state_q == P1_FLUSH) && (flush_q == '0) && !decide;
  assign aux_start    = (state_q == P1_LOAD) && !load_busy;
  assign search_start = (state_q == P1_XFORM) && aux_done;
  assign decode_start = (state_q == P1_SEARCH) && search_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= P1_IDLE;
      flush_q    <= '0;
      int_off_q  <= '0;
      dec_idx_q  <= '0;
      dec_frac_q <= '0;
    end else if (decide) begin
      state_q    <= P1_FLUSH;
      // butterflies of a loan may still be in flight
      flush_q    <= (decode_run || lent_q || lend_drain_q != '0) ? FlushW'(FlushClocks) : '0;
      dec_idx_q  <= peak_idx;
      dec_frac_q <= peak_frac;
    end else begin
      case (state_q)
        P1_IDLE: begin
        end
        P1_FLUSH: begin
          if (flush_q != '0) begin
            flush_q <= flush_q - 1'b1;
          end else begin
            state_q <= P1_LOAD;
          end
        end
        P1_LOAD: begin
          if (aux_start) begin
            state_q <= P1_XFORM;
          end
        end
        P1_XFORM: begin
          if (search_start) begin
            state_q <= P1_SEARCH;
          end
        end
        P1_SEARCH: begin
          if (decode_start) begin
            state_q   <= P1_DECODE;
            int_off_q <= search_shift;
          end
        end
        default: begin
          if (decode_done) begin
            state_q <= P1_IDLE;
          end
        end
      endcase
    end
  end

  assign load_first = dec_idx_q[HistoryIdxW-1:0] - HistoryIdxW'(PartABack);
  assign load_frac  = dec_frac_q;

  // ===========================================================================
  // Aux transform loan
  // ===========================================================================
  logic lend;
  logic lend_abort;

  // A peak decision takes the transform back at once and flushes it.
  assign lend = aux_req_i.req && !decide && (lent_q || (state_q == P1_IDLE));
  assign lend_abort = lent_q && decide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_q       <= 1'b0;
      lend_drain_q <= '0;
    end else begin
      lent_q <= lend;
      if (lent_q && !lend) begin
        lend_drain_q <= FlushW'(FlushClocks);
      end else if (lend_drain_q != '0) begin
        lend_drain_q <= lend_drain_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Aux transform, integer search and decode
  // ===========================================================================
  logic aux_rd_valid_in;
  logic [Log2N-1:0] aux_rd_bin;
  logic aux_rd_valid;
  logic signed [SmpW-1:0] aux_rd_re;
  logic signed [SmpW-1:0] aux_rd_im;
  logic search_rd_valid;
  logic [Log2N-1:0] search_rd_bin;
  logic decode_rd_valid;
  logic [Log2N-1:0] decode_rd_bin;

  assign aux_rd_valid_in = search_rd_valid || decode_rd_valid;
  assign aux_rd_bin      = search_rd_valid ? search_rd_bin : decode_rd_bin;

  logic aux_clr;
  logic aux_flush;
  logic aux_load_valid;
  logic [Log2N-1:0] aux_load_pos;
  logic signed [1:0][SmpW-1:0] aux_load_re;
  logic signed [1:0][SmpW-1:0] aux_load_im;
  logic aux_start_in;
  logic aux_rd_valid_mux;
  logic [Log2N-1:0] aux_rd_bin_mux;

  assign aux_clr          = lend ? aux_req_i.clr : load_start;
  assign aux_flush        = flush || lend_abort || (lend && aux_req_i.flush);
  assign aux_load_valid   = lend ? aux_req_i.load_valid : load_valid;
  assign aux_load_pos     = lend ? aux_req_i.load_pos : load_pos;
  assign aux_load_re      = lend ? aux_req_i.load_re : load_re;
  assign aux_load_im      = lend ? aux_req_i.load_im : load_im;
  assign aux_start_in     = lend ? aux_req_i.start : aux_start;
  assign aux_rd_valid_mux = lend ? aux_req_i.rd_valid : aux_rd_valid_in;
  assign aux_rd_bin_mux   = lend ? aux_req_i.rd_bin : aux_rd_bin;

  zb_p1_aux u_aux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (aux_clr),
      .flush_i     (aux_flush),
      .load_valid_i(aux_load_valid),
      .load_pos_i  (aux_load_pos),
      .load_re_i   (aux_load_re),
      .load_im_i   (aux_load_im),
      .start_i     (aux_start_in),
      .done_o      (aux_done),
      .busy_o      (aux_busy),
      .rd_valid_i  (aux_rd_valid_mux),
      .rd_bin_i    (aux_rd_bin_mux),
      .rd_valid_o  (aux_rd_valid),
      .rd_re_o     (aux_rd_re),
      .rd_im_o     (aux_rd_im)
  );

  zb_p1_int_search u_search (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .prepare_i  (aux_start),
      .start_i    (search_start),
      .flush_i    (flush),
      .range_i    (cfg_i.p1_range),
      .cds_start_o(search_cds_start),
      .cds_first_o(search_cds_first),
      .cds_pop_o  (search_cds_pop),
      .cds_valid_i(cds_valid),
      .cds_bit_i  (cds_bit),
      .rd_valid_o (search_rd_valid),
      .rd_bin_o   (search_rd_bin),
      .rd_valid_i (aux_rd_valid && (state_q == P1_SEARCH)),
      .rd_re_i    (aux_rd_re),
      .rd_im_i    (aux_rd_im),
      .done_o     (search_done),
      .shift_o    (search_shift)
  );

  logic [2:0] s1_value;
  logic [3:0] s2_value;
  logic [MetricW-1:0] s1_metric;
  logic [MetricW-1:0] s2_metric;

  zb_p1_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (decode_start),
      .flush_i        (flush),
      .shift_i        (search_shift),
      .cds_start_o    (decode_cds_start),
      .cds_pop_o      (decode_cds_pop),
      .cds_valid_i    (cds_valid),
      .cds_bit_i      (cds_bit),
      .group_start_o  (group_start),
      .group_take_o   (group_take),
      .group_valid_i  (group_valid),
      .group_idx_i    (group_idx),
      .group_mss_i    (group_mss),
      .group_pattern_i(group_pattern),
      .rd_valid_o     (decode_rd_valid),
      .rd_bin_o       (decode_rd_bin),
      .rd_valid_i     (aux_rd_valid && (state_q == P1_DECODE)),
      .rd_re_i        (aux_rd_re),
      .rd_im_i        (aux_rd_im),
      .done_o         (decode_done),
      .s1_o           (s1_value),
      .s2_o           (s2_value),
      .s1_metric_o    (s1_metric),
      .s2_metric_o    (s2_metric)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic p1_valid_q;
  zb_p1_res_t p1_q;

  // decision window, whose end releases the held result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q      <= '0;
      result_held_q <= 1'b0;
    end else begin
      if (decide) begin
        window_q <= WindowW'(WindowClocks);
      end else if (window_q != '0) begin
        window_q <= window_q - 1'b1;
      end
      if (decide || window_q == WindowW'(1)) begin
        result_held_q <= 1'b0;
      end else if (decode_done) begin
        result_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_q       <= '0;
    end else begin
      p1_valid_q <= result_held_q && (window_q == WindowW'(1)) && !decide;
      if (decode_done) begin
        p1_q.end_idx  <= dec_idx_q + 1'b1;
        p1_q.s1       <= s1_value;
        p1_q.s2       <= s2_value;
        p1_q.int_off  <= int_off_q;
        p1_q.frac_off <= dec_frac_q;
        p1_q.metric   <= (s1_metric < s2_metric) ? s1_metric : s2_metric;
        p1_q.ok       <= (s1_metric >= cfg_i.s_threshold) && (s2_metric >= cfg_i.s_threshold);
      end
    end
  end

  assign frac_valid_o = p1_valid_q;
  assign frac_o       = dec_frac_q;
  assign p1_valid_o   = p1_valid_q;
  assign p1_o         = p1_q;

  // ===========================================================================
  // Peak decision
  // ===========================================================================
  assign peak_valid_o = decide;
  assign peak_end_o   = peak_idx + 1'b1;

  always_comb begin
    aux_rsp_o          = '0;
    aux_rsp_o.gnt      = lend;
    aux_rsp_o.recall   = lend_abort;
    aux_rsp_o.done     = aux_done && lent_q;
    aux_rsp_o.rd_valid = aux_rd_valid && lent_q;
    if (lent_q) begin
      aux_rsp_o.rd_re = aux_rd_re;
      aux_rsp_o.rd_im = aux_rd_im;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(td_strobe_gap, td_valid_i |=> !td_valid_i [* 4])
  `ZB_ASSERT(one_result_per_decision, decode_done |-> state_q == P1_DECODE)
  `ZB_ASSERT(decode_in_window, decode_done |-> window_q > WindowW'(1) && !result_held_q)
  `ZB_ASSERT(load_after_drain, load_start |-> !aux_busy && !load_busy)
  `ZB_ASSERT(aux_idle_at_start, aux_start |-> !aux_busy)
  `ZB_ASSERT(lend_only_idle, lend |-> state_q == P1_IDLE)
  `ZB_ASSERT(lend_no_decode_load, lent_q |-> !load_valid && !aux_start)
  `ZB_ASSERT(lend_abort_drops, lend_abort |=> !lent_q)
  `ZB_ASSERT_KNOWN(lend_known, lend)
  `ZB_ASSERT(bin_readers_exclusive, !(search_rd_valid && decode_rd_valid))
  `ZB_ASSERT_KNOWN(frac_valid_known, frac_valid_o)
  `ZB_ASSERT_KNOWN(p1_valid_known, p1_valid_o)
  `ZB_ASSERT_KNOWN(peak_valid_known, peak_valid_o)

endmodule
