// =============================================================================
// zb_int_check.sv : residual integer carrier check at the pilots
// =============================================================================

module zb_int_check
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          hold_i,
    input  logic                          fd_valid_i,
    input  logic                          fd_ready_i,
    // the check reads the carrier values and a few descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_fd_beat_t                   fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          tag_valid_i,
    // only the continual pilot bit of the tag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_car_tag_t                   tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          tick_valid_i,
    input  logic           [    SeqW-1:0] tick_seq_i,
    // a slip needs at least this power at the shifted positions
    input  logic           [CpPowerW-1:0] floor_i,
    output logic                          power_valid_o,
    output logic           [CpPowerW-1:0] power_o,
    output logic                          apply_o,
    output logic signed    [    NcoW-1:0] step_o,
    output logic                          busy_o,
    output logic                          moved_o,
    output zb_track_stat_t                stat_o
);

  `include "zb_assert.svh"

  localparam int AmpW = FdW + 1;
  localparam int PowShift = 8;
  localparam int CpPowW = 2 * AmpW - PowShift;
  localparam int SumW = CpPowerW;
  localparam int NumShifts = 5;
  localparam int OffW = 8;

  // ===========================================================================
  // Tap and amplitude
  // ===========================================================================
  logic            tap;
  logic [ FdW-1:0] abs_re;
  logic [ FdW-1:0] abs_im;
  logic [ FdW-1:0] amp_max;
  logic [ FdW-1:0] amp_min;
  logic [AmpW-1:0] amp;

  assign tap = fd_valid_i && fd_ready_i && (fd_i.mark == MARK_NONE);

  // the most negative component keeps its magnitude as an unsigned value
  assign abs_re = fd_i.re[FdW-1] ? unsigned'(-fd_i.re) : unsigned'(fd_i.re);
  assign abs_im = fd_i.im[FdW-1] ? unsigned'(-fd_i.im) : unsigned'(fd_i.im);
  assign amp_max = (abs_re >= abs_im) ? abs_re : abs_im;
  assign amp_min = (abs_re >= abs_im) ? abs_im : abs_re;
  assign amp = AmpW'(amp_max) + AmpW'(amp_min >> 1);

  logic                    t1_valid_q;
  logic                    t1_sos_q;
  logic                    t1_eos_q;
  logic         [AmpW-1:0] t1_amp_q;
  logic         [SeqW-1:0] t1_seq_q;
  logic         [SymW-1:0] t1_sym_q;
  logic         [FrmW-1:0] t1_frame_q;
  zb_fft_size_e            t1_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= tap;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap) begin
      t1_sos_q   <= fd_i.sos;
      t1_eos_q   <= fd_i.eos;
      t1_amp_q   <= amp;
      t1_seq_q   <= fd_i.desc.seq;
      t1_sym_q   <= fd_i.desc.sym_idx;
      t1_frame_q <= fd_i.desc.frame_idx;
      t1_size_q  <= fd_i.desc.fft_size;
    end
  end

  // ===========================================================================
  // Symbol bookkeeping
  // ===========================================================================
  logic                    sos;
  logic                    eos;
  logic                    prev_valid_q;
  logic         [SeqW-1:0] prev_seq_q;
  logic         [SymW-1:0] prev_sym_q;
  logic         [FrmW-1:0] prev_frame_q;
  logic                    cur_adjacent_q;
  logic         [SeqW-1:0] cur_seq_q;
  zb_fft_size_e            cur_size_q;
  logic                    cur_cp_q;
  logic                    adjacent;

  assign sos = t1_valid_q && t1_sos_q;
  assign eos = t1_valid_q && t1_eos_q;
  assign adjacent = prev_valid_q && (t1_seq_q == prev_seq_q + 1'b1) &&
      (t1_frame_q == prev_frame_q) && (t1_sym_q == prev_sym_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_seq_q     <= '0;
      prev_sym_q     <= '0;
      prev_frame_q   <= '0;
      cur_adjacent_q <= 1'b0;
      cur_seq_q      <= '0;
      cur_size_q     <= FFT_1K;
      cur_cp_q       <= 1'b0;
    end else begin
      if (sos) begin
        prev_valid_q   <= 1'b1;
        prev_seq_q     <= t1_seq_q;
        prev_sym_q     <= t1_sym_q;
        prev_frame_q   <= t1_frame_q;
        cur_adjacent_q <= adjacent;
        cur_seq_q      <= t1_seq_q;
        cur_size_q     <= t1_size_q;
      end
      if (t1_valid_q) begin
        cur_cp_q <= (sos ? 1'b0 : cur_cp_q) || tag_i.cont;
      end
    end
  end

  // ===========================================================================
  // Shift sums
  // ===========================================================================
  // Sum index 0 to 4 stands for shifts -2 to +2. Beat c adds its own
  // power to the shifts whose CP is at c, c-1 or c-2, and the powers of c-1
  // and c-2 to the negative shifts of a CP at c, so no sum waits for a later
  // beat and nothing drains at the end of a symbol. Powers rather than
  // amplitudes are summed, because a boosted scattered pilot next to a CP
  // otherwise comes close to the CP's own amplitude with few CPs.
  // the low bits of the square are below the noise of every sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*AmpW-1:0] t1_square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CpPowW-1:0] t1_pow;
  logic [CpPowW-1:0] amp1_q;
  logic [CpPowW-1:0] amp2_q;
  logic              cont1_q;
  logic              cont2_q;
  logic [CpPowW-1:0] near1;
  logic [CpPowW-1:0] near2;
  logic              cp_back1;
  logic              cp_back2;
  logic [  SumW-1:0] sum_q     [NumShifts];
  logic [  SumW-1:0] final_q   [NumShifts];
  logic [  SumW-1:0] sum_next  [NumShifts];
  logic [CpPowW-1:0] addend    [NumShifts];

  assign t1_square = t1_amp_q * t1_amp_q;
  assign t1_pow = t1_square[2*AmpW-1:PowShift];
  assign near1 = sos ? '0 : amp1_q;
  assign near2 = sos ? '0 : amp2_q;
  assign cp_back1 = !sos && cont1_q;
  assign cp_back2 = !sos && cont2_q;

  assign addend[0] = tag_i.cont ? near2 : '0;
  assign addend[1] = tag_i.cont ? near1 : '0;
  assign addend[2] = tag_i.cont ? t1_pow : '0;
  assign addend[3] = cp_back1 ? t1_pow : '0;
  assign addend[4] = cp_back2 ? t1_pow : '0;

  for (genvar s = 0; s < NumShifts; s++) begin : g_sum
    assign sum_next[s] = (sos ? '0 : sum_q[s]) + SumW'(addend[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q[s]   <= '0;
        final_q[s] <= '0;
      end else if (t1_valid_q) begin
        sum_q[s] <= sum_next[s];
        if (t1_eos_q) begin
          final_q[s] <= sum_next[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp1_q  <= '0;
      amp2_q  <= '0;
      cont1_q <= 1'b0;
      cont2_q <= 1'b0;
    end else if (t1_valid_q) begin
      amp1_q  <= t1_pow;
      amp2_q  <= near1;
      cont1_q <= tag_i.cont;
      cont2_q <= cp_back1;
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  // One comparator walks the shifts in the order 0, -1, +1, -2, +2 and then
  // checks the margin of the winner against shift 0.
  localparam int StepW = 3;
  localparam int StepMargin = NumShifts;

  logic                     dec_q;
  logic         [StepW-1:0] step_q;
  logic                     dec_cp_q;
  logic                     dec_adjacent_q;
  logic         [ SeqW-1:0] dec_seq_q;
  zb_fft_size_e             dec_size_q;
  logic         [      2:0] best_q;
  logic         [      2:0] cand;
  logic         [ SumW-1:0] cmp_a;
  logic         [ SumW-1:0] cmp_b;
  logic                     greater;
  logic                     above_floor;
  logic                     dec_last;

  always_comb begin
    case (step_q)
      3'd1:    cand = 3'd1;
      3'd2:    cand = 3'd3;
      3'd3:    cand = 3'd0;
      default: cand = 3'd4;
    endcase
  end

  always_comb begin
    if (step_q == StepW'(StepMargin)) begin
      cmp_a = final_q[best_q];
      cmp_b = final_q[2] + (final_q[2] >> 2);
    end else begin
      cmp_a = final_q[cand];
      cmp_b = final_q[best_q];
    end
  end

  assign greater = cmp_a > cmp_b;
  assign above_floor = final_q[best_q] >= floor_i;
  assign dec_last = dec_q && (step_q == StepW'(StepMargin));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q          <= 1'b0;
      step_q         <= '0;
      best_q         <= 3'd2;
      dec_cp_q       <= 1'b0;
      dec_adjacent_q <= 1'b0;
      dec_seq_q      <= '0;
      dec_size_q     <= FFT_1K;
    end else if (eos) begin
      dec_q          <= 1'b1;
      step_q         <= 3'd1;
      best_q         <= 3'd2;
      dec_cp_q       <= (!sos && cur_cp_q) || tag_i.cont;
      dec_adjacent_q <= sos ? adjacent : cur_adjacent_q;
      dec_seq_q      <= sos ? t1_seq_q : cur_seq_q;
      dec_size_q     <= sos ? t1_size_q : cur_size_q;
    end else if (dec_q) begin
      if (dec_last) begin
        dec_q <= 1'b0;
      end else begin
        step_q <= step_q + 1'b1;
        if (greater) begin
          best_q <= cand;
        end
      end
    end
  end

  // ===========================================================================
  // Slip history, muting and correction
  // ===========================================================================
  logic                      hist_valid_q;
  logic           [     2:0] hist_q;
  logic                      pend_q;
  logic                      wait_q;
  logic           [SeqW-1:0] wait_seq_q;
  logic signed    [NcoW-1:0] step_word_q;
  zb_track_stat_t            stat_q;
  logic           [     2:0] winner;
  logic signed    [OffW-1:0] winner_off;
  logic           [SeqW-1:0] seq_after;
  logic                      muted;
  logic                      checked;
  logic                      slip;
  logic                      apply;
  logic           [     4:0] word_shift;

  assign winner = (best_q != 3'd2 && greater && above_floor) ? best_q : 3'd2;
  assign winner_off = OffW'(signed'({1'b0, winner}) - 4'sd2);
  assign seq_after = dec_seq_q - wait_seq_q;
  assign muted = pend_q || (wait_q && seq_after[SeqW-1]);
  assign checked = dec_cp_q && !muted;
  assign slip = dec_last && checked && hist_valid_q && dec_adjacent_q && (winner != 3'd2)
      && (winner == hist_q);
  assign apply = tick_valid_i && pend_q && !stat_q.int_slip;
  assign word_shift = 5'(32 - fft_log2(dec_size_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= 1'b0;
      hist_q       <= 3'd2;
      pend_q       <= 1'b0;
      wait_q       <= 1'b0;
      wait_seq_q   <= '0;
      step_word_q  <= '0;
      stat_q       <= '0;
    end else begin
      stat_q.int_slip <= slip;

      if (dec_last) begin
        if (!checked || slip) begin
          hist_valid_q <= 1'b0;
        end else begin
          hist_valid_q <= 1'b1;
          hist_q       <= winner;
        end
        if (wait_q && !muted) begin
          wait_q <= 1'b0;
        end
      end

      if (slip) begin
        stat_q.int_off <= winner_off;
      end

      if (slip && !hold_i) begin
        pend_q      <= 1'b1;
        step_word_q <= NcoW'(winner_off) <<< word_shift;
      end else if (apply) begin
        pend_q     <= 1'b0;
        wait_q     <= 1'b1;
        wait_seq_q <= tick_seq_i;
      end
    end
  end

  // A symbol whose pilots may sit off their positions, from the first
  // nonzero winner until the corrected symbols arrive
  assign busy_o = pend_q || wait_q || (hist_valid_q && (hist_q != 3'd2));
  assign moved_o = dec_last && checked && (winner != 3'd2);
  assign power_valid_o = dec_last && checked;
  assign power_o = final_q[2];
  assign apply_o = apply;
  assign step_o = step_word_q;
  assign stat_o = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(tag_aligned_check, tag_valid_i == t1_valid_q)
  `ZB_ASSERT_NEVER(slip_pending_muted, slip && pend_q)
  `ZB_ASSERT_NEVER(eos_during_decision, eos && dec_q)
  `ZB_ASSERT_KNOWN(slip_known, stat_o.int_slip)

endmodule
