// =============================================================================
// zb_frame_fsm_formal.sv : legal state harness of the frame state machine
// =============================================================================

module zb_frame_fsm_formal
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 run_i,
    input logic [        3:0]   p1_miss_max_i,
    input zb_bank_t [      1:0] bank_i,
    input logic                 committed_valid_i,
    input logic                 committed_idx_i,
    input logic                 commit_done_i,
    input logic                 shadow_i,
    input logic                 p1_valid_i,
    input zb_p1_res_t           p1_i,
    input logic                 peak_valid_i,
    input logic [  SidxW-1:0]   peak_end_i,
    input logic                 loss_i,
    input logic                 guard_valid_i,
    input zb_guard_res_t        guard_i,
    input logic                 plan_ready_i,
    input logic                 tick_valid_i,
    input zb_tick_t             tick_i
);

  logic                        search_en;
  logic                        frac_en;
  logic                        acq_start;
  zb_p1_res_t                  acq_p1;
  logic                        timer_stop;
  logic                        anchor_valid;
  logic            [SidxW-1:0] anchor_end;
  logic                        anchor_keep;
  logic                        plan_valid;
  zb_sym_desc_t                plan;
  logic                        int_valid;
  logic signed     [      7:0] int_off;
  logic                        fft_hold;
  logic                        fft_drop;
  logic                        fft_eof;
  zb_frame_state_e             state;
  logic                        lock;
  logic                        param_needed;
  logic                        active_bank;
  logic                        active_valid;
  logic            [      1:0] bank_busy;
  zb_fft_size_e                fft;
  zb_guard_e                   guard;
  logic                        miso;
  logic                        fef;
  logic            [ FrmW-1:0] frame_idx;
  logic                        ev_p1_low;
  logic                        ev_p1_miss;
  logic                        ev_guard_fail;
  logic                        ev_unsupported;
  logic                        ev_param_needed;
  logic                        ev_fef;
  logic                        ev_frame;

  zb_frame_fsm u_fsm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_i            (run_i),
      .p1_miss_max_i    (p1_miss_max_i),
      .bank_i           (bank_i),
      .committed_valid_i(committed_valid_i),
      .committed_idx_i  (committed_idx_i),
      .commit_done_i    (commit_done_i),
      .shadow_i         (shadow_i),
      .search_en_o      (search_en),
      .frac_en_o        (frac_en),
      .p1_valid_i       (p1_valid_i),
      .p1_i             (p1_i),
      .peak_valid_i     (peak_valid_i),
      .peak_end_i       (peak_end_i),
      .loss_i           (loss_i),
      .acq_start_o      (acq_start),
      .acq_p1_o         (acq_p1),
      .timer_stop_o     (timer_stop),
      .anchor_valid_o   (anchor_valid),
      .anchor_end_o     (anchor_end),
      .anchor_keep_o    (anchor_keep),
      .guard_valid_i    (guard_valid_i),
      .guard_i          (guard_i),
      .plan_valid_o     (plan_valid),
      .plan_ready_i     (plan_ready_i),
      .plan_o           (plan),
      .tick_valid_i     (tick_valid_i),
      .tick_i           (tick_i),
      .int_valid_o      (int_valid),
      .int_off_o        (int_off),
      .fft_hold_o       (fft_hold),
      .fft_drop_o       (fft_drop),
      .fft_eof_o        (fft_eof),
      .state_o          (state),
      .lock_o           (lock),
      .param_needed_o   (param_needed),
      .active_bank_o    (active_bank),
      .active_valid_o   (active_valid),
      .bank_busy_o      (bank_busy),
      .fft_o            (fft),
      .guard_o          (guard),
      .miso_o           (miso),
      .fef_o            (fef),
      .frame_idx_o      (frame_idx),
      .ev_p1_low_o      (ev_p1_low),
      .ev_p1_miss_o     (ev_p1_miss),
      .ev_guard_fail_o  (ev_guard_fail),
      .ev_unsupported_o (ev_unsupported),
      .ev_param_needed_o(ev_param_needed),
      .ev_fef_o         (ev_fef),
      .ev_frame_o       (ev_frame)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Previous clock
  // ===========================================================================
  logic run_q;
  logic flush;
  logic flush_q;

  assign flush = acq_start || timer_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b1;
      flush_q <= 1'b0;
    end else begin
      run_q   <= run_i;
      flush_q <= flush;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_stop_to_idle :
  assert property (@(posedge clk_i) !rst_ni || run_q || state == FS_IDLE);
  a_lock_in_frame :
  assert property (@(posedge clk_i) !rst_ni || !lock || state == FS_GUARD || state == FS_TRACK);
  a_param_needed_in_track :
  assert property (@(posedge clk_i) !rst_ni || !param_needed || state == FS_TRACK);
  a_fef_in_frame :
  assert property (@(posedge clk_i) !rst_ni || !fef || state == FS_GUARD || state == FS_TRACK);
  a_plan_in_track :
  assert property (@(posedge clk_i) !rst_ni || !plan_valid || state == FS_TRACK || flush);
  a_plan_deliver_not_p1 :
  assert property (@(posedge clk_i) !rst_ni || !(plan_valid && plan.deliver) ||
                   plan.slot != SLOT_P1);
  a_acq_and_stop :
  assert property (@(posedge clk_i) !rst_ni || !(acq_start && timer_stop));
  a_anchor_with_stop :
  assert property (@(posedge clk_i) !rst_ni || !anchor_valid || (timer_stop && state == FS_GUARD));
  a_keep_with_anchor :
  assert property (@(posedge clk_i) !rst_ni || !anchor_keep || anchor_valid);
  a_search_in_search :
  assert property (@(posedge clk_i) !rst_ni || state != FS_SEARCH || search_en);
  // A stop in TRACK leaves the hold up through the flush pulse and its drop
  a_hold_in_frame :
  assert property (@(posedge clk_i) !rst_ni || !fft_hold || state == FS_GUARD ||
                   state == FS_TRACK || flush || flush_q);
  a_frac_in_search :
  assert property (@(posedge clk_i) !rst_ni || !frac_en || state == FS_SEARCH);

endmodule
