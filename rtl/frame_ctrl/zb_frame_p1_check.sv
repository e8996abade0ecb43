// =============================================================================
// zb_frame_p1_check.sv : P1 window, decode deadline and miss count
// =============================================================================

module zb_frame_p1_check
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // P1 detector
    input  logic                         p1_valid_i,
    input  zb_p1_res_t                   p1_i,
    input  logic                         peak_valid_i,
    input  logic             [SidxW-1:0] peak_end_i,
    input  logic                         td_valid_i,
    // frame state
    input  zb_frame_action_e             action_i,
    input  logic                         track_i,
    input  logic                         anchor_wait_i,
    input  logic                         guard_found_i,
    input  logic             [SidxW-1:0] p1_range_i,
    input  logic             [     23:0] fef_len_i,
    input  logic                         tick_valid_i,
    input  zb_tick_t                     tick_i,
    // registered detector results
    output logic                         p1_valid_o,
    output zb_p1_res_t                   p1_o,
    output logic                         peak_valid_o,
    output logic             [SidxW-1:0] peak_end_o,
    // judgement
    output logic                         in_window_o,
    output logic                         miss_due_o,
    output logic                         anchor_due_o,
    output logic                         window_o,
    output logic                         hold_o,
    output logic             [SidxW-1:0] pred_end_o,
    output logic             [      3:0] miss_count_o
);

  `include "zb_assert.svh"

  localparam int DeadlineW = 13;
  localparam logic [DeadlineW-1:0] DecodeDeadline = 13'd5000;  // clocks after a peak decision
  // A peak is decided 64 samples after its best sample and reaches the state
  // machine a few samples later. Under an echo the P1 end given with it can
  // lie up to 256 samples before that best sample.
  localparam int OpenW = 15;
  localparam logic [OpenW-1:0] PeakLatency = 15'd336;

  // ===========================================================================
  // Detector results, registered once before they are judged
  // ===========================================================================
  logic                   p1_valid_q;
  zb_p1_res_t             p1_q;
  logic                   peak_valid_q;
  logic       [SidxW-1:0] peak_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q   <= 1'b0;
      p1_q         <= '0;
      peak_valid_q <= 1'b0;
      peak_end_q   <= '0;
    end else begin
      p1_valid_q   <= p1_valid_i;
      peak_valid_q <= peak_valid_i;
      if (p1_valid_i) begin
        p1_q <= p1_i;
      end
      if (peak_valid_i) begin
        peak_end_q <= peak_end_i;
      end
    end
  end

  // ===========================================================================
  // Distance from the predicted end
  // ===========================================================================
  logic                        window_q;
  logic                        armed_q;
  logic                        wait_q;
  logic                        after_q;
  logic        [    SidxW-1:0] pred_end_q;
  logic        [          3:0] miss_q;
  logic        [DeadlineW-1:0] deadline_q;
  logic                        pend_q;
  logic        [    SidxW-1:0] pend_end_q;
  logic        [    OpenW-1:0] open_q;
  logic                        closed_q;
  logic                        hold_tick_q;

  logic signed [    SidxW-1:0] result_dev;
  logic        [    SidxW-1:0] result_dist;
  logic signed [    SidxW-1:0] peak_dev;
  logic        [    SidxW-1:0] peak_dist;
  logic                        result_in_range;
  logic                        peak_in_range;

  assign result_dev      = p1_q.end_idx - pred_end_q;
  assign result_dist     = result_dev[SidxW-1] ? $unsigned(-result_dev) : $unsigned(result_dev);
  assign peak_dev        = peak_end_q - pred_end_q;
  assign peak_dist       = peak_dev[SidxW-1] ? $unsigned(-peak_dev) : $unsigned(peak_dev);
  assign result_in_range = result_dist <= p1_range_i;
  assign peak_in_range   = peak_dist <= p1_range_i;

  // ===========================================================================
  // Search close and decode deadline
  // ===========================================================================
  // The search stays open until every P1 that ends in the window has been
  // decided. A P1 decided in the window is waited for until its result or
  // its own deadline, so the deadline moves with the detected end.
  logic peak_pending;
  logic pend_done;
  logic counting;
  logic [OpenW-1:0] close_len;

  assign close_len = OpenW'(p1_range_i) + PeakLatency;
  assign peak_pending = peak_valid_q && armed_q && !anchor_wait_i && peak_in_range;
  assign pend_done = pend_q && ((deadline_q == DecodeDeadline) ||
                                (p1_valid_q && p1_q.end_idx == pend_end_q));
  assign counting = (pend_q || anchor_wait_i) && (deadline_q != DecodeDeadline);

  assign miss_due_o = wait_q && after_q && closed_q && !pend_q;
  assign anchor_due_o = anchor_wait_i && (deadline_q == DecodeDeadline);

  // ===========================================================================
  // State
  // ===========================================================================
  logic clear_window;
  logic fef_next;

  assign clear_window = action_i inside {ACT_ACQUIRE, ACT_RETIME, ACT_CONFIRM, ACT_FEF,
                                         ACT_ANCHOR, ACT_LOST, ACT_STOP, ACT_LOSS};
  // a timed interval, found or due, checks the T2 P1 after it
  assign fef_next = (action_i == ACT_FEF_TIMED) || (action_i == ACT_FEF_LOST && fef_len_i >=
                                                    FefTimedMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q    <= 1'b0;
      armed_q     <= 1'b0;
      wait_q      <= 1'b0;
      after_q     <= 1'b0;
      pred_end_q  <= '0;
      miss_q      <= '0;
      deadline_q  <= '0;
      pend_q      <= 1'b0;
      pend_end_q  <= '0;
      open_q      <= '0;
      closed_q    <= 1'b0;
      hold_tick_q <= 1'b0;
    end else begin
      hold_tick_q <= wait_q && after_q && (hold_tick_q || (tick_valid_i && track_i));
      if (counting) begin
        deadline_q <= deadline_q + 1'b1;
      end
      if (pend_done) begin
        pend_q <= 1'b0;
      end
      if (peak_pending) begin
        pend_q     <= 1'b1;
        pend_end_q <= peak_end_q;
        deadline_q <= '0;
      end

      // samples since the first slot after the P1 slot
      if (wait_q && after_q && td_valid_i && !closed_q) begin
        open_q <= open_q + 1'b1;
        if (open_q + 1'b1 >= close_len) begin
          closed_q <= 1'b1;
        end
      end

      if (tick_valid_i && track_i) begin
        if (tick_i.desc.last) begin
          window_q <= 1'b1;
        end
        if (tick_i.desc.slot == SLOT_P1) begin
          window_q   <= 1'b1;
          armed_q    <= 1'b1;
          wait_q     <= 1'b1;
          after_q    <= 1'b0;
          closed_q   <= 1'b0;
          pend_q     <= 1'b0;
          pred_end_q <= tick_i.start + P1Len;
        end else if (wait_q && !after_q) begin
          after_q  <= 1'b1;
          open_q   <= '0;
          closed_q <= 1'b0;
        end
      end

      if (clear_window) begin
        window_q <= 1'b0;
        armed_q  <= 1'b0;
        wait_q   <= 1'b0;
        pend_q   <= 1'b0;
      end
      if (guard_found_i ||
          (action_i inside {ACT_CONFIRM, ACT_FEF, ACT_FEF_TIMED, ACT_LOST, ACT_STOP, ACT_LOSS})) begin
        miss_q <= '0;
      end
      if (action_i inside {ACT_ANCHOR, ACT_REPEAK}) begin
        deadline_q <= '0;
      end
      if (action_i inside {ACT_MISS, ACT_FEF_LOST}) begin
        window_q <= 1'b0;
        wait_q   <= 1'b0;
        miss_q   <= miss_q + 1'b1;
      end
      if (fef_next) begin
        // the next T2 P1 ends fef_len samples after the FEF P1 end
        pred_end_q <= pred_end_q + SidxW'(fef_len_i);
        window_q   <= 1'b1;
        armed_q    <= 1'b1;
        wait_q     <= 1'b1;
        after_q    <= 1'b0;
        closed_q   <= 1'b0;
        pend_q     <= 1'b0;
      end else if (action_i == ACT_FEF_LOST) begin
        armed_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign p1_valid_o   = p1_valid_q;
  assign p1_o         = p1_q;
  assign peak_valid_o = peak_valid_q;
  assign peak_end_o   = peak_end_q;
  assign in_window_o  = armed_q && result_in_range;
  assign window_o     = window_q;
  assign hold_o       = wait_q && after_q;
  assign pred_end_o   = pred_end_q;
  assign miss_count_o = miss_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(pend_only_armed, pend_q |-> armed_q)
  `ZB_ASSERT_NEVER(pend_in_trial, pend_q && anchor_wait_i)
  `ZB_ASSERT(closed_after_tick, closed_q && wait_q |-> after_q)
  `ZB_ASSERT_KNOWN(miss_due_known, miss_due_o)
  // the hold ends before the second slot after the P1 slot starts, so the
  // FFT never holds more than the two sets it has
  `ZB_ASSERT_NEVER(hold_past_two_slots, tick_valid_i && track_i && hold_o && hold_tick_q)

endmodule
