// =============================================================================
// zb_symbol_timer.sv : slot boundaries, plan handshake and FFT windows
// =============================================================================

module zb_symbol_timer
  import zb_pkg::*;
#(
    localparam int SlotW = 17
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // only the FEF lengths of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     td_valid_i,
    input  logic         [SidxW-1:0] td_idx_i,
    input  logic                     start_i,
    input  logic         [SidxW-1:0] first_start_i,
    input  logic         [SlotW-1:0] symbol_len_i,
    input  logic         [     13:0] advance_i,
    input  logic                     ready_i,
    input  logic                     stop_i,
    // advance of a searched grid, known some symbols after its start
    input  logic                     place_valid_i,
    input  logic         [     13:0] place_advance_i,
    input  logic                     plan_valid_i,
    output logic                     plan_ready_o,
    input  zb_sym_desc_t             plan_i,
    output logic                     tick_valid_o,
    output zb_tick_t                 tick_o,
    output logic                     win_valid_o,
    output zb_win_cmd_t              win_o,
    // window placement
    input  logic signed  [MoveW-1:0] offset_i,
    input  logic signed  [MoveW-1:0] ref_offset_i,
    input  logic signed  [MoveW-1:0] ref_next_i,
    input  logic                     ref_pending_i,
    output logic                     run_o,
    output zb_sym_desc_t             last_o,
    output logic                     relatch_o,
    output logic         [ SeqW-1:0] next_seq_o,
    output logic         [     13:0] advance_o
);

  `include "zb_assert.svh"

  localparam int FefLenW = 24;
  localparam int GuardW = 14;

  // ===========================================================================
  // Slot length
  // ===========================================================================
  function automatic logic [SidxW-1:0] slot_len(zb_slot_e slot, zb_fft_size_e size,
                                                zb_guard_e guard, logic [FefLenW-1:0] fef_samples);
    case (slot)
      SLOT_P1:  return P1Len;
      SLOT_FEF: return SidxW'(fef_samples);
      default:  return (32'd1 << fft_log2(size)) + SidxW'(guard_len(size, guard));
    endcase
  endfunction

  // ===========================================================================
  // Boundary detection
  // ===========================================================================
  logic               run_q;
  logic               ready_q;
  logic [       13:0] advance_q;
  logic [  SidxW-1:0] bound_q;
  logic [  SlotW-1:0] miss_len_q;
  logic               hit_q;
  logic               missed_q;
  logic [  SidxW-1:0] due;
  logic               take;
  logic               miss;
  logic [FefLenW-1:0] fef_len;

  assign due = td_idx_i - bound_q;
  assign take = plan_ready_o && plan_valid_i;
  assign miss = plan_ready_o && !plan_valid_i;
  assign fef_len = cfg_i.bank[plan_i.bank].fef_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      ready_q    <= 1'b0;
      advance_q  <= '0;
      bound_q    <= '0;
      miss_len_q <= '0;
      hit_q      <= 1'b0;
      missed_q   <= 1'b0;
    end else if (stop_i) begin
      run_q   <= 1'b0;
      ready_q <= 1'b0;
      hit_q   <= 1'b0;
    end else if (start_i) begin
      run_q      <= 1'b1;
      ready_q    <= ready_i;
      advance_q  <= advance_i;
      bound_q    <= first_start_i;
      miss_len_q <= symbol_len_i;
      hit_q      <= 1'b0;
    end else begin
      hit_q <= run_q && td_valid_i && !due[SidxW-1] && !hit_q;
      if (place_valid_i) begin
        ready_q   <= 1'b1;
        advance_q <= place_advance_i;
      end
      if (take) begin
        bound_q <= bound_q + slot_len(plan_i.slot, plan_i.fft_size, plan_i.guard, fef_len);
      end else if (miss) begin
        bound_q  <= bound_q + SidxW'(miss_len_q);
        missed_q <= 1'b1;
      end
    end
  end

  // no descriptor is taken in the cycle of an abort
  assign plan_ready_o = hit_q && !stop_i && !start_i;

  // ===========================================================================
  // Ticks and windows
  // ===========================================================================
  logic         [  SeqW-1:0] seq_q;
  logic                      tick_valid_q;
  zb_tick_t                  tick_q;
  logic                      win_valid_q;
  zb_win_cmd_t               win_q;
  zb_sym_desc_t              stamped;
  logic                      window;
  logic         [GuardW-1:0] guard_samples;
  logic                      relatch;
  logic                      first_window_q;
  zb_sym_desc_t              last_q;

  // a searched grid sends no window before its advance is placed
  assign window = plan_i.deliver && ready_q && (plan_i.slot inside {SLOT_P2, SLOT_DATA, SLOT_FC});
  assign guard_samples = guard_len(plan_i.fft_size, plan_i.guard);

  // the first P2 of a frame, the next P2 after a first MISO profile and the
  // first window of a run take a new phase reference
  assign relatch = take && window && (((plan_i.slot == SLOT_P2) &&
      ((plan_i.sym_idx == '0) || ref_pending_i)) || first_window_q);

  always_comb begin
    stamped = plan_i;
    stamped.seq = seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_window_q <= 1'b0;
    end else if (stop_i) begin
      first_window_q <= 1'b0;
    end else if (start_i) begin
      first_window_q <= 1'b1;
    end else if (take && window) begin
      first_window_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= '0;
      tick_valid_q <= 1'b0;
      tick_q       <= '0;
      win_valid_q  <= 1'b0;
      win_q        <= '0;
      last_q       <= '0;
    end else begin
      tick_valid_q <= take;
      win_valid_q  <= take && window;
      if (take) begin
        tick_q.start <= bound_q;
        tick_q.desc  <= stamped;
        last_q       <= stamped;
        if (window) begin
          seq_q       <= seq_q + 1'b1;
          win_q.start <= bound_q + SidxW'(guard_samples - advance_q) - SidxW'(offset_i);
          win_q.move  <= offset_i - (relatch ? ref_next_i : ref_offset_i);
          win_q.desc  <= stamped;
        end
      end
    end
  end

  assign tick_valid_o = tick_valid_q;
  assign tick_o = tick_q;
  assign win_valid_o = win_valid_q;
  assign win_o = win_q;
  assign run_o = run_q;
  assign last_o = last_q;
  assign relatch_o = relatch;
  assign next_seq_o = seq_q;
  assign advance_o = advance_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(plan_missed, miss)
  `ZB_ASSERT_NEVER(plan_missed_sticky, missed_q)
  `ZB_ASSERT_NEVER(fef_len_nonzero, take && plan_i.slot == SLOT_FEF && fef_len == '0)
  `ZB_ASSERT(plan_ready_pulse, plan_ready_o |=> !plan_ready_o)
  // the window starts after its boundary
  `ZB_ASSERT(win_after_boundary, take && window |-> $signed
                                 (MoveW'(guard_samples) - MoveW'(advance_q) - offset_i) > 0)
  `ZB_ASSERT(advance_in_guard, take && window |-> advance_q < guard_samples)
  `ZB_ASSERT_NEVER(place_without_run, place_valid_i && !run_q && !start_i)
  `ZB_ASSERT_KNOWN(tick_valid_known, tick_valid_o)
  `ZB_ASSERT_KNOWN(win_valid_known, win_valid_o)

endmodule
