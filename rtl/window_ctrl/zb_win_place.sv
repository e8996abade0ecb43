// =============================================================================
// zb_win_place.sv : path delays, placement rule and window offsets
// =============================================================================

module zb_win_place
  import zb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // timer start or stop, kept across an anchor that continues the grid,
    // and the first P2 window of a frame
    input  logic                    restart_i,
    input  logic                    keep_i,
    input  logic                    relatch_i,
    input  logic        [     13:0] advance_i,
    input  logic        [     13:0] zone_advance_i,
    input  logic                    miso_i,
    input  logic                    hold_i,
    // profile result
    input  logic                    res_valid_i,
    input  zb_dp_res_t              res_i,
    // offsets of the window from the grid and from the phase reference
    output logic signed [MoveW-1:0] offset_o,
    output logic signed [MoveW-1:0] ref_offset_o,
    output logic signed [MoveW-1:0] ref_next_o,
    output logic signed [MoveW-1:0] move_o,
    output logic                    placed_o,
    output logic                    ref_pending_o,
    // status
    output logic                    done_o,
    output logic signed [MoveW-1:0] path_first_o,
    output logic signed [MoveW-1:0] path_last_o
);

  `include "zb_assert.svh"

  localparam int BinW = 27;
  localparam int ProdW = BinW + 16;
  localparam int DelayW = 24;
  localparam logic [15:0] Third = 16'd21846;  // 2**16 / 3, rounded up

  function automatic logic signed [MoveW-1:0] sat_move(input logic signed [DelayW-1:0] value);
    if (value > DelayW'(32767)) begin
      return 16'sd32767;
    end else if (value < -DelayW'(32768)) begin
      return -16'sd32768;
    end
    return MoveW'(value);
  endfunction

  // ===========================================================================
  // Bins to samples
  // ===========================================================================
  // The arc positions and their sum share one multiplier, a product a clock.
  localparam int Conversions = 4;

  typedef enum logic [1:0] {
    CONV_FIRST,
    CONV_LAST,
    CONV_SUM,
    CONV_PEAK
  } conv_e;

  logic signed [  BinW-1:0] first_bin_q;
  logic signed [  BinW-1:0] last_bin_q;
  logic signed [  BinW-1:0] peak_bin_q;
  logic signed [       3:0] bin_log2_q;
  logic        [      13:0] guard_q;
  logic                     res_miso_q;
  logic                     conv_run_q;
  conv_e                    conv_q;
  logic                     prod_valid_q;
  conv_e                    prod_conv_q;
  logic signed [ ProdW-1:0] prod_q;
  logic signed [  BinW-1:0] operand;
  logic signed [DelayW-1:0] rounded;
  logic                     delay_valid_q;
  logic signed [DelayW-1:0] first_delay_q;
  logic signed [DelayW-1:0] last_delay_q;
  logic signed [DelayW-1:0] mean_delay_q;
  logic signed [DelayW-1:0] peak_delay_q;
  logic        [       4:0] delay_shift;
  logic signed [ ProdW-1:0] delay_round;
  logic                     conv_stop;

  assign conv_stop = restart_i || relatch_i;

  always_comb begin
    case (conv_q)
      CONV_FIRST: operand = first_bin_q;
      CONV_LAST:  operand = last_bin_q;
      CONV_SUM:   operand = first_bin_q + last_bin_q;
      default:    operand = peak_bin_q;
    endcase
  end

  // cv(v) = (v * 21846 * 2^(e+6) + 2^21) >>> 22 = (v * 21846 + 2^(15-e)) >>> (16-e)
  // The sum of the arc ends is halved in the same rounding, so the window is
  // centred to the nearest sample rather than from two rounded ends.
  assign delay_shift = 5'd16 - {bin_log2_q[3], bin_log2_q} + 5'(prod_conv_q == CONV_SUM);
  assign delay_round = ProdW'(1) <<< (delay_shift - 1'b1);
  assign rounded = DelayW'((prod_q + delay_round) >>> delay_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_bin_q   <= '0;
      last_bin_q    <= '0;
      peak_bin_q    <= '0;
      bin_log2_q    <= '0;
      guard_q       <= '0;
      res_miso_q    <= 1'b0;
      conv_run_q    <= 1'b0;
      conv_q        <= CONV_FIRST;
      prod_valid_q  <= 1'b0;
      prod_conv_q   <= CONV_FIRST;
      prod_q        <= '0;
      delay_valid_q <= 1'b0;
      first_delay_q <= '0;
      last_delay_q  <= '0;
      mean_delay_q  <= '0;
      peak_delay_q  <= '0;
    end else begin
      delay_valid_q <= 1'b0;
      prod_valid_q  <= conv_run_q && !conv_stop;
      prod_conv_q   <= conv_q;
      if (res_valid_i) begin
        first_bin_q <= BinW'(res_i.ref_bin) + BinW'(res_i.arc_first);
        last_bin_q  <= BinW'(res_i.ref_bin) + BinW'(res_i.arc_last);
        peak_bin_q  <= BinW'(res_i.ref_bin) + BinW'(res_i.arc_peak);
        bin_log2_q  <= res_i.bin_log2;
        guard_q     <= res_i.guard;
        res_miso_q  <= res_i.miso;
      end

      if (conv_stop) begin
        conv_run_q <= 1'b0;
      end else if (res_valid_i) begin
        conv_run_q <= 1'b1;
        conv_q     <= CONV_FIRST;
      end else if (conv_run_q) begin
        conv_q <= conv_e'(conv_q + 1'b1);
        if (conv_q == conv_e'(Conversions - 1)) begin
          conv_run_q <= 1'b0;
        end
      end

      if (conv_run_q) begin
        prod_q <= ProdW'(operand) * $signed({1'b0, Third});
      end
      if (prod_valid_q && !conv_stop) begin
        case (prod_conv_q)
          CONV_FIRST: first_delay_q <= rounded;
          CONV_LAST:  last_delay_q <= rounded;
          CONV_SUM:   mean_delay_q <= rounded;
          default: begin
            peak_delay_q  <= rounded;
            delay_valid_q <= 1'b1;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================
  logic signed [ MoveW-1:0] offset_q;
  logic signed [ MoveW-1:0] ref_q;
  logic                     placed_q;
  logic                     done_q;
  logic                     ref_pending_q;
  logic                     fresh_q;
  logic signed [ MoveW-1:0] path_first_q;
  logic signed [ MoveW-1:0] path_last_q;
  logic signed [DelayW-1:0] move_wide;
  logic signed [DelayW-1:0] guard_wide;
  logic signed [DelayW-1:0] advance_wide;
  logic signed [DelayW-1:0] margin;
  logic                     keep;
  logic signed [DelayW-1:0] centre;
  logic signed [DelayW-1:0] target;
  logic signed [DelayW-1:0] low_limit;
  logic signed [DelayW-1:0] high_limit;
  logic signed [ MoveW-1:0] placed_offset;
  logic signed [ MoveW-1:0] earliest_q;
  logic signed [DelayW-1:0] ref_target;
  logic signed [DelayW-1:0] ref_low;
  logic signed [DelayW-1:0] ref_high;
  logic signed [ MoveW-1:0] ref_next;

  assign move_wide = DelayW'(offset_q - ref_q);
  assign guard_wide = $signed({10'b0, guard_q});
  assign advance_wide = $signed({10'b0, advance_i});
  assign margin = guard_wide >>> 4;
  assign keep = (first_delay_q + move_wide >= margin) &&
      (last_delay_q + move_wide <= guard_wide - margin);
  assign centre = (guard_wide >>> 1) - mean_delay_q;
  assign target = DelayW'(ref_q) + centre;
  // never more than half a guard after the end of the guard, whatever the advance
  assign low_limit = -(guard_wide >>> 1) - advance_wide;
  // never more than a guard earlier than the last window, so windows cannot overlap
  assign high_limit = (DelayW'(offset_q) + guard_wide < guard_wide - advance_wide - DelayW'(1)) ?
      DelayW'(offset_q) + guard_wide : guard_wide - advance_wide - DelayW'(1);
  assign placed_offset = MoveW'((target < low_limit) ? low_limit :
      (target > high_limit) ? high_limit : target);

  // next phase reference
  // A MISO window puts the reference at the earliest path rather than at the
  // window, because the pair sums of the channel estimator fail on the phase
  // slope of a path half a guard into it.
  assign ref_target = placed_q ? -DelayW'(earliest_q) :
      DelayW'(offset_q) - advance_wide + DelayW'(zone_advance_i);
  assign ref_low = DelayW'(offset_q) - guard_wide;
  assign ref_high = DelayW'(offset_q) + guard_wide;
  assign ref_next = (hold_i || !miso_i) ? offset_q :
      MoveW'((placed_q && ref_target < ref_low) ? ref_low :
      (placed_q && ref_target > ref_high) ? ref_high : ref_target);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q      <= '0;
      ref_q         <= '0;
      placed_q      <= 1'b0;
      done_q        <= 1'b0;
      ref_pending_q <= 1'b0;
      fresh_q       <= 1'b0;
      earliest_q    <= '0;
      path_first_q  <= '0;
      path_last_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (restart_i) begin
        fresh_q       <= 1'b1;
        ref_pending_q <= 1'b0;
        if (!keep_i) begin
          offset_q <= '0;
          ref_q    <= '0;
          placed_q <= 1'b0;
        end
      end else if (relatch_i) begin
        ref_q         <= ref_next;
        ref_pending_q <= 1'b0;
      end else if (delay_valid_q) begin
        done_q       <= 1'b1;
        placed_q     <= 1'b1;
        fresh_q      <= 1'b0;
        earliest_q   <= sat_move(peak_delay_q - DelayW'(ref_q));
        path_first_q <= sat_move(first_delay_q - advance_wide - DelayW'(ref_q));
        path_last_q  <= sat_move(last_delay_q - advance_wide - DelayW'(ref_q));
        if (!keep) begin
          offset_q <= placed_offset;
        end
        // The first MISO profile of a timer run, kept placement or not, also
        // moves the phase reference at the next P2, to the earliest path. A
        // SISO frame keeps its reference until the next frame, because the
        // channel estimator centres a moved window in its taps, and a
        // reference taken in mid-frame would give the loops a phase step
        // across it.
        if (fresh_q && res_miso_q) begin
          ref_pending_q <= 1'b1;
        end
      end
    end
  end

  assign offset_o      = offset_q;
  assign ref_offset_o  = ref_q;
  assign ref_next_o    = ref_next;
  assign move_o        = offset_q - ref_q;
  assign placed_o      = placed_q;
  assign done_o        = done_q;
  assign ref_pending_o = ref_pending_q;
  assign path_first_o  = path_first_q;
  assign path_last_o   = path_last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(place_offset_in_guard,
             offset_q <= MoveW'(guard_wide) && offset_q >= -MoveW'(guard_wide + (guard_wide >>> 1)))
  `ZB_ASSERT(place_arc_ordered, res_valid_i |-> res_i.arc_first <= res_i.arc_last)
  `ZB_ASSERT(place_peak_in_arc,
             res_valid_i |-> res_i.arc_peak >= res_i.arc_first && res_i.arc_peak <= res_i.arc_last)
  `ZB_ASSERT(place_one_result, res_valid_i |-> !conv_run_q && !prod_valid_q)
  `ZB_ASSERT(place_limits_ordered, delay_valid_q |-> low_limit <= high_limit)
  `ZB_ASSERT_KNOWN(place_done_known, done_o)

endmodule
