// =============================================================================
// zb_frame_fsm.sv : frame state machine and its decisions
// =============================================================================

module zb_frame_fsm
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        run_i,
    input  logic            [      3:0] p1_miss_max_i,
    // banks
    input  zb_bank_t        [      1:0] bank_i,
    input  logic                        committed_valid_i,
    input  logic                        committed_idx_i,
    input  logic                        commit_done_i,
    input  logic                        shadow_i,
    // P1 detector
    output logic                        search_en_o,
    output logic                        frac_en_o,
    input  logic                        p1_valid_i,
    input  zb_p1_res_t                  p1_i,
    input  logic                        peak_valid_i,
    input  logic            [SidxW-1:0] peak_end_i,
    // time-domain sample strobe
    input  logic                        td_valid_i,
    // window control loss report
    input  logic                        loss_i,
    // window control
    output logic                        acq_start_o,
    output zb_p1_res_t                  acq_p1_o,
    output logic                        timer_stop_o,
    output logic                        anchor_valid_o,
    output logic            [SidxW-1:0] anchor_end_o,
    output logic                        anchor_keep_o,
    input  logic                        guard_valid_i,
    input  zb_guard_res_t               guard_i,
    output logic                        plan_valid_o,
    input  logic                        plan_ready_i,
    output zb_sym_desc_t                plan_o,
    input  logic                        tick_valid_i,
    input  zb_tick_t                    tick_i,
    // pilot tracking and FFT
    output logic                        int_valid_o,
    output logic signed     [      7:0] int_off_o,
    output logic                        fft_hold_o,
    output logic                        fft_drop_o,
    output logic                        fft_eof_o,
    // status
    output zb_frame_state_e             state_o,
    output logic                        lock_o,
    output logic                        param_needed_o,
    output logic                        active_bank_o,
    output logic                        active_valid_o,
    output logic            [      1:0] bank_busy_o,
    output zb_fft_size_e                fft_o,
    output zb_guard_e                   guard_o,
    output logic                        miso_o,
    output logic                        fef_o,
    output logic            [ FrmW-1:0] frame_idx_o,
    // events
    output logic                        ev_p1_low_o,
    output logic                        ev_p1_miss_o,
    output logic                        ev_guard_fail_o,
    output logic                        ev_unsupported_o,
    output logic                        ev_param_needed_o,
    output logic                        ev_fef_o,
    output logic                        ev_frame_o
);

  `include "zb_assert.svh"

  localparam logic [SidxW-1:0] P1TimingErr = 32'd32;  // samples beyond the guard

  // ===========================================================================
  // State
  // ===========================================================================
  zb_frame_state_e        state_q;
  zb_fft_size_e           fft_q;
  logic             [2:0] s2_mode_q;
  logic                   miso_q;
  zb_guard_e              guard_q;
  logic                   fef_q;
  logic                   fef_timed_q;
  logic                   fef_anchor_q;
  logic                   fef_retime_q;
  logic                   fef_trial_q;
  logic                   anchor_q;
  logic                   anchor_wait_q;
  logic                   restore_q;
  logic                   restored_q;
  logic                   acq_start_q;
  zb_p1_res_t             acq_p1_q;
  logic                   timer_stop_q;
  logic                   int_valid_q;
  logic                   drop_next_q;
  logic                   eof_next_q;
  logic                   fft_drop_q;
  logic                   fft_eof_q;
  logic                   lock_q;

  zb_frame_action_e       action;
  logic                   track;
  logic                   guard_found;
  logic                   flush;

  assign track = (state_q == FS_TRACK);
  assign guard_found = (state_q == FS_GUARD) && guard_valid_i && guard_i.found && run_i;
  assign flush = acq_start_q || timer_stop_q;

  // ===========================================================================
  // P1 checks, grids and plan
  // ===========================================================================
  logic                   p1_valid;
  zb_p1_res_t             p1;
  logic                   peak_valid;
  logic       [SidxW-1:0] peak_end;
  logic                   p1_in_window;
  logic                   miss_due;
  logic                   anchor_due;
  logic                   p1_window;
  logic                   p1_hold;
  logic       [SidxW-1:0] pred_end;
  logic       [      3:0] miss_count;
  logic       [SidxW-1:0] p1_range;
  logic       [SidxW-1:0] grid_len;
  logic       [ SymW-1:0] n_p2;
  logic       [     23:0] fef_len;
  logic       [      7:0] fef_interval;

  // an echo inside the guard can move the detected end by up to a guard
  assign p1_range = SidxW'(guard_len(fft_q, guard_q)) + P1TimingErr;
  assign grid_len = (32'd1 << fft_log2(fft_q)) + SidxW'(guard_len(fft_q, guard_q));
  assign n_p2 = SymW'(n_p2_of(fft_q));

  zb_frame_p1_check u_p1_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .p1_valid_i   (p1_valid_i),
      .p1_i         (p1_i),
      .peak_valid_i (peak_valid_i),
      .peak_end_i   (peak_end_i),
      .td_valid_i   (td_valid_i),
      .action_i     (action),
      .track_i      (track),
      .anchor_wait_i(anchor_wait_q),
      .guard_found_i(guard_found),
      .p1_range_i   (p1_range),
      .fef_len_i    (fef_len),
      .tick_valid_i (tick_valid_i),
      .tick_i       (tick_i),
      .p1_valid_o   (p1_valid),
      .p1_o         (p1),
      .peak_valid_o (peak_valid),
      .peak_end_o   (peak_end),
      .in_window_o  (p1_in_window),
      .miss_due_o   (miss_due),
      .anchor_due_o (anchor_due),
      .window_o     (p1_window),
      .hold_o       (p1_hold),
      .pred_end_o   (pred_end),
      .miss_count_o (miss_count)
  );

  logic             snap_found;
  logic [SidxW-1:0] snap_end;
  logic [SidxW-1:0] trial_peak;
  logic [SidxW-1:0] anchor_end;
  logic             p2_done;
  logic [ SymW-1:0] grid_sym;
  logic             learned;
  logic [ SymW-1:0] learned_len;

  zb_frame_grid u_grid (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .action_i         (action),
      .track_i          (track),
      .anchor_wait_i    (anchor_wait_q),
      .restore_i        (restore_q),
      .no_grid_i        (fef_q || fef_trial_q),
      .n_p2_i           (n_p2),
      .grid_len_i       (grid_len),
      .p1_range_i       (p1_range),
      .peak_end_i       (peak_end),
      .pred_end_i       (pred_end),
      .fef_len_i        (fef_len),
      .tick_valid_i     (tick_valid_i),
      .tick_i           (tick_i),
      .guard_found_i    (guard_found),
      .guard_first_sym_i(guard_i.first_sym),
      .snap_found_o     (snap_found),
      .snap_end_o       (snap_end),
      .trial_peak_o     (trial_peak),
      .anchor_end_o     (anchor_end),
      .p2_done_o        (p2_done),
      .grid_sym_o       (grid_sym),
      .learned_o        (learned),
      .learned_len_o    (learned_len)
  );

  logic deliver_take;
  logic frame_start;
  logic start_match;
  logic committed_match;
  logic active_valid;

  zb_frame_plan u_plan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_i            (run_i),
      .action_i         (action),
      .state_i          (state_q),
      .fef_i            (fef_q),
      .anchor_wait_i    (anchor_wait_q),
      .restore_i        (restore_q),
      .restored_i       (restored_q),
      .fef_anchor_i     (fef_anchor_q),
      .fef_retime_i     (fef_retime_q),
      .flush_i          (flush),
      .fft_i            (fft_q),
      .guard_i          (guard_q),
      .miso_i           (miso_q),
      .learned_i        (learned),
      .learned_len_i    (learned_len),
      .grid_sym_i       (grid_sym),
      .bank_i           (bank_i),
      .committed_valid_i(committed_valid_i),
      .committed_idx_i  (committed_idx_i),
      .commit_done_i    (commit_done_i),
      .shadow_i         (shadow_i),
      .guard_valid_i    (guard_valid_i),
      .guard_res_i      (guard_i),
      .plan_valid_o     (plan_valid_o),
      .plan_ready_i     (plan_ready_i),
      .plan_o           (plan_o),
      .tick_valid_i     (tick_valid_i),
      .tick_i           (tick_i),
      .deliver_take_o   (deliver_take),
      .frame_start_o    (frame_start),
      .start_match_o    (start_match),
      .committed_match_o(committed_match),
      .active_valid_o   (active_valid),
      .active_bank_o    (active_bank_o),
      .bank_busy_o      (bank_busy_o),
      .frame_idx_o      (frame_idx_o),
      .fef_len_o        (fef_len),
      .fef_interval_o   (fef_interval)
  );

  // ===========================================================================
  // P1 result
  // ===========================================================================
  function automatic logic p1_acquires(logic ok, logic [2:0] s1, logic [2:0] s2_mode);
    zb_s1_kind_e kind;
    kind = s1_kind(s1);
    return ok && (kind == S1_T2_SISO || kind == S1_T2_MISO) &&
        (BuildLarge || (kind != S1_T2_MISO && s2_fft(s2_mode) != FFT_32K));
  endfunction

  zb_s1_kind_e  p1_kind;
  zb_fft_size_e p1_fft;
  logic         p1_miso;
  logic         p1_t2;
  logic         p1_fef;
  logic         p1_supported;
  logic         p1_same_mode;
  logic         p1_pass;
  logic         trial_result;

  assign p1_kind = s1_kind(p1.s1);
  assign p1_fft = s2_fft(p1.s2[3:1]);
  assign p1_miso = (p1_kind == S1_T2_MISO);
  assign p1_t2 = (p1_kind == S1_T2_SISO) || (p1_kind == S1_T2_MISO);
  assign p1_fef = p1.ok && (p1_kind == S1_FEF);
  assign p1_supported = BuildLarge || (!p1_miso && p1_fft != FFT_32K);
  assign p1_same_mode = (p1.s2[3:1] == s2_mode_q) && (p1_miso == miso_q);
  assign p1_pass = p1_acquires(p1.ok, p1.s1, p1.s2[3:1]);
  // results of abandoned decodes never reach the trial
  assign trial_result = anchor_wait_q && p1_valid && (p1.end_idx == trial_peak);

  // ===========================================================================
  // FEF schedule
  // ===========================================================================
  // T2 frames are counted from the last FEF P1, so a FEF P1 that the bank's
  // interval makes due and that is not decoded still starts a FEF interval.
  // With an interval of one frame every T2 frame is followed by a FEF, so the
  // schedule is known before the first FEF P1.
  logic       fef_phase_q;
  logic [7:0] fef_frames_q;
  logic       fef_due;
  logic       fef_timed;
  logic       in_fef;

  assign in_fef = fef_q || fef_timed_q;
  assign fef_timed = active_valid && (fef_len >= FefTimedMin);
  assign fef_due = active_valid && (fef_interval != '0) &&
      (fef_phase_q ? (fef_frames_q >= fef_interval) : (fef_interval == 8'd1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fef_phase_q  <= 1'b0;
      fef_frames_q <= '0;
    end else begin
      case (action)
        ACT_FEF, ACT_FEF_TIMED, ACT_FEF_LOST: begin
          fef_phase_q  <= 1'b1;
          fef_frames_q <= '0;
        end
        ACT_CONFIRM, ACT_MISS: begin
          if (fef_frames_q != '1) begin
            fef_frames_q <= fef_frames_q + 1'b1;
          end
          // a T2 P1 where a FEF was due leaves the schedule unknown
          if (action == ACT_CONFIRM && fef_due) begin
            fef_phase_q <= 1'b0;
          end
        end
        ACT_RETIME: begin
          fef_frames_q <= 8'd1;
        end
        ACT_NONE, ACT_ANCHOR, ACT_REPEAK, ACT_RESTORE: ;
        default: fef_phase_q <= 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // Decisions
  // ===========================================================================
  logic anchor_open;

  // The peak arrives before the decode, so the mode is checked when it comes.
  // Without a matching bank an open FEF interval has no grid, and the next
  // peak gives one at its own P1.
  assign anchor_open = !learned && (fef_q ? !committed_match :
                                    (!active_valid && (p2_done || anchor_wait_q)));

  always_comb begin
    action = ACT_NONE;
    if (!run_i) begin
      action = (state_q != FS_IDLE) ? ACT_STOP : ACT_NONE;
    end else if (state_q == FS_SEARCH) begin
      if (p1_valid && p1_pass) begin
        action = ACT_ACQUIRE;
      end
    end else if (state_q == FS_GUARD) begin
      if (guard_valid_i && !guard_i.found) begin
        action = ACT_LOST;
      end
    end else if (track) begin
      if (loss_i && !in_fef) begin
        action = ACT_LOSS;
      end else if (anchor_wait_q) begin
        if (trial_result) begin
          if (p1_pass) begin
            action = p1_same_mode ? ACT_CONFIRM : ACT_ACQUIRE;
          end else begin
            action = (p1_fef || fef_trial_q) ? ACT_FEF : ACT_RESTORE;
          end
        end else if (anchor_due) begin
          action = fef_trial_q ? ACT_FEF : ACT_RESTORE;
        end else if (peak_valid) begin
          // a stronger peak replaced the candidate in the detector
          action = (snap_found && snap_end == anchor_end) ? ACT_REPEAK : ACT_ANCHOR;
        end
      end else if (p1_valid && p1_pass) begin
        if (p1_in_window && p1_same_mode) begin
          action = ACT_CONFIRM;
        end else if ((!active_valid || fef_q) && p1_same_mode) begin
          action = ACT_RETIME;
        end else begin
          action = ACT_ACQUIRE;
        end
      end else if (p1_valid && p1_fef && p1_in_window) begin
        action = fef_timed ? ACT_FEF_TIMED : ACT_FEF;
      end else if (miss_due) begin
        if (miss_count >= p1_miss_max_i) begin
          action = ACT_LOST;
        end else begin
          action = fef_due ? ACT_FEF_LOST : ACT_MISS;
        end
      end else if (peak_valid && anchor_open) begin
        action = ACT_ANCHOR;
      end
    end
  end

  // ===========================================================================
  // State register
  // ===========================================================================
  logic drop;

  assign drop = !(action inside {ACT_NONE, ACT_CONFIRM, ACT_MISS, ACT_REPEAK, ACT_STOP,
                                 ACT_LOST, ACT_LOSS, ACT_ACQUIRE, ACT_RETIME}) ||
      (action inside {ACT_STOP, ACT_LOST, ACT_LOSS, ACT_ACQUIRE, ACT_RETIME} && track);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FS_IDLE;
      fft_q         <= FFT_1K;
      s2_mode_q     <= '0;
      miso_q        <= 1'b0;
      guard_q       <= GI_1_128;
      fef_q         <= 1'b0;
      fef_timed_q   <= 1'b0;
      fef_anchor_q  <= 1'b0;
      fef_retime_q  <= 1'b0;
      fef_trial_q   <= 1'b0;
      acq_start_q   <= 1'b0;
      acq_p1_q      <= '0;
      timer_stop_q  <= 1'b0;
      int_valid_q   <= 1'b0;
      drop_next_q   <= 1'b0;
      eof_next_q    <= 1'b0;
      fft_drop_q    <= 1'b0;
      fft_eof_q     <= 1'b0;
      anchor_q      <= 1'b0;
      anchor_wait_q <= 1'b0;
      restore_q     <= 1'b0;
      restored_q    <= 1'b0;
    end else begin
      acq_start_q  <= 1'b0;
      timer_stop_q <= 1'b0;
      anchor_q     <= 1'b0;
      int_valid_q  <= 1'b0;

      // The drop reaches the FFT one clock after the flush pulse, in which
      // window control takes no descriptor, so no window command can meet it
      // in the FFT.
      drop_next_q  <= drop;
      eof_next_q   <= 1'b0;
      fft_drop_q   <= drop_next_q;
      fft_eof_q    <= eof_next_q;

      case (action)
        ACT_ACQUIRE, ACT_RETIME: begin
          state_q       <= FS_GUARD;
          fef_q         <= 1'b0;
          fef_timed_q   <= 1'b0;
          fef_retime_q  <= (action == ACT_RETIME) && fef_q;
          acq_start_q   <= 1'b1;
          acq_p1_q      <= p1;
          fft_q         <= p1_fft;
          s2_mode_q     <= p1.s2[3:1];
          miso_q        <= p1_miso;
          anchor_wait_q <= 1'b0;
          fef_trial_q   <= 1'b0;
          eof_next_q    <= track && !fef_q && !anchor_wait_q && !restored_q;
        end
        ACT_CONFIRM: begin
          fef_timed_q   <= 1'b0;
          anchor_wait_q <= 1'b0;
          fef_trial_q   <= 1'b0;
        end
        ACT_ANCHOR: begin
          // window control answers through the guard result port
          state_q       <= FS_GUARD;
          fef_q         <= 1'b0;
          anchor_q      <= 1'b1;
          anchor_wait_q <= 1'b1;
          timer_stop_q  <= 1'b1;
          eof_next_q    <= !anchor_wait_q && !restored_q && !fef_q;
          if (!anchor_wait_q) begin
            fef_trial_q <= fef_q;
          end
        end
        ACT_RESTORE: begin
          state_q       <= FS_GUARD;
          anchor_q      <= 1'b1;
          anchor_wait_q <= 1'b0;
          restore_q     <= 1'b1;
          timer_stop_q  <= 1'b1;
        end
        ACT_FEF: begin
          // a trial on a FEF P1 ends its frame, and the timer stays stopped
          // until a T2 P1 gives the next grid
          fef_q         <= 1'b1;
          anchor_wait_q <= 1'b0;
          fef_trial_q   <= 1'b0;
          timer_stop_q  <= 1'b1;
        end
        ACT_FEF_TIMED: begin
          state_q      <= FS_GUARD;
          fef_timed_q  <= 1'b1;
          fef_anchor_q <= 1'b1;
          anchor_q     <= 1'b1;
          timer_stop_q <= 1'b1;
        end
        ACT_FEF_LOST: begin
          // as for a FEF P1 found in the window, with the P1 counted missing
          state_q      <= fef_timed ? FS_GUARD : state_q;
          fef_q        <= !fef_timed;
          fef_timed_q  <= fef_timed;
          fef_anchor_q <= fef_timed;
          anchor_q     <= fef_timed;
          timer_stop_q <= 1'b1;
        end
        ACT_MISS: begin
          fef_timed_q <= 1'b0;
        end
        ACT_LOST, ACT_STOP, ACT_LOSS: begin
          state_q       <= (action == ACT_STOP) ? FS_IDLE : FS_SEARCH;
          fef_q         <= 1'b0;
          fef_timed_q   <= 1'b0;
          fef_anchor_q  <= 1'b0;
          fef_retime_q  <= 1'b0;
          fef_trial_q   <= 1'b0;
          restore_q     <= 1'b0;
          anchor_wait_q <= 1'b0;
          timer_stop_q  <= 1'b1;
          eof_next_q    <= track && !fef_q && !anchor_wait_q && !restored_q;
        end
        default: begin
          if (state_q == FS_IDLE && run_i) begin
            state_q <= FS_SEARCH;
          end else if (guard_found) begin
            state_q      <= FS_TRACK;
            guard_q      <= guard_i.guard;
            restore_q    <= 1'b0;
            restored_q   <= restore_q;
            fef_anchor_q <= 1'b0;
            fef_retime_q <= 1'b0;
            // an anchored grid keeps the carrier offset already applied
            int_valid_q  <= !anchor_wait_q && !restore_q && !fef_anchor_q;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Lock
  // ===========================================================================
  logic lock_next;

  always_comb begin
    lock_next = lock_q;
    if (action inside {ACT_ACQUIRE, ACT_LOST, ACT_STOP, ACT_LOSS}) begin
      lock_next = 1'b0;
    end else if (track && !anchor_wait_q && deliver_take) begin
      lock_next = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else begin
      lock_q <= lock_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign search_en_o = (state_q == FS_SEARCH) || anchor_wait_q || restore_q || fef_anchor_q ||
      (track && (!active_valid || fef_q || p1_window));

  // Only the P1 that starts acquisition steers the NCO, so no fraction lands
  // inside a P1 that a later result measures again. It is taken from the
  // detector result, a clock ahead of the registered copy.
  assign frac_en_o = run_i && (state_q == FS_SEARCH) && p1_valid_i &&
      p1_acquires(p1_i.ok, p1_i.s1, p1_i.s2[3:1]);

  assign acq_start_o = acq_start_q;
  assign acq_p1_o = acq_p1_q;
  assign timer_stop_o = timer_stop_q;
  assign anchor_valid_o = anchor_q;
  assign anchor_end_o = anchor_end;
  // the grid after a timed FEF continues the old one and keeps its placement
  assign anchor_keep_o = anchor_q && fef_anchor_q;
  assign int_valid_o = int_valid_q;
  assign int_off_o = acq_p1_q.int_off;
  // the hold also covers the clocks up to a drop, so nothing it discards starts
  assign fft_hold_o = p1_hold || anchor_wait_q || drop_next_q;
  assign fft_drop_o = fft_drop_q;
  assign fft_eof_o = fft_eof_q;

  assign state_o = state_q;
  assign lock_o = lock_q;
  assign param_needed_o = track && !active_valid && !fef_q;
  assign active_valid_o = active_valid;
  assign fft_o = fft_q;
  assign guard_o = guard_q;
  assign miso_o = miso_q;
  assign fef_o = in_fef;

  assign ev_p1_low_o = p1_valid && !p1.ok;
  assign ev_p1_miss_o = (action inside {ACT_MISS, ACT_FEF_LOST}) || ((action == ACT_LOST) && track);
  assign ev_guard_fail_o = (action == ACT_LOST) && (state_q == FS_GUARD);
  assign ev_unsupported_o = p1_valid && p1.ok && p1_t2 && !p1_supported;
  assign ev_param_needed_o = frame_start && !start_match;
  assign ev_frame_o = frame_start;
  // a FEF P1 that ends a trial is not one found in the window
  assign ev_fef_o = (action == ACT_FEF && !anchor_wait_q) || (action == ACT_FEF_TIMED);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(lock_only_in_frame, lock_o |-> state_q == FS_GUARD || state_q == FS_TRACK)
  `ZB_ASSERT_NEVER(acq_and_stop, acq_start_o && timer_stop_o)
  `ZB_ASSERT(anchor_with_stop, anchor_valid_o |-> timer_stop_o && state_q == FS_GUARD)
  `ZB_ASSERT(anchor_wait_no_window, anchor_wait_q |-> !p1_hold)
  `ZB_ASSERT(restore_only_after_trial, action == ACT_RESTORE |-> anchor_wait_q)
  `ZB_ASSERT(frac_then_acquire, frac_en_o |=> action == ACT_ACQUIRE || !run_i)
  `ZB_ASSERT(fef_trial_in_trial, fef_trial_q |-> anchor_wait_q)
  `ZB_ASSERT_NEVER(restore_without_grid, action == ACT_RESTORE && fef_trial_q)
  `ZB_ASSERT_NEVER(fef_anchor_and_trial, fef_anchor_q && (anchor_wait_q || restore_q))
  `ZB_ASSERT(fef_timed_with_bank, fef_timed_q |-> active_valid || state_q != FS_TRACK)
  // Every drop follows a flush pulse by one clock, and window control takes
  // no descriptor during a flush pulse, so no window command reaches the FFT
  // in the clock of a drop.
  `ZB_ASSERT(drop_after_flush, fft_drop_o |-> $past(acq_start_o || timer_stop_o))
  `ZB_ASSERT(eof_with_drop, fft_eof_o |-> fft_drop_o)
  `ZB_ASSERT(flush_no_take, acq_start_o || timer_stop_o |-> !deliver_take)
  `ZB_ASSERT(hold_before_drop, drop_next_q |-> fft_hold_o)
  `ZB_ASSERT(hold_in_frame, fft_hold_o |-> state_q == FS_GUARD || state_q == FS_TRACK || flush ||
                            $past(flush))

endmodule
