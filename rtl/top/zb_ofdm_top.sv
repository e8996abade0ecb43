// =============================================================================
// zb_ofdm_top.sv : Zabrze-OFDM inner receiver top level
// =============================================================================

module zb_ofdm_top
  import zb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // samples from the down-converter
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [   2*InW-1:0] s_axis_tdata_i,
    // soft bits to the deinterleaver
    output logic                m_axis_tvalid_o,
    input  logic                m_axis_tready_i,
    output logic [  2*LlrW-1:0] m_axis_tdata_o,
    output logic [OutUserW-1:0] m_axis_tuser_o,
    output logic                m_axis_tlast_o,
    // APB4 configuration
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Resets
  // ===========================================================================
  logic rst_n;
  logic dp_rst_n;
  logic dp_rst_req_n;
  logic soft_rst;

  zb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // soft_rst comes straight from a register flop, so the AND cannot glitch
  assign dp_rst_req_n = rst_n && !soft_rst;

  zb_rst_sync u_dp_rst_sync (
      .clk_i (clk_i),
      .rst_ni(dp_rst_req_n),
      .rst_no(dp_rst_n)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================
  zb_cfg_t                    cfg;
  logic                       tbl_wr_valid;
  zb_tbl_wr_t                 tbl_wr;

  logic                       in_valid;
  zb_in_sample_t              in_sample;
  logic                       td_valid;
  zb_td_t                     td;
  logic                       fft_td_valid;
  zb_td_t                     fft_td;

  logic          [RatioW-1:0] ratio;
  logic                       ratio_load;
  logic signed   [  NcoW-1:0] nco_freq;
  logic                       nco_load;

  logic                       search_en;
  logic                       frac_en;
  logic                       frac_valid;
  logic signed   [PhaseW-1:0] frac;
  logic                       p1_valid;
  zb_p1_res_t                 p1;

  logic                       acq_start;
  zb_p1_res_t                 acq_p1;
  logic                       timer_stop;
  logic                       peak_valid;
  logic          [ SidxW-1:0] peak_end;
  logic                       anchor_valid;
  logic          [ SidxW-1:0] anchor_end;
  logic                       anchor_keep;
  zb_fft_size_e               anchor_fft;
  zb_guard_e                  anchor_guard;
  logic                       guard_valid;
  zb_guard_res_t              guard;
  logic                       plan_valid;
  logic                       plan_ready;
  zb_sym_desc_t               plan;
  logic                       tick_valid;
  zb_tick_t                   tick;
  logic                       win_valid;
  zb_win_cmd_t                win;
  logic                       dp_valid;
  zb_dp_tap_t                 dp;
  zb_aux_req_t                aux_req;
  zb_aux_rsp_t                aux_rsp;

  logic                       int_valid;
  logic signed   [       7:0] int_off;

  logic                       fft_hold;
  logic                       fft_drop;
  logic                       fft_eof;
  logic                       overflow;
  logic                       sat;
  logic                       fd_valid;
  logic                       fd_ready;
  zb_fd_beat_t                fd;
  logic                       tag_valid;
  zb_car_tag_t                tag;

  logic                       diff_valid;
  zb_diff_t                   diff;
  logic                       cpe_valid;
  zb_cpe_t                    cpe;

  logic                       cell_valid;
  logic                       cell_ready;
  zb_cell_beat_t              cell_beat;

  logic                       eq_valid;
  logic                       eq_ready;
  zb_out_data_t               eq_data;
  zb_out_user_t               eq_user;
  logic                       eq_last;
  logic                       err_valid;
  zb_err_t                    err;

  zb_out_data_t               out_data;
  zb_out_user_t               out_user;

  // ===========================================================================
  // Input port
  // ===========================================================================
  // tready follows the datapath reset, so no sample enters logic in reset
  assign s_axis_tready_o = dp_rst_n;
  assign in_valid = s_axis_tvalid_i && dp_rst_n;
  assign in_sample.re = s_axis_tdata_i[InW-1:0];
  assign in_sample.im = s_axis_tdata_i[2*InW-1:InW];

  // ===========================================================================
  // Units
  // ===========================================================================
  zb_input_cond u_input_cond (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_n),
      .in_valid_i  (in_valid),
      .in_sample_i (in_sample),
      .ratio_i     (ratio),
      .ratio_load_i(ratio_load),
      .nco_freq_i  (nco_freq),
      .nco_load_i  (nco_load),
      .td_valid_o  (td_valid),
      .td_o        (td)
  );

  zb_p1_detect u_p1_detect (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .cfg_i         (cfg),
      .tbl_wr_valid_i(tbl_wr_valid),
      .tbl_wr_i      (tbl_wr),
      .td_valid_i    (td_valid),
      .td_i          (td),
      .search_en_i   (search_en),
      .frac_valid_o  (frac_valid),
      .frac_o        (frac),
      .peak_valid_o  (peak_valid),
      .peak_end_o    (peak_end),
      .p1_valid_o    (p1_valid),
      .p1_o          (p1),
      .aux_req_i     (aux_req),
      .aux_rsp_o     (aux_rsp)
  );

  // status for the frame controller
  zb_win_stat_t   win_stat;
  zb_track_stat_t track_stat;
  logic           timing_settled;

  zb_window_ctrl u_window_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .cfg_i         (cfg),
      .td_valid_i    (td_valid),
      .td_i          (td),
      .acq_start_i   (acq_start),
      .acq_p1_i      (acq_p1),
      .timer_stop_i  (timer_stop),
      .anchor_valid_i(anchor_valid),
      .anchor_end_i  (anchor_end),
      .anchor_keep_i (anchor_keep),
      .anchor_fft_i  (anchor_fft),
      .anchor_guard_i(anchor_guard),
      .guard_valid_o (guard_valid),
      .guard_o       (guard),
      .plan_valid_i  (plan_valid),
      .plan_ready_o  (plan_ready),
      .plan_i        (plan),
      .tick_valid_o  (tick_valid),
      .tick_o        (tick),
      .win_valid_o   (win_valid),
      .win_o         (win),
      .fft_td_valid_o(fft_td_valid),
      .fft_td_o      (fft_td),
      .dp_valid_i    (dp_valid),
      .dp_i          (dp),
      .aux_o         (aux_req),
      .aux_i         (aux_rsp),
      .settled_i     (timing_settled),
      .stat_o        (win_stat)
  );

  zb_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_n),
      .td_valid_i (fft_td_valid),
      .td_i       (fft_td),
      .win_valid_i(win_valid),
      .win_i      (win),
      .hold_i     (fft_hold),
      .drop_i     (fft_drop),
      .eof_i      (fft_eof),
      .fd_valid_o (fd_valid),
      .fd_ready_i (fd_ready),
      .fd_o       (fd),
      .overflow_o (overflow),
      .sat_o      (sat)
  );

  zb_pilot_track u_pilot_track (
      .clk_i           (clk_i),
      .rst_ni          (dp_rst_n),
      .cfg_i           (cfg),
      .fd_valid_i      (fd_valid),
      .fd_ready_i      (fd_ready),
      .fd_i            (fd),
      .tag_valid_i     (tag_valid),
      .tag_i           (tag),
      .diff_valid_i    (diff_valid),
      .diff_i          (diff),
      .cpe_valid_o     (cpe_valid),
      .cpe_o           (cpe),
      .frac_valid_i    (frac_valid),
      .frac_i          (frac),
      .frac_en_i       (frac_en),
      .int_valid_i     (int_valid),
      .int_off_i       (int_off),
      .acq_start_i     (acq_start),
      .tick_valid_i    (tick_valid),
      .tick_i          (tick),
      .ratio_o         (ratio),
      .ratio_load_o    (ratio_load),
      .nco_freq_o      (nco_freq),
      .nco_load_o      (nco_load),
      .stat_o          (track_stat),
      .timing_settled_o(timing_settled)
  );

  zb_chan_est u_chan_est (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .cfg_i         (cfg),
      .tbl_wr_valid_i(tbl_wr_valid),
      .tbl_wr_i      (tbl_wr),
      .fd_valid_i    (fd_valid),
      .fd_ready_o    (fd_ready),
      .fd_i          (fd),
      .tag_valid_o   (tag_valid),
      .tag_o         (tag),
      .diff_valid_o  (diff_valid),
      .diff_o        (diff),
      .cpe_valid_i   (cpe_valid),
      .cpe_i         (cpe),
      .cell_valid_o  (cell_valid),
      .cell_ready_i  (cell_ready),
      .cell_o        (cell_beat),
      .dp_valid_o    (dp_valid),
      .dp_o          (dp)
  );

  zb_eq_demap u_eq_demap (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_n),
      .cfg_i       (cfg),
      .cell_valid_i(cell_valid),
      .cell_ready_o(cell_ready),
      .cell_i      (cell_beat),
      .out_valid_o (eq_valid),
      .out_ready_i (eq_ready),
      .out_data_o  (eq_data),
      .out_user_o  (eq_user),
      .out_last_o  (eq_last),
      .err_valid_o (err_valid),
      .err_o       (err)
  );

  zb_frame_ctrl u_frame_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dp_rst_ni     (dp_rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .cfg_o         (cfg),
      .tbl_wr_valid_o(tbl_wr_valid),
      .tbl_wr_o      (tbl_wr),
      .soft_rst_o    (soft_rst),
      .search_en_o   (search_en),
      .frac_en_o     (frac_en),
      .p1_valid_i    (p1_valid),
      .p1_i          (p1),
      .peak_valid_i  (peak_valid),
      .peak_end_i    (peak_end),
      .td_valid_i    (td_valid),
      .acq_start_o   (acq_start),
      .acq_p1_o      (acq_p1),
      .timer_stop_o  (timer_stop),
      .anchor_valid_o(anchor_valid),
      .anchor_end_o  (anchor_end),
      .anchor_keep_o (anchor_keep),
      .anchor_fft_o  (anchor_fft),
      .anchor_guard_o(anchor_guard),
      .guard_valid_i (guard_valid),
      .guard_i       (guard),
      .win_stat_i    (win_stat),
      .plan_valid_o  (plan_valid),
      .plan_ready_i  (plan_ready),
      .plan_o        (plan),
      .tick_valid_i  (tick_valid),
      .tick_i        (tick),
      .int_valid_o   (int_valid),
      .int_off_o     (int_off),
      .track_stat_i  (track_stat),
      .fft_hold_o    (fft_hold),
      .fft_drop_o    (fft_drop),
      .fft_eof_o     (fft_eof),
      .overflow_i    (overflow),
      .sat_i         (sat),
      .err_valid_i   (err_valid),
      .err_i         (err)
  );

  // ===========================================================================
  // Output port
  // ===========================================================================
  zb_out_stage u_out_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .dp_rst_i   (!dp_rst_n),
      .in_valid_i (eq_valid),
      .in_ready_o (eq_ready),
      .in_data_i  (eq_data),
      .in_user_i  (eq_user),
      .in_last_i  (eq_last),
      .out_valid_o(m_axis_tvalid_o),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (out_data),
      .out_user_o (out_user),
      .out_last_o (m_axis_tlast_o)
  );

  assign m_axis_tdata_o = out_data;
  assign m_axis_tuser_o = out_user;

  // ===========================================================================
  // Port assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [2*LlrW+OutUserW:0] m_beat;
  logic                     m_new;
  logic                     m_stall_q;
  logic                     dp_rst_q;
  logic                     dp_rst_held;
  logic                     soft_closed_q;

  assign m_beat      = {m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o};
  assign m_new       = m_axis_tvalid_o && !m_stall_q;
  assign dp_rst_held = !dp_rst_n && dp_rst_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      m_stall_q     <= 1'b0;
      dp_rst_q      <= 1'b1;
      soft_closed_q <= 1'b0;
    end else begin
      m_stall_q <= m_axis_tvalid_o && !m_axis_tready_i;
      dp_rst_q  <= !dp_rst_n;

      // a last beat in soft reset ends the old traffic
      if (dp_rst_n) begin
        soft_closed_q <= 1'b0;
      end else if (m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o) begin
        soft_closed_q <= 1'b1;
      end
    end
  end
