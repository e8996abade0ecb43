// =============================================================================
// zb_frame_ctrl.sv : registers, tables, frame state machine and MER
// =============================================================================

module zb_frame_ctrl
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // register file and tables
    input logic dp_rst_ni,  // state machine, cleared by soft reset too
    // APB4
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pslverr_o,
    output logic irq_o,
    // configuration and tables
    output zb_cfg_t cfg_o,
    output logic tbl_wr_valid_o,
    output zb_tbl_wr_t tbl_wr_o,
    output logic soft_rst_o,
    // P1 detector
    output logic search_en_o,
    output logic frac_en_o,
    input logic p1_valid_i,
    input zb_p1_res_t p1_i,
    input logic peak_valid_i,
    input logic [SidxW-1:0] peak_end_i,
    input logic td_valid_i,
    // window control
    output logic acq_start_o,
    output zb_p1_res_t acq_p1_o,
    output logic timer_stop_o,
    output logic anchor_valid_o,
    output logic [SidxW-1:0] anchor_end_o,
    output logic anchor_keep_o,
    output zb_fft_size_e anchor_fft_o,
    output zb_guard_e anchor_guard_o,
    input logic guard_valid_i,
    input zb_guard_res_t guard_i,
    input zb_win_stat_t win_stat_i,
    output logic plan_valid_o,
    input logic plan_ready_i,
    output zb_sym_desc_t plan_o,
    input logic tick_valid_i,
    input zb_tick_t tick_i,
    // pilot tracking
    output logic int_valid_o,
    output logic signed [7:0] int_off_o,
    input zb_track_stat_t track_stat_i,
    // FFT
    output logic fft_hold_o,
    output logic fft_drop_o,
    output logic fft_eof_o,
    input logic overflow_i,
    input logic sat_i,
    // equalizer
    input logic err_valid_i,
    input zb_err_t err_i
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  zb_cfg_t                        apb_cfg;
  zb_bank_t        [         1:0] banks;
  logic            [        31:0] status;
  logic            [        31:0] bank_status;
  logic            [        31:0] irq_status;
  logic            [  NumIrq-1:0] irq_mask;
  logic            [        31:0] p1_last          [           3];
  logic            [        31:0] cnt              [      NumCnt];
  logic            [        31:0] mer_last;
  logic            [        31:0] mer_ptr;
  logic            [        31:0] mer_hist         [MerHistDepth];
  logic            [        31:0] bank_rdata;
  logic            [        31:0] stat             [     NumStat];
  logic                           shadow_busy;

  logic                           irq_clear;
  logic            [  NumIrq-1:0] irq_clear_bits;
  logic                           cnt_clear;
  logic                           commit;
  logic                           bank_wr;
  logic            [RegAddrW-1:0] bank_addr;
  logic            [        31:0] bank_wdata;
  logic            [        31:0] bank_wmask;
  logic                           tbl_req;
  zb_tbl_e                        tbl_id;
  logic            [TblAddrW-1:0] tbl_word;
  logic            [        31:0] tbl_data;
  logic                           apb_err;

  logic                           shadow;
  logic                           committed_valid;
  logic                           committed_idx;
  logic                           commit_done;
  logic                           commit_reject;

  zb_frame_state_e                state;
  logic                           lock;
  logic                           param_needed;
  logic                           active_bank;
  logic                           active_valid;
  logic            [         1:0] bank_busy;
  zb_fft_size_e                   frame_fft;
  zb_guard_e                      frame_guard;
  logic                           frame_miso;
  logic                           frame_fef;
  logic            [    FrmW-1:0] frame_idx;
  logic                           ev_p1_low;
  logic                           ev_p1_miss;
  logic                           ev_guard_fail;
  logic                           ev_unsupported;
  logic                           ev_param_needed;
  logic                           ev_lock_gained;
  logic                           ev_lock_lost;
  logic                           ev_frame;
  logic                           ev_fef;
  logic                           ev_loss;
  logic                           ev_int_slip;
  logic                           ev_profile;
  logic                           ev_profile_abort;

  // ===========================================================================
  // Register file
  // ===========================================================================
  zb_frame_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .status_i        (status),
      .bank_status_i   (bank_status),
      .irq_status_i    (irq_status),
      .p1_last_i       (p1_last),
      .cnt_i           (cnt),
      .mer_last_i      (mer_last),
      .mer_ptr_i       (mer_ptr),
      .mer_hist_i      (mer_hist),
      .bank_rdata_i    (bank_rdata),
      .stat_i          (stat),
      .shadow_busy_i   (shadow_busy),
      .cfg_o           (apb_cfg),
      .soft_rst_o      (soft_rst_o),
      .irq_mask_o      (irq_mask),
      .irq_clear_o     (irq_clear),
      .irq_clear_bits_o(irq_clear_bits),
      .cnt_clear_o     (cnt_clear),
      .commit_o        (commit),
      .bank_wr_o       (bank_wr),
      .bank_addr_o     (bank_addr),
      .bank_wdata_o    (bank_wdata),
      .bank_wmask_o    (bank_wmask),
      .tbl_req_o       (tbl_req),
      .tbl_id_o        (tbl_id),
      .tbl_word_o      (tbl_word),
      .tbl_data_o      (tbl_data),
      .apb_err_o       (apb_err)
  );

  // PPROT carries no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  always_comb begin
    cfg_o      = apb_cfg;
    cfg_o.bank = banks;
  end

  // ===========================================================================
  // Banks and tables
  // ===========================================================================
  zb_frame_bank u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bank_wr_i        (bank_wr),
      .bank_addr_i      (bank_addr),
      .bank_wdata_i     (bank_wdata),
      .bank_wmask_i     (bank_wmask),
      .bank_rdata_o     (bank_rdata),
      .commit_i         (commit),
      .bank_o           (banks),
      .shadow_o         (shadow),
      .committed_valid_o(committed_valid),
      .committed_idx_o  (committed_idx),
      .bank_status_o    (bank_status),
      .commit_done_o    (commit_done),
      .commit_reject_o  (commit_reject)
  );

  assign shadow_busy = bank_busy[shadow];

  zb_frame_tbl u_tbl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_req_i     (tbl_req),
      .tbl_id_i      (tbl_id),
      .tbl_word_i    (tbl_word),
      .tbl_data_i    (tbl_data),
      .shadow_i      (shadow),
      .tbl_wr_valid_o(tbl_wr_valid_o),
      .tbl_wr_o      (tbl_wr_o)
  );

  // ===========================================================================
  // Frame state machine
  // ===========================================================================
  zb_frame_fsm u_fsm (
      .clk_i            (clk_i),
      .rst_ni           (dp_rst_ni),
      .run_i            (apb_cfg.run),
      .p1_miss_max_i    (apb_cfg.p1_miss_max),
      .bank_i           (banks),
      .committed_valid_i(committed_valid),
      .committed_idx_i  (committed_idx),
      .commit_done_i    (commit_done),
      .shadow_i         (shadow),
      .search_en_o      (search_en_o),
      .frac_en_o        (frac_en_o),
      .p1_valid_i       (p1_valid_i),
      .p1_i             (p1_i),
      .peak_valid_i     (peak_valid_i),
      .peak_end_i       (peak_end_i),
      .td_valid_i       (td_valid_i),
      .loss_i           (ev_loss),
      .acq_start_o      (acq_start_o),
      .acq_p1_o         (acq_p1_o),
      .timer_stop_o     (timer_stop_o),
      .anchor_valid_o   (anchor_valid_o),
      .anchor_end_o     (anchor_end_o),
      .anchor_keep_o    (anchor_keep_o),
      .guard_valid_i    (guard_valid_i),
      .guard_i          (guard_i),
      .plan_valid_o     (plan_valid_o),
      .plan_ready_i     (plan_ready_i),
      .plan_o           (plan_o),
      .tick_valid_i     (tick_valid_i),
      .tick_i           (tick_i),
      .int_valid_o      (int_valid_o),
      .int_off_o        (int_off_o),
      .fft_hold_o       (fft_hold_o),
      .fft_drop_o       (fft_drop_o),
      .fft_eof_o        (fft_eof_o),
      .state_o          (state),
      .lock_o           (lock),
      .param_needed_o   (param_needed),
      .active_bank_o    (active_bank),
      .active_valid_o   (active_valid),
      .bank_busy_o      (bank_busy),
      .fft_o            (frame_fft),
      .guard_o          (frame_guard),
      .miso_o           (frame_miso),
      .fef_o            (frame_fef),
      .frame_idx_o      (frame_idx),
      .ev_p1_low_o      (ev_p1_low),
      .ev_p1_miss_o     (ev_p1_miss),
      .ev_guard_fail_o  (ev_guard_fail),
      .ev_unsupported_o (ev_unsupported),
      .ev_param_needed_o(ev_param_needed),
      .ev_fef_o         (ev_fef),
      .ev_frame_o       (ev_frame)
  );

  // an anchor keeps the mode of the frame it ends
  assign anchor_fft_o   = frame_fft;
  assign anchor_guard_o = frame_guard;

  // datapath out of reset, seen through a flop of its own reset
  logic dp_active_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      dp_active_q <= 1'b0;
    end else begin
      dp_active_q <= 1'b1;
    end
  end

  // The hard-reset copy of CTRL.SOFT_RST blocks every report on a clocked
  // path, because the clear of the datapath flops reaches their outputs
  // through clear arcs late in the cycle of the write.
  logic events_on;

  assign events_on = dp_active_q && !soft_rst_o;

  // lock edges are found here, so a soft reset that clears the lock is seen
  logic lock_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_prev_q <= 1'b0;
    end else begin
      lock_prev_q <= lock;
    end
  end

  assign ev_lock_gained = lock && !lock_prev_q;
  assign ev_lock_lost   = !lock && lock_prev_q;

  always_comb begin
    status                       = '0;
    status[StatusLockBit]        = lock;
    status[StatusStateLsb+:2]    = state;
    status[StatusParamNeededBit] = param_needed;
    status[StatusSoftRstBit]     = !dp_active_q;
    status[StatusActiveBankBit]  = active_bank;
    status[StatusActiveValidBit] = active_valid;
    status[StatusShadowBankBit]  = shadow;
    status[StatusShadowBusyBit]  = shadow_busy;
    status[StatusFefBit]         = frame_fef;
    status[StatusFftLsb+:3]      = frame_fft;
    status[StatusGuardLsb+:3]    = frame_guard;
    status[StatusMisoBit]        = frame_miso;
    status[StatusFrameLsb+:FrmW] = frame_idx;
  end

  // ===========================================================================
  // Last P1 result
  // ===========================================================================
  logic       p1_seen_q;
  zb_p1_res_t p1_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_seen_q <= 1'b0;
      p1_last_q <= '0;
    end else if (p1_valid_i && events_on) begin
      p1_seen_q <= 1'b1;
      p1_last_q <= p1_i;
    end
  end

  always_comb begin
    p1_last[0]                      = '0;
    p1_last[0][P1LastS1Lsb+:3]      = p1_last_q.s1;
    p1_last[0][P1LastS2Lsb+:4]      = p1_last_q.s2;
    p1_last[0][P1LastIntLsb+:8]     = p1_last_q.int_off;
    p1_last[0][P1LastMetricLsb+:16] = p1_last_q.metric;
    p1_last[1]                      = '0;
    p1_last[1][P1LastFracLsb+:16]   = p1_last_q.frac_off;
    p1_last[1][P1LastOkBit]         = p1_last_q.ok;
    p1_last[1][P1LastValidBit]      = p1_seen_q;
    p1_last[2]                      = p1_last_q.end_idx;
  end

  // ===========================================================================
  // Window control and tracking status
  // ===========================================================================
  zb_win_stat_t       win_stat_q;
  logic signed  [7:0] slip_off_q;

  // reports from a datapath in soft reset are ignored like every other event
  assign ev_loss          = win_stat_i.lost && events_on;
  assign ev_profile       = win_stat_i.profile_done && events_on;
  assign ev_profile_abort = win_stat_i.profile_abort && events_on;
  assign ev_int_slip      = track_stat_i.int_slip && events_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_stat_q <= '0;
      slip_off_q <= '0;
    end else begin
      if (events_on) begin
        win_stat_q <= win_stat_i;
      end
      if (ev_int_slip) begin
        slip_off_q <= track_stat_i.int_off;
      end
    end
  end

  // the pulses of the copy are not read, the events above count them
  logic unused_stat_pulses;
  assign unused_stat_pulses = ^{win_stat_q.lost, win_stat_q.profile_done, win_stat_q.profile_abort};

  always_comb begin
    for (int i = 0; i < NumStat; i++) begin
      stat[i] = '0;
    end
    stat[0][WinFineLsb+:MoveW]    = win_stat_q.fine_timing;
    stat[0][WinFracLsb+:PhaseW]   = win_stat_q.frac_off;
    stat[1][WinGuardLsb+:MetricW] = win_stat_q.guard_metric;
    stat[2][WinFirstLsb+:MoveW]   = win_stat_q.path_first;
    stat[2][WinLastLsb+:MoveW]    = win_stat_q.path_last;
    stat[3][TrackIntLsb+:8]       = slip_off_q;
  end

  // ===========================================================================
  // MER, counters and interrupts
  // ===========================================================================
  zb_frame_mer u_mer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_valid_i(err_valid_i && events_on),
      .err_i      (err_i),
      .mer_last_o (mer_last),
      .mer_ptr_o  (mer_ptr),
      .mer_hist_o (mer_hist)
  );

  logic [NumCnt-1:0] cnt_event;
  logic              overflow;
  logic              sat;

  assign overflow = overflow_i && events_on;
  assign sat      = sat_i && events_on;

  always_comb begin
    cnt_event                    = '0;
    cnt_event[CNT_OVERFLOW]      = overflow;
    cnt_event[CNT_P1_LOW]        = ev_p1_low && events_on;
    cnt_event[CNT_P1_MISS]       = ev_p1_miss && events_on;
    cnt_event[CNT_GUARD_FAIL]    = ev_guard_fail && events_on;
    cnt_event[CNT_UNSUPPORTED]   = ev_unsupported && events_on;
    cnt_event[CNT_SAT]           = sat;
    cnt_event[CNT_COMMIT_REJECT] = commit_reject;
    cnt_event[CNT_PARAM_NEEDED]  = ev_param_needed && events_on;
    cnt_event[CNT_APB_ERR]       = apb_err;
    cnt_event[CNT_FRAMES]        = ev_frame && events_on;
    cnt_event[CNT_LOSS]          = ev_loss;
    cnt_event[CNT_INT_SLIP]      = ev_int_slip;
    cnt_event[CNT_FEF]           = ev_fef && events_on;
    cnt_event[CNT_PROFILES]      = ev_profile;
    cnt_event[CNT_PROFILE_ABORT] = ev_profile_abort;
  end

  zb_frame_cnt u_cnt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(cnt_clear),
      .event_i(cnt_event),
      .cnt_o  (cnt)
  );

  logic [NumIrq-1:0] irq_event;

  always_comb begin
    irq_event                    = '0;
    irq_event[IRQ_OVERFLOW]      = overflow;
    irq_event[IRQ_P1_LOW]        = ev_p1_low && events_on;
    irq_event[IRQ_P1_MISS]       = ev_p1_miss && events_on;
    irq_event[IRQ_GUARD_FAIL]    = ev_guard_fail && events_on;
    irq_event[IRQ_UNSUPPORTED]   = ev_unsupported && events_on;
    irq_event[IRQ_SAT]           = sat;
    irq_event[IRQ_COMMIT_REJECT] = commit_reject;
    irq_event[IRQ_PARAM_NEEDED]  = ev_param_needed && events_on;
    irq_event[IRQ_APB_ERR]       = apb_err;
    irq_event[IRQ_LOCK_GAINED]   = ev_lock_gained;
    irq_event[IRQ_LOCK_LOST]     = ev_lock_lost;
    irq_event[IRQ_COMMIT_DONE]   = commit_done;
    irq_event[IRQ_LOSS]          = ev_loss;
    irq_event[IRQ_INT_SLIP]      = ev_int_slip;
  end

  zb_frame_irq u_irq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (irq_event),
      .clear_i     (irq_clear),
      .clear_bits_i(irq_clear_bits),
      .mask_i      (irq_mask),
      .status_o    (irq_status),
      .irq_o       (irq_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(tbl_bank_is_shadow, tbl_wr_valid_o && !tbl_is_p1(tbl_wr_o.tbl
                                 ) |-> tbl_wr_o.bank == $past(shadow))

  // legal frame states
  `ZB_ASSERT(fsm_stop_to_idle, !apb_cfg.run |=> state == FS_IDLE)
  `ZB_ASSERT(fsm_param_needed_in_track, param_needed |-> state == FS_TRACK)
  `ZB_ASSERT(fsm_fef_in_frame, frame_fef |-> state == FS_GUARD || state == FS_TRACK)
  `ZB_ASSERT(fsm_search_in_search, state == FS_SEARCH |-> search_en_o)
  `ZB_ASSERT(fsm_frac_in_search, frac_en_o |-> state == FS_SEARCH)

endmodule
