// =============================================================================
// zb_frame_fsm.sv : frame state machine, P1 checks and symbol plan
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
    // window control loss report
    input  logic                        loss_i,
    // window control
    output logic                        acq_start_o,
    output zb_p1_res_t                  acq_p1_o,
    output logic                        timer_stop_o,
    output logic                        anchor_valid_o,
    output logic            [SidxW-1:0] anchor_end_o,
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

  localparam int LenW = SymW + 1;
  localparam logic [3:0] BankDrainTicks = 4'd8;
  localparam logic [SymW-1:0] SymLast = '1;
  localparam int CellCntW = 16;
  localparam logic [CellCntW-1:0] P2CellsMin = 16'd568;  // 1K P2 data cells, normal carriers
  localparam logic [SidxW-1:0] P1TimingErr = 32'd32;  // samples beyond the guard
  localparam int DeadlineW = 13;
  localparam logic [DeadlineW-1:0] DecodeDeadline = 13'd5000;  // clocks after the P1 end
  localparam logic [DeadlineW-1:0] TickLatency = 13'd2;  // boundary strobe to tick
  // A restored grid resumes at its first boundary this many samples past the
  // trial peak, which is later than any trial result (70 samples of peak hold
  // and 5,000 clocks of decode at 5 clocks per sample).
  localparam logic [SidxW-1:0] RestoreLead = 32'd1280;
  // Shorter FEFs would put the next T2 P1 before the FEF P1 decode.
  localparam logic [23:0] FefTimedMin = 24'd4096;

  // ===========================================================================
  // State
  // ===========================================================================
  zb_frame_state_e                 state_q;
  zb_fft_size_e                    fft_q;
  logic            [          2:0] s2_mode_q;
  logic                            miso_q;
  zb_guard_e                       guard_q;
  logic                            fef_q;
  logic                            fef_timed_q;
  logic                            fef_anchor_q;
  logic                            fef_retime_q;
  logic                            lock_q;
  logic                            active_valid_q;
  logic                            active_q;
  logic            [          3:0] drain_q            [2];

  logic                            p1_window_q;
  logic                            p1_armed_q;
  logic                            p1_wait_q;
  logic                            p1_after_q;
  logic            [DeadlineW-1:0] deadline_q;
  logic            [    SidxW-1:0] pred_end_q;
  logic            [          3:0] miss_q;
  logic                            anchor_q;
  logic                            anchor_wait_q;
  logic            [    SidxW-1:0] anchor_end_q;
  logic            [    SidxW-1:0] trial_peak_q;

  // grid in use before a trial anchor
  logic                            p2_done_q;
  logic                            p2_seed_q;
  logic                            restore_q;
  logic                            restored_q;
  logic            [    SidxW-1:0] last_start_q;
  logic            [     SymW-1:0] last_sym_q;
  logic            [    SidxW-1:0] grid_start_q;
  logic            [     SymW-1:0] grid_sym_q;
  logic            [     FrmW-1:0] grid_frame_idx_q;
  logic            [     FrmW-1:0] grid_frame_count_q;

  // frame length found at a trial, used while no bank matches
  logic                            cand_valid_q;
  logic            [     SymW-1:0] cand_len_q;
  logic                            learned_q;
  logic            [     SymW-1:0] learned_len_q;

  logic                            plan_valid_q;
  zb_sym_desc_t                    plan_q;
  logic            [     SymW-1:0] next_sym_q;
  logic            [     FrmW-1:0] frame_count_q;
  logic            [     FrmW-1:0] frame_idx_q;
  logic            [     SeqW-1:0] seq_q;

  logic                            p1_valid_q;
  zb_p1_res_t                      p1_q;

  logic                            acq_start_q;
  zb_p1_res_t                      acq_p1_q;
  logic                            timer_stop_q;
  logic                            int_valid_q;
  logic                            fft_drop_q;
  logic                            fft_eof_q;

  // ===========================================================================
  // P1 result, registered once before it is judged
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_q       <= '0;
    end else begin
      p1_valid_q <= p1_valid_i;
      if (p1_valid_i) begin
        p1_q <= p1_i;
      end
    end
  end

  logic             peak_valid_q;
  logic [SidxW-1:0] peak_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_valid_q <= 1'b0;
      peak_end_q   <= '0;
    end else begin
      peak_valid_q <= peak_valid_i;
      if (peak_valid_i) begin
        peak_end_q <= peak_end_i;
      end
    end
  end

  zb_s1_kind_e              p1_kind;
  zb_fft_size_e             p1_fft;
  logic                     p1_miso;
  logic                     p1_t2;
  logic                     p1_supported;
  logic                     p1_same_mode;
  logic signed  [SidxW-1:0] p1_dev;
  logic         [SidxW-1:0] p1_range;
  logic         [SidxW-1:0] p1_dev_abs;
  logic                     p1_in_window;

  assign p1_kind = s1_kind(p1_q.s1);
  assign p1_fft = s2_fft(p1_q.s2[3:1]);
  assign p1_miso = (p1_kind == S1_T2_MISO);
  assign p1_t2 = (p1_kind == S1_T2_SISO) || (p1_kind == S1_T2_MISO);
  assign p1_supported = BuildLarge || (!p1_miso && p1_fft != FFT_32K);
  assign p1_same_mode = (p1_q.s2[3:1] == s2_mode_q) && (p1_miso == miso_q);
  assign p1_dev = p1_q.end_idx - pred_end_q;
  // an echo inside the guard can move the detected end by up to a guard
  assign p1_range = SidxW'(guard_len(fft_q, guard_q)) + P1TimingErr;
  assign p1_dev_abs = p1_dev[SidxW-1] ? $unsigned(-p1_dev) : $unsigned(p1_dev);
  assign p1_in_window = p1_armed_q && (p1_dev_abs <= p1_range);

  logic p1_pass;
  logic trial_result;
  logic [SidxW-1:0] grid_len;
  logic grid_behind;

  assign p1_pass = p1_q.ok && p1_t2 && p1_supported;
  // results of abandoned decodes never reach the trial
  assign trial_result = anchor_wait_q && p1_valid_q && (p1_q.end_idx == trial_peak_q);
  assign grid_len = (32'd1 << fft_log2(fft_q)) + SidxW'(guard_len(fft_q, guard_q));
  assign grid_behind = $signed(grid_start_q - trial_peak_q - RestoreLead) < 0;

  // ===========================================================================
  // Bank matching
  // ===========================================================================
  zb_bank_t committed_bank;
  zb_bank_t active_bank;
  logic     committed_match;
  logic     guard_match;

  assign committed_bank = bank_i[committed_idx_i];
  assign active_bank    = bank_i[active_q];

  // the plan reads a few fields of each bank, the datapath units read the rest
  logic unused_bank_fields;
  assign unused_bank_fields = ^{committed_bank, active_bank, guard_i.grid_start};

  assign committed_match = committed_valid_i && (committed_bank.fft_size == fft_q) &&
      (committed_bank.guard == guard_q) && (committed_bank.miso == miso_q);

  // at the guard result the guard register is not loaded yet
  assign guard_match = committed_valid_i && (committed_bank.fft_size == fft_q) &&
      (committed_bank.guard == guard_i.guard) && (committed_bank.miso == miso_q);

  // ===========================================================================
  // Symbol plan
  // ===========================================================================
  logic         [LenW-1:0] n_p2;
  logic         [LenW-1:0] frame_len;
  logic         [LenW-1:0] committed_len;
  logic         [LenW-1:0] sym;
  zb_sym_desc_t            next_desc;
  logic                    next_is_p1;
  logic                    plan_take;
  logic                    plan_load;

  assign n_p2          = LenW'(n_p2_of(fft_q));
  assign frame_len     = n_p2 + LenW'(active_bank.l_data) + LenW'(active_bank.fc_present);
  assign committed_len = n_p2 + LenW'(committed_bank.l_data) + LenW'(committed_bank.fc_present);

  // A SISO run without extended carriers goes on from the P2 seed when the P2
  // symbols of this frame were planned. Any other run that starts on a data
  // symbol needs its Dy - 1 later symbols in the frame.
  logic [LenW-1:0] committed_dy;
  logic            commit_seeded;
  logic            commit_in_frame;

  assign committed_dy = (committed_bank.dy == DY_2) ? LenW'(2) : LenW'(4);
  assign commit_seeded = p2_seed_q && !committed_bank.miso && !committed_bank.ext &&
      (sym < committed_len);
  assign commit_in_frame = (sym < n_p2) || commit_seeded ||
      ((committed_bank.dy != DY_16) && (sym + committed_dy <= committed_len));
  assign sym = LenW'(next_sym_q);

  // ===========================================================================
  // Frame length from a trial peak
  // ===========================================================================
  // The P1 of a frame starts on a slot boundary of the grid of the frame
  // before it. The peak is decided about 70 samples after the P1 end, so that
  // boundary is the last tick or one of the two before it (1K slots are 1,032
  // samples at the least), and its symbol index is the frame length.
  logic [SidxW-1:0] trial_p1_start;
  logic [SidxW-1:0] slot_start     [3];
  logic [SidxW-1:0] slot_dev       [3];
  logic             learn_found;
  logic [ SymW-1:0] learn_len;
  logic             snap_found;
  logic [SidxW-1:0] snap_end;

  assign trial_p1_start = peak_end_q - P1Len;
  assign slot_start[0]  = last_start_q;
  assign slot_start[1]  = last_start_q - grid_len;
  assign slot_start[2]  = last_start_q - (grid_len << 1);

  // The trial grid starts at that boundary when it lies within G + 32 samples,
  // so the grid is kept and a speculative window of the timer can serve as
  // P2 symbol 0.
  always_comb begin
    learn_found = 1'b0;
    learn_len   = '0;
    snap_found  = 1'b0;
    snap_end    = peak_end_q;
    for (int m = 0; m < 3; m++) begin
      slot_dev[m] = slot_start[m] - trial_p1_start;
      if (slot_dev[m][SidxW-1]) begin
        slot_dev[m] = -slot_dev[m];
      end
      if (!snap_found && slot_dev[m] <= p1_range) begin
        snap_found = 1'b1;
        snap_end   = slot_start[m] + P1Len;
      end
      if (!learn_found && slot_dev[m] <= p1_range && LenW'(last_sym_q) > n_p2 + LenW'(m)) begin
        learn_found = 1'b1;
        learn_len   = last_sym_q - SymW'(m);
      end
    end
  end

  // ===========================================================================
  // Frame cell index of the next symbol
  // ===========================================================================
  // The base is formed from the symbol index rather than accumulated, so a
  // bank that takes effect in mid-frame gives the right value at once.
  logic [    LenW-1:0] p2_before;
  logic [    LenW-1:0] data_before;
  logic [CellCntW-1:0] p2_cells;
  logic [CellCntW-1:0] data_cells;
  logic [   CellW-1:0] cell_base;

  assign p2_before   = (sym < n_p2) ? sym : n_p2;
  assign data_before = (sym > n_p2) ? (sym - n_p2) : '0;
  assign p2_cells    = active_valid_q ? active_bank.c_p2 : (P2CellsMin << fft_q);
  assign data_cells  = active_valid_q ? active_bank.c_data : '0;
  assign cell_base   = CellW'(p2_before * p2_cells) + CellW'(data_before * data_cells);

  always_comb begin
    next_desc            = '0;
    next_desc.sym_idx    = next_sym_q;
    next_desc.frame_idx  = frame_idx_q;
    next_desc.fft_size   = fft_q;
    next_desc.guard      = guard_q;
    next_desc.miso       = miso_q;
    // without a matching bank the shadow holds the start-up boosts and tables
    next_desc.bank       = active_valid_q ? active_q : shadow_i;
    next_desc.bank_valid = active_valid_q;
    next_desc.cell_base  = cell_base;
    // seq counts accepted descriptors, so a withdrawn one leaves no gap
    next_desc.seq        = seq_q + SeqW'(plan_take && plan_q.deliver);
    if (active_valid_q) begin
      next_desc.dx  = active_bank.dx;
      next_desc.dy  = active_bank.dy;
      next_desc.ext = active_bank.ext;
    end
    next_is_p1 = 1'b0;
    if (sym < n_p2) begin
      next_desc.slot    = SLOT_P2;
      next_desc.deliver = 1'b1;
    end else if (!active_valid_q && !(learned_q && sym >= LenW'(learned_len_q))) begin
      // open-ended until the next P1, never delivered
      next_desc.slot = SLOT_DATA;
    end else if (!active_valid_q) begin
      next_desc.slot = SLOT_P1;
      next_is_p1     = 1'b1;
    end else if (sym < frame_len - LenW'(active_bank.fc_present)) begin
      next_desc.slot    = SLOT_DATA;
      next_desc.deliver = 1'b1;
    end else if (sym < frame_len) begin
      next_desc.slot    = SLOT_FC;
      next_desc.deliver = 1'b1;
    end else begin
      next_desc.slot = SLOT_P1;
      next_is_p1     = 1'b1;
    end
    next_desc.last = active_valid_q && (sym + 1'b1 == frame_len);
  end

  assign plan_take = plan_valid_q && plan_ready_i;
  assign plan_load = (state_q == FS_TRACK) && !fef_q && (!plan_valid_q || plan_ready_i);

  // ===========================================================================
  // Control decisions
  // ===========================================================================
  typedef enum logic [3:0] {
    ACT_NONE,
    ACT_ACQUIRE,    // acquisition from a P1, lock dropped
    ACT_RETIME,     // new grid from a P1 of the same mode, lock kept
    ACT_CONFIRM,    // expected P1 found
    ACT_FEF,        // expected slot held a FEF P1
    ACT_MISS,       // expected P1 missing, flywheel
    ACT_LOST,       // back to SEARCH
    ACT_STOP,       // back to IDLE
    ACT_ANCHOR,     // trial grid from a P1 peak, decode pending
    ACT_RESTORE,    // trial decode failed, previous grid resumed
    ACT_FEF_TIMED,  // FEF of the bank's length, grid anchored past it
    ACT_LOSS,       // window control lost the signal, back to SEARCH
    ACT_REPEAK      // stronger peak of the trial P1 on the same boundary
  } zb_action_e;

  zb_action_e action;
  logic       miss_due;
  logic       frame_start;
  logic       start_match;
  logic       anchor_due;
  logic       anchor_open;
  logic       fef_timed;
  logic       in_fef;

  assign in_fef    = fef_q || fef_timed_q;
  assign fef_timed = active_valid_q && (active_bank.fef_len >= FefTimedMin);

  assign miss_due = p1_wait_q && p1_after_q && (deadline_q == DecodeDeadline);
  assign anchor_due = anchor_wait_q && (deadline_q == DecodeDeadline);
  // the peak arrives before the decode, so the mode is checked when it comes
  assign anchor_open = !active_valid_q && !fef_q && !learned_q && (p2_done_q || anchor_wait_q);

  always_comb begin
    action = ACT_NONE;
    if (!run_i) begin
      action = (state_q != FS_IDLE) ? ACT_STOP : ACT_NONE;
    end else if (state_q == FS_SEARCH) begin
      if (p1_valid_q && p1_q.ok && p1_t2 && p1_supported) begin
        action = ACT_ACQUIRE;
      end
    end else if (state_q == FS_GUARD) begin
      if (guard_valid_i && !guard_i.found) begin
        action = ACT_LOST;
      end
    end else if (state_q == FS_TRACK) begin
      if (loss_i && !in_fef) begin
        action = ACT_LOSS;
      end else if (anchor_wait_q) begin
        if (trial_result) begin
          if (p1_pass) begin
            action = p1_same_mode ? ACT_CONFIRM : ACT_ACQUIRE;
          end else begin
            action = ACT_RESTORE;
          end
        end else if (anchor_due) begin
          action = ACT_RESTORE;
        end else if (peak_valid_q) begin
          // a stronger peak replaced the candidate in the detector
          action = (snap_found && snap_end == anchor_end_q) ? ACT_REPEAK : ACT_ANCHOR;
        end
      end else if (p1_valid_q && p1_pass) begin
        if (p1_in_window && p1_same_mode) begin
          action = ACT_CONFIRM;
        end else if ((!active_valid_q || fef_q) && p1_same_mode) begin
          action = ACT_RETIME;
        end else begin
          action = ACT_ACQUIRE;
        end
      end else if (p1_valid_q && p1_q.ok && (p1_kind == S1_FEF) && p1_in_window) begin
        action = fef_timed ? ACT_FEF_TIMED : ACT_FEF;
      end else if (miss_due) begin
        action = (miss_q >= p1_miss_max_i) ? ACT_LOST : ACT_MISS;
      end else if (peak_valid_q && anchor_open) begin
        action = ACT_ANCHOR;
      end
    end
  end

  // a frame starts at the guard result or once the P1 slot of the last frame is issued
  assign frame_start = ((state_q == FS_GUARD) && guard_valid_i && guard_i.found && run_i &&
                        !restore_q && !fef_anchor_q && !fef_retime_q) || (plan_load && next_is_p1);
  assign start_match = (state_q == FS_GUARD) ? guard_match : committed_match;

  // ===========================================================================
  // State register
  // ===========================================================================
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
      acq_start_q   <= 1'b0;
      acq_p1_q      <= '0;
      timer_stop_q  <= 1'b0;
      int_valid_q   <= 1'b0;
      fft_drop_q    <= 1'b0;
      fft_eof_q     <= 1'b0;
      p1_window_q   <= 1'b0;
      p1_armed_q    <= 1'b0;
      p1_wait_q     <= 1'b0;
      p1_after_q    <= 1'b0;
      deadline_q    <= '0;
      pred_end_q    <= '0;
      miss_q        <= '0;
      anchor_q      <= 1'b0;
      anchor_wait_q <= 1'b0;
      anchor_end_q  <= '0;
      trial_peak_q  <= '0;
      p2_done_q     <= 1'b0;
      restore_q     <= 1'b0;
      restored_q    <= 1'b0;
      last_start_q  <= '0;
      last_sym_q    <= '0;
      grid_start_q  <= '0;
      grid_sym_q    <= '0;
      cand_valid_q  <= 1'b0;
      cand_len_q    <= '0;
      learned_q     <= 1'b0;
      learned_len_q <= '0;
    end else begin
      acq_start_q  <= 1'b0;
      timer_stop_q <= 1'b0;
      anchor_q     <= 1'b0;
      int_valid_q  <= 1'b0;
      fft_drop_q   <= 1'b0;
      fft_eof_q    <= 1'b0;

      // decode deadline, counted from the strobe of the first sample after the P1 slot
      if (((p1_wait_q && p1_after_q) || anchor_wait_q) && deadline_q != DecodeDeadline) begin
        deadline_q <= deadline_q + 1'b1;
      end

      // last boundary of the grid, carried forward past a trial peak
      if (tick_valid_i && state_q == FS_TRACK && !anchor_wait_q) begin
        last_start_q <= tick_i.start;
        last_sym_q   <= tick_i.desc.sym_idx;
        if (tick_i.desc.sym_idx > SymW'(n_p2)) begin
          p2_done_q <= 1'b1;
        end
      end
      if (anchor_wait_q && grid_behind) begin
        grid_start_q <= grid_start_q + grid_len;
        if (grid_sym_q != SymLast) begin
          grid_sym_q <= grid_sym_q + 1'b1;
        end
      end

      // slot ticks of the window timer
      if (tick_valid_i && state_q == FS_TRACK) begin
        if (tick_i.desc.last) begin
          p1_window_q <= 1'b1;
        end
        if (tick_i.desc.slot == SLOT_P1) begin
          p1_window_q <= 1'b1;
          p1_armed_q  <= 1'b1;
          p1_wait_q   <= 1'b1;
          p1_after_q  <= 1'b0;
          pred_end_q  <= tick_i.start + P1Len;
        end else if (p1_wait_q && !p1_after_q) begin
          p1_after_q <= 1'b1;
          deadline_q <= TickLatency + 1'b1;
        end
      end

      // the length is learned from a confirmed trial and kept by its frames
      case (action)
        ACT_ANCHOR: begin
          learned_q    <= 1'b0;
          cand_valid_q <= !anchor_wait_q && learn_found;
          cand_len_q   <= learn_len;
        end
        ACT_CONFIRM: begin
          if (anchor_wait_q) begin
            learned_q     <= cand_valid_q;
            learned_len_q <= cand_len_q;
          end
        end
        ACT_NONE, ACT_MISS, ACT_FEF_TIMED, ACT_RESTORE, ACT_REPEAK: ;
        default: learned_q <= 1'b0;
      endcase
      // a trial that windows P2 symbol 0 itself needs no learned length
      if (state_q == FS_GUARD && guard_valid_i && anchor_wait_q && guard_i.first_sym == '0) begin
        cand_valid_q <= 1'b0;
      end

      case (action)
        ACT_ACQUIRE, ACT_RETIME: begin
          state_q       <= FS_GUARD;
          fef_q         <= 1'b0;
          fef_timed_q   <= 1'b0;
          fef_retime_q  <= (action == ACT_RETIME) && fef_q;
          acq_start_q   <= 1'b1;
          acq_p1_q      <= p1_q;
          fft_q         <= p1_fft;
          s2_mode_q     <= p1_q.s2[3:1];
          miso_q        <= p1_miso;
          p1_window_q   <= 1'b0;
          p1_armed_q    <= 1'b0;
          p1_wait_q     <= 1'b0;
          anchor_wait_q <= 1'b0;
          if (state_q == FS_TRACK) begin
            fft_drop_q <= 1'b1;
            fft_eof_q  <= !fef_q && !anchor_wait_q && !restored_q;
          end
        end
        ACT_CONFIRM: begin
          fef_timed_q   <= 1'b0;
          p1_window_q   <= 1'b0;
          p1_armed_q    <= 1'b0;
          p1_wait_q     <= 1'b0;
          anchor_wait_q <= 1'b0;
          miss_q        <= '0;
        end
        ACT_ANCHOR: begin
          // window control answers through the guard result port
          state_q       <= FS_GUARD;
          anchor_q      <= 1'b1;
          anchor_end_q  <= snap_end;
          trial_peak_q  <= peak_end_q;
          anchor_wait_q <= 1'b1;
          deadline_q    <= '0;
          p1_window_q   <= 1'b0;
          p1_armed_q    <= 1'b0;
          p1_wait_q     <= 1'b0;
          timer_stop_q  <= 1'b1;
          fft_drop_q    <= 1'b1;
          fft_eof_q     <= !anchor_wait_q && !restored_q;
          if (!anchor_wait_q) begin
            grid_start_q <= last_start_q;
            grid_sym_q   <= last_sym_q;
          end
        end
        ACT_REPEAK: begin
          trial_peak_q <= peak_end_q;
          deadline_q   <= '0;
        end
        ACT_RESTORE: begin
          state_q       <= FS_GUARD;
          anchor_q      <= 1'b1;
          anchor_end_q  <= grid_start_q;
          anchor_wait_q <= 1'b0;
          restore_q     <= 1'b1;
          timer_stop_q  <= 1'b1;
          fft_drop_q    <= 1'b1;
        end
        ACT_FEF: begin
          fef_q        <= 1'b1;
          p1_window_q  <= 1'b0;
          p1_armed_q   <= 1'b0;
          p1_wait_q    <= 1'b0;
          miss_q       <= '0;
          timer_stop_q <= 1'b1;
          fft_drop_q   <= 1'b1;
        end
        ACT_FEF_TIMED: begin
          // the next T2 P1 ends fef_len samples after the FEF P1 end
          state_q      <= FS_GUARD;
          fef_timed_q  <= 1'b1;
          fef_anchor_q <= 1'b1;
          anchor_q     <= 1'b1;
          anchor_end_q <= pred_end_q + SidxW'(active_bank.fef_len);
          timer_stop_q <= 1'b1;
          fft_drop_q   <= 1'b1;
          pred_end_q   <= pred_end_q + SidxW'(active_bank.fef_len);
          p1_window_q  <= 1'b1;
          p1_armed_q   <= 1'b1;
          p1_wait_q    <= 1'b1;
          p1_after_q   <= 1'b0;
          miss_q       <= '0;
        end
        ACT_MISS: begin
          fef_timed_q <= 1'b0;
          p1_window_q <= 1'b0;
          p1_wait_q   <= 1'b0;
          miss_q      <= miss_q + 1'b1;
        end
        ACT_LOST, ACT_STOP, ACT_LOSS: begin
          state_q       <= (action == ACT_STOP) ? FS_IDLE : FS_SEARCH;
          fef_q         <= 1'b0;
          fef_timed_q   <= 1'b0;
          fef_anchor_q  <= 1'b0;
          fef_retime_q  <= 1'b0;
          restore_q     <= 1'b0;
          p1_window_q   <= 1'b0;
          p1_armed_q    <= 1'b0;
          p1_wait_q     <= 1'b0;
          miss_q        <= '0;
          anchor_wait_q <= 1'b0;
          timer_stop_q  <= 1'b1;
          if (state_q == FS_TRACK) begin
            fft_drop_q <= 1'b1;
            fft_eof_q  <= !fef_q && !anchor_wait_q && !restored_q;
          end
        end
        default: begin
          if (state_q == FS_IDLE && run_i) begin
            state_q <= FS_SEARCH;
          end else if (state_q == FS_GUARD && guard_valid_i && guard_i.found) begin
            state_q      <= FS_TRACK;
            guard_q      <= guard_i.guard;
            miss_q       <= '0;
            restore_q    <= 1'b0;
            restored_q   <= restore_q;
            fef_anchor_q <= 1'b0;
            fef_retime_q <= 1'b0;
            // an anchored grid keeps the carrier offset already applied
            int_valid_q  <= !anchor_wait_q && !restore_q && !fef_anchor_q;
            if (!restore_q) begin
              p2_done_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Plan register, frame counters and banks
  // ===========================================================================
  logic leave_plan;

  // a timed FEF keeps the bank of the frame it belongs to
  assign leave_plan = (action != ACT_NONE) && (action != ACT_CONFIRM) && (action != ACT_MISS) &&
      (action != ACT_FEF_TIMED) && (action != ACT_REPEAK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q       <= 1'b0;
      plan_q             <= '0;
      next_sym_q         <= '0;
      frame_count_q      <= '0;
      frame_idx_q        <= '0;
      seq_q              <= '0;
      active_valid_q     <= 1'b0;
      active_q           <= 1'b0;
      grid_frame_idx_q   <= '0;
      grid_frame_count_q <= '0;
    end else begin
      if ((action == ACT_ANCHOR && !anchor_wait_q) || action == ACT_FEF_TIMED ||
          action == ACT_FEF) begin
        grid_frame_idx_q   <= frame_idx_q;
        grid_frame_count_q <= frame_count_q;
      end
      // a replaced candidate does not count as a frame
      if (action == ACT_ANCHOR && anchor_wait_q) begin
        frame_count_q <= grid_frame_count_q;
      end
      if (plan_take && plan_q.deliver) begin
        seq_q <= seq_q + 1'b1;
      end
      if (plan_take) begin
        plan_valid_q <= 1'b0;
      end
      if (leave_plan) begin
        active_valid_q <= 1'b0;
      end else begin
        if (frame_start) begin
          frame_idx_q    <= frame_count_q;
          frame_count_q  <= frame_count_q + 1'b1;
          active_valid_q <= start_match;
          active_q       <= committed_idx_i;
        end else if (commit_done_i && state_q == FS_TRACK && !fef_q && !anchor_wait_q &&
                     !restored_q && !active_valid_q && committed_match && commit_in_frame) begin
          // a matching commit in the parameters-needed state takes the next symbol
          active_valid_q <= 1'b1;
          active_q       <= committed_idx_i;
        end
        if (state_q == FS_GUARD && guard_valid_i && guard_i.found && fef_anchor_q) begin
          // the frame index taken at the P1 slot passes to the frame after the FEF
          next_sym_q    <= guard_i.first_sym;
          frame_idx_q   <= grid_frame_idx_q;
          frame_count_q <= grid_frame_count_q;
        end else if (state_q == FS_GUARD && guard_valid_i && guard_i.found && fef_retime_q) begin
          // as above after an open FEF, with the bank taken as at a frame start
          next_sym_q     <= guard_i.first_sym;
          frame_idx_q    <= grid_frame_idx_q;
          frame_count_q  <= grid_frame_count_q;
          active_valid_q <= guard_match;
          active_q       <= committed_idx_i;
        end else if (state_q == FS_GUARD && guard_valid_i && guard_i.found && restore_q) begin
          next_sym_q    <= grid_sym_q + guard_i.first_sym;
          frame_idx_q   <= grid_frame_idx_q;
          frame_count_q <= grid_frame_count_q;
        end else if (state_q == FS_GUARD && guard_valid_i && guard_i.found) begin
          next_sym_q <= guard_i.first_sym;
        end else if (plan_load) begin
          plan_valid_q <= 1'b1;
          plan_q       <= next_desc;
          if (next_is_p1) begin
            next_sym_q <= '0;
          end else if (next_sym_q != SymLast) begin
            next_sym_q <= next_sym_q + 1'b1;
          end
        end
      end
      // window control flushes its slot in the cycle of the pulse, so the
      // offered descriptor is withdrawn one cycle after the decision
      if (acq_start_q || timer_stop_q) begin
        plan_valid_q <= 1'b0;
      end
    end
  end

  // P2 symbols planned since the frame start, cleared by a new grid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_seed_q <= 1'b0;
    end else if (leave_plan || state_q != FS_TRACK) begin
      p2_seed_q <= 1'b0;
    end else if (plan_load && next_is_p1) begin
      p2_seed_q <= 1'b0;
    end else if (plan_load && next_desc.slot == SLOT_P2) begin
      p2_seed_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Bank drain after the last tick that used it
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q[0] <= BankDrainTicks;
      drain_q[1] <= BankDrainTicks;
    end else if (tick_valid_i) begin
      for (int b = 0; b < 2; b++) begin
        if (tick_i.desc.bank_valid && tick_i.desc.bank == 1'(b)) begin
          drain_q[b] <= '0;
        end else if (drain_q[b] != BankDrainTicks) begin
          drain_q[b] <= drain_q[b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_busy_o[b] = (active_valid_q && active_q == 1'(b)) || (drain_q[b] != BankDrainTicks);
    end
  end

  // ===========================================================================
  // Lock
  // ===========================================================================
  logic lock_next;

  always_comb begin
    lock_next = lock_q;
    if (action == ACT_ACQUIRE || action == ACT_LOST || action == ACT_STOP ||
        action == ACT_LOSS) begin
      lock_next = 1'b0;
    end else if (state_q == FS_TRACK && !anchor_wait_q && plan_take && plan_q.deliver) begin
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
      ((state_q == FS_TRACK) && (!active_valid_q || fef_q || p1_window_q));

  // a P1 fraction steers the NCO only in SEARCH, later ones would move it in mid-symbol
  assign frac_en_o = (state_q == FS_SEARCH);

  assign acq_start_o = acq_start_q;
  assign acq_p1_o = acq_p1_q;
  assign timer_stop_o = timer_stop_q;
  assign anchor_valid_o = anchor_q;
  assign anchor_end_o = anchor_end_q;
  assign plan_valid_o = plan_valid_q;
  assign plan_o = plan_q;
  assign int_valid_o = int_valid_q;
  assign int_off_o = acq_p1_q.int_off;
  assign fft_hold_o = (p1_wait_q && p1_after_q) || anchor_wait_q;
  assign fft_drop_o = fft_drop_q;
  assign fft_eof_o = fft_eof_q;

  assign state_o = state_q;
  assign lock_o = lock_q;
  assign param_needed_o = (state_q == FS_TRACK) && !active_valid_q && !fef_q;
  assign active_bank_o = active_q;
  assign active_valid_o = active_valid_q;
  assign fft_o = fft_q;
  assign guard_o = guard_q;
  assign miso_o = miso_q;
  assign fef_o = in_fef;
  assign frame_idx_o = frame_idx_q;

  assign ev_p1_low_o = p1_valid_q && !p1_q.ok;
  assign ev_p1_miss_o = (action == ACT_MISS) || ((action == ACT_LOST) && state_q == FS_TRACK);
  assign ev_guard_fail_o = (action == ACT_LOST) && (state_q == FS_GUARD);
  assign ev_unsupported_o = p1_valid_q && p1_q.ok && p1_t2 && !p1_supported;
  assign ev_param_needed_o = frame_start && !start_match;
  assign ev_frame_o = frame_start;
  assign ev_fef_o = (action == ACT_FEF) || (action == ACT_FEF_TIMED);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // a descriptor may be withdrawn only when window control is flushed
  `ZB_ASSERT(
      plan_hold,
      plan_valid_o && !plan_ready_i && !acq_start_o && !timer_stop_o |=> plan_valid_o && $stable
      (plan_o))
  `ZB_ASSERT(plan_only_in_track,
             plan_valid_o |-> state_q == FS_TRACK || acq_start_o || timer_stop_o)
  `ZB_ASSERT_NEVER(plan_take_in_flush, plan_take && (acq_start_o || timer_stop_o))
  logic plan_flush;
  assign plan_flush = acq_start_o || timer_stop_o;
  `ZB_ASSERT(
      plan_no_p1_without_length,
      plan_valid_o && plan_o.slot == SLOT_P1 && !plan_flush |-> plan_o.bank_valid || learned_q)
  `ZB_ASSERT(plan_deliver_not_p1, plan_valid_o && plan_o.deliver |-> plan_o.slot != SLOT_P1)
  `ZB_ASSERT(lock_only_in_frame, lock_o |-> state_q == FS_GUARD || state_q == FS_TRACK)
  `ZB_ASSERT_NEVER(acq_and_stop, acq_start_o && timer_stop_o)
  // the shortest slot lasts longer than the decode deadline
  `ZB_ASSERT_NEVER(slot_before_deadline, tick_valid_i && p1_wait_q && p1_after_q)
  `ZB_ASSERT_KNOWN(plan_valid_known, plan_valid_o)
  `ZB_ASSERT(anchor_with_stop, anchor_valid_o |-> timer_stop_o && state_q == FS_GUARD)
  `ZB_ASSERT(anchor_wait_no_window, anchor_wait_q |-> !p1_wait_q)
  `ZB_ASSERT(restore_only_after_trial, action == ACT_RESTORE |-> anchor_wait_q)
  `ZB_ASSERT_NEVER(fef_anchor_and_trial, fef_anchor_q && (anchor_wait_q || restore_q))
  `ZB_ASSERT(fef_timed_with_bank, fef_timed_q |-> active_valid_q || state_q != FS_TRACK)

endmodule
