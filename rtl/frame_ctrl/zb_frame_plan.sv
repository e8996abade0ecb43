// =============================================================================
// zb_frame_plan.sv : symbol plan, frame index and active bank
// =============================================================================

module zb_frame_plan
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        run_i,
    // frame state
    input  zb_frame_action_e            action_i,
    input  zb_frame_state_e             state_i,
    input  logic                        fef_i,
    input  logic                        anchor_wait_i,
    input  logic                        restore_i,
    input  logic                        restored_i,
    input  logic                        fef_anchor_i,
    input  logic                        fef_retime_i,
    input  logic                        flush_i,
    input  zb_fft_size_e                fft_i,
    input  zb_guard_e                   guard_i,
    input  logic                        miso_i,
    input  logic                        learned_i,
    input  logic             [SymW-1:0] learned_len_i,
    input  logic             [SymW-1:0] grid_sym_i,
    // banks
    input  zb_bank_t         [     1:0] bank_i,
    input  logic                        committed_valid_i,
    input  logic                        committed_idx_i,
    input  logic                        commit_done_i,
    input  logic                        shadow_i,
    // window control
    input  logic                        guard_valid_i,
    input  zb_guard_res_t               guard_res_i,
    output logic                        plan_valid_o,
    input  logic                        plan_ready_i,
    output zb_sym_desc_t                plan_o,
    input  logic                        tick_valid_i,
    input  zb_tick_t                    tick_i,
    // frame
    output logic                        deliver_take_o,
    output logic                        frame_start_o,
    output logic                        start_match_o,
    output logic                        committed_match_o,
    output logic                        active_valid_o,
    output logic                        active_bank_o,
    output logic             [     1:0] bank_busy_o,
    output logic             [FrmW-1:0] frame_idx_o,
    output logic             [    23:0] fef_len_o,
    output logic             [     7:0] fef_interval_o
);

  `include "zb_assert.svh"

  localparam int LenW = SymW + 1;
  localparam logic [3:0] BankDrainTicks = 4'd8;
  localparam logic [SymW-1:0] SymLast = '1;
  localparam int CellCntW = 16;
  localparam logic [CellCntW-1:0] P2CellsMin = 16'd568;  // 1K P2 data cells, normal carriers

  logic                    plan_valid_q;
  zb_sym_desc_t            plan_q;
  logic         [SymW-1:0] next_sym_q;
  logic         [FrmW-1:0] frame_count_q;
  logic         [FrmW-1:0] frame_idx_q;
  logic         [SeqW-1:0] seq_q;
  logic                    active_valid_q;
  logic                    active_q;
  logic         [FrmW-1:0] grid_frame_idx_q;
  logic         [FrmW-1:0] grid_frame_count_q;
  logic                    p2_seed_q;
  logic         [     3:0] drain_q            [2];

  // ===========================================================================
  // Bank matching
  // ===========================================================================
  zb_bank_t                committed_bank;
  zb_bank_t                active_bank;
  logic                    committed_match;
  logic                    guard_match;
  logic                    guard_found;
  logic                    track;

  assign committed_bank = bank_i[committed_idx_i];
  assign active_bank    = bank_i[active_q];
  assign track          = (state_i == FS_TRACK);
  assign guard_found    = (state_i == FS_GUARD) && guard_valid_i && guard_res_i.found && run_i;

  // the plan reads a few fields of each bank, the datapath units read the rest
  logic unused_bank_fields;
  assign unused_bank_fields = ^{committed_bank, active_bank, guard_res_i.grid_start, tick_i.start};

  assign committed_match = committed_valid_i && (committed_bank.fft_size == fft_i) &&
      (committed_bank.guard == guard_i) && (committed_bank.miso == miso_i);

  // at the guard result the guard register is not loaded yet
  assign guard_match = committed_valid_i && (committed_bank.fft_size == fft_i) &&
      (committed_bank.guard == guard_res_i.guard) && (committed_bank.miso == miso_i);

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

  assign n_p2          = LenW'(n_p2_of(fft_i));
  assign frame_len     = n_p2 + LenW'(active_bank.l_data) + LenW'(active_bank.fc_present);
  assign committed_len = n_p2 + LenW'(committed_bank.l_data) + LenW'(committed_bank.fc_present);
  assign sym           = LenW'(next_sym_q);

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

  // The base is formed from the symbol index rather than accumulated, so a
  // bank that takes effect in mid-frame gives the right value at once.
  logic [    LenW-1:0] p2_before;
  logic [    LenW-1:0] data_before;
  logic [CellCntW-1:0] p2_cells;
  logic [CellCntW-1:0] data_cells;
  logic [   CellW-1:0] cell_base;

  assign p2_before   = (sym < n_p2) ? sym : n_p2;
  assign data_before = (sym > n_p2) ? (sym - n_p2) : '0;
  assign p2_cells    = active_valid_q ? active_bank.c_p2 : (P2CellsMin << fft_i);
  assign data_cells  = active_valid_q ? active_bank.c_data : '0;
  assign cell_base   = CellW'(p2_before * p2_cells) + CellW'(data_before * data_cells);

  always_comb begin
    next_desc            = '0;
    next_desc.sym_idx    = next_sym_q;
    next_desc.frame_idx  = frame_idx_q;
    next_desc.fft_size   = fft_i;
    next_desc.guard      = guard_i;
    next_desc.miso       = miso_i;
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
    end else if (!active_valid_q && !(learned_i && sym >= LenW'(learned_len_i))) begin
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
  assign plan_load = track && !fef_i && (!plan_valid_q || plan_ready_i);

  // ===========================================================================
  // Plan register, frame counters and banks
  // ===========================================================================
  logic leave_plan;
  logic frame_start;
  logic start_match;

  // a timed FEF keeps the bank of the frame it belongs to
  assign leave_plan = !(action_i inside {ACT_NONE, ACT_CONFIRM, ACT_MISS, ACT_FEF_TIMED,
                                         ACT_REPEAK}) &&
      !(action_i == ACT_FEF_LOST && active_bank.fef_len >= FefTimedMin);

  // a frame starts at the guard result or once the P1 slot of the last frame is issued
  assign frame_start = (guard_found && !restore_i && !fef_anchor_i && !fef_retime_i) ||
      (plan_load && next_is_p1);
  assign start_match = (state_i == FS_GUARD) ? guard_match : committed_match;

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
      if (!anchor_wait_i && action_i inside {ACT_ANCHOR, ACT_FEF_TIMED, ACT_FEF, ACT_FEF_LOST}) begin
        grid_frame_idx_q   <= frame_idx_q;
        grid_frame_count_q <= frame_count_q;
      end
      // a replaced candidate, or a trial that ends in a FEF interval, is no frame
      if (anchor_wait_i && action_i inside {ACT_ANCHOR, ACT_FEF}) begin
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
        end else if (commit_done_i && track && !fef_i && !anchor_wait_i && !restored_i &&
                     !active_valid_q && committed_match && commit_in_frame) begin
          // a matching commit in the parameters-needed state takes the next symbol
          active_valid_q <= 1'b1;
          active_q       <= committed_idx_i;
        end
        if (guard_found && (fef_anchor_i || fef_retime_i || restore_i)) begin
          // the frame index taken at the P1 slot passes to the frame after a
          // FEF, and a resumed grid goes on with the index it would have had
          frame_idx_q   <= grid_frame_idx_q;
          frame_count_q <= grid_frame_count_q;
        end
        if (guard_found && fef_retime_i) begin
          // after an open FEF the bank is taken as at a frame start
          active_valid_q <= guard_match;
          active_q       <= committed_idx_i;
        end
        if (guard_found) begin
          next_sym_q <= restore_i ? grid_sym_i + guard_res_i.first_sym : guard_res_i.first_sym;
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
      if (flush_i) begin
        plan_valid_q <= 1'b0;
      end
    end
  end

  // P2 symbols planned since the frame start, cleared by a new grid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_seed_q <= 1'b0;
    end else if (leave_plan || !track) begin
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
  // Outputs
  // ===========================================================================
  assign plan_valid_o      = plan_valid_q;
  assign plan_o            = plan_q;
  assign deliver_take_o    = plan_take && plan_q.deliver;
  assign frame_start_o     = frame_start;
  assign start_match_o     = start_match;
  assign committed_match_o = committed_match;
  assign active_valid_o    = active_valid_q;
  assign active_bank_o     = active_q;
  assign frame_idx_o       = frame_idx_q;
  assign fef_len_o         = active_bank.fef_len;
  assign fef_interval_o    = active_bank.fef_interval;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // a descriptor may be withdrawn only when window control is flushed
  `ZB_ASSERT(plan_hold, plan_valid_o && !plan_ready_i && !flush_i |=> plan_valid_o && $stable
                        (plan_o))
  `ZB_ASSERT(plan_only_in_track, plan_valid_o |-> track || flush_i)
  `ZB_ASSERT_NEVER(plan_take_in_flush, plan_take && flush_i)
  `ZB_ASSERT(plan_no_p1_without_length,
             plan_valid_o && plan_o.slot == SLOT_P1 && !flush_i |-> plan_o.bank_valid || learned_i)
  `ZB_ASSERT(plan_deliver_not_p1, plan_valid_o && plan_o.deliver |-> plan_o.slot != SLOT_P1)
  `ZB_ASSERT_KNOWN(plan_valid_known, plan_valid_o)

endmodule