`endif

  // hard reset
  `ZB_ASSERT_RESET_LOW(top_s_ready_in_reset, s_axis_tready_o)
  `ZB_ASSERT_RESET_LOW(top_m_valid_in_reset, m_axis_tvalid_o)
  `ZB_ASSERT_RESET_LOW(top_pready_in_reset, pready_o)
  `ZB_ASSERT_RESET_LOW(top_irq_in_reset, irq_o)

  // s_axis
  `ZB_ASSERT_NEVER(top_s_ready_in_soft_reset, (soft_rst || !dp_rst_n) && s_axis_tready_o)

  // m_axis
  `ZB_ASSERT_HOLD(top_m_hold, m_axis_tvalid_o, m_axis_tready_i, m_beat)

  // Once the soft reset has been in effect for a clock, a new beat can only be
  // the terminating beat.
  `ZB_ASSERT(top_m_soft_term_only, dp_rst_held && m_new |-> m_axis_tlast_o && out_user.aborted)
  `ZB_ASSERT_NEVER(top_m_valid_after_term, soft_closed_q && !dp_rst_n && m_axis_tvalid_o)

  // APB
  `ZB_ASSERT_NEVER(top_pslverr_outside_access, pslverr_o && !(psel_i && penable_i && pready_o))

endmodule
