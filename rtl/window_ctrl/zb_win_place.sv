// =============================================================================
// zb_win_place.sv : path arc, placement rule and window offsets
// =============================================================================

module zb_win_place
  import zb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // timer start or stop, and the first P2 window of a frame
    input  logic                    restart_i,
    input  logic                    relatch_i,
    input  logic        [     13:0] advance_i,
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

  localparam int Bins = 1024;
  localparam int BinW = 27;
  localparam int ProdW = BinW + 16;
  localparam int DelayW = 24;
  localparam int SpanW = 25;
  localparam logic [15:0] Third = 16'd21846;  // 2**16 / 3, rounded up
  localparam int FirstLead = 4;

  function automatic logic signed [MoveW-1:0] sat_move(input logic signed [DelayW-1:0] value);
    if (value > DelayW'(32767)) begin
      return 16'sd32767;
    end else if (value < -DelayW'(32768)) begin
      return -16'sd32768;
    end
    return MoveW'(value);
  endfunction

  // ===========================================================================
  // Arc
  // ===========================================================================
  logic        [     10:0] arc_len;
  logic        [SpanW-1:0] arc_span;
  logic        [SpanW-1:0] guard_span;
  logic                    arc_inner;
  logic signed [     11:0] first_pos;
  logic signed [     11:0] last_pos;
  logic        [     10:0] outer_sum;
  logic        [      4:0] span_shift;

  assign span_shift = {res_i.bin_log2[3], res_i.bin_log2} + 5'd8;
  assign arc_len    = 11'(Bins) - res_i.gap_max;
  assign arc_span   = SpanW'(arc_len) << span_shift;
  assign guard_span = SpanW'(res_i.guard) * SpanW'(960);
  assign arc_inner  = res_i.two_hits && ((arc_len <= 11'(Bins / 2)) || (arc_span <= guard_span));
  assign outer_sum  = {1'b0, res_i.hit_first} + {1'b0, res_i.hit_last};

  always_comb begin
    if (arc_inner) begin
      first_pos = $signed({2'b0, res_i.gap_to}) - 12'sd1024;
      last_pos  = $signed({2'b0, res_i.gap_from});
    end else if (outer_sum >= 11'(Bins)) begin
      first_pos = $signed({2'b0, res_i.hit_first}) - 12'sd1024;
      last_pos  = $signed({2'b0, res_i.hit_last}) - 12'sd1024;
    end else begin
      first_pos = $signed({2'b0, res_i.hit_first});
      last_pos  = $signed({2'b0, res_i.hit_last});
    end
  end

  // ===========================================================================
  // Bins to samples
  // ===========================================================================
  logic                     arc_valid_q;
  logic signed [  BinW-1:0] first_bin_q;
  logic signed [  BinW-1:0] last_bin_q;
  logic signed [       3:0] bin_log2_q;
  logic        [      13:0] guard_q;
  logic                     res_miso_q;
  logic                     prod_valid_q;
  logic signed [ ProdW-1:0] first_prod_q;
  logic signed [ ProdW-1:0] last_prod_q;
  logic                     delay_valid_q;
  logic signed [DelayW-1:0] first_delay_q;
  logic signed [DelayW-1:0] last_delay_q;
  logic        [       4:0] delay_shift;
  logic signed [ ProdW-1:0] delay_round;

  // cv(v) = (v * 21846 * 2^(e+6) + 2^21) >>> 22 = (v * 21846 + 2^(15-e)) >>> (16-e)
  assign delay_shift = 5'd16 - {bin_log2_q[3], bin_log2_q};
  assign delay_round = ProdW'(1) <<< (delay_shift - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arc_valid_q   <= 1'b0;
      first_bin_q   <= '0;
      last_bin_q    <= '0;
      bin_log2_q    <= '0;
      guard_q       <= '0;
      res_miso_q    <= 1'b0;
      prod_valid_q  <= 1'b0;
      first_prod_q  <= '0;
      last_prod_q   <= '0;
      delay_valid_q <= 1'b0;
      first_delay_q <= '0;
      last_delay_q  <= '0;
    end else begin
      arc_valid_q   <= res_valid_i && !restart_i && !relatch_i;
      prod_valid_q  <= arc_valid_q && !restart_i && !relatch_i;
      delay_valid_q <= prod_valid_q && !restart_i && !relatch_i;
      if (res_valid_i) begin
        first_bin_q <= BinW'(res_i.ref_bin) + BinW'(first_pos);
        last_bin_q  <= BinW'(res_i.ref_bin) + BinW'(last_pos);
        bin_log2_q  <= res_i.bin_log2;
        guard_q     <= res_i.guard;
        res_miso_q  <= res_i.miso;
      end
      if (arc_valid_q) begin
        first_prod_q <= ProdW'(first_bin_q) * $signed({1'b0, Third});
        last_prod_q  <= ProdW'(last_bin_q) * $signed({1'b0, Third});
      end
      if (prod_valid_q) begin
        first_delay_q <= DelayW'((first_prod_q + delay_round) >>> delay_shift);
        last_delay_q  <= DelayW'((last_prod_q + delay_round) >>> delay_shift);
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
  assign centre = (guard_wide - first_delay_q - last_delay_q) >>> 1;
  assign target = DelayW'(ref_q) + centre;
  assign low_limit = -(guard_wide >>> 1);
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
      DelayW'(offset_q) - advance_wide + DelayW'(FirstLead);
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
      earliest_q    <= '0;
      path_first_q  <= '0;
      path_last_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (restart_i) begin
        offset_q      <= '0;
        ref_q         <= '0;
        placed_q      <= 1'b0;
        ref_pending_q <= 1'b0;
      end else if (relatch_i) begin
        ref_q         <= ref_next;
        ref_pending_q <= 1'b0;
      end else if (delay_valid_q) begin
        done_q       <= 1'b1;
        placed_q     <= 1'b1;
        earliest_q   <= sat_move(first_delay_q - DelayW'(ref_q));
        path_first_q <= sat_move(first_delay_q - advance_wide - DelayW'(ref_q));
        path_last_q  <= sat_move(last_delay_q - advance_wide - DelayW'(ref_q));
        if (!keep) begin
          offset_q <= placed_offset;
        end
        // The first MISO profile of a grid also moves the phase reference at
        // the next P2, to the earliest path. A SISO frame keeps its reference
        // until the next frame, because the channel estimator centres a moved
        // window in its taps, and a reference taken in mid-frame would give
        // the loops a phase step across it.
        if (!placed_q && res_miso_q) begin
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
             offset_q <= MoveW'(guard_wide) && offset_q >= -MoveW'(guard_wide))
  `ZB_ASSERT(place_arc_ordered, arc_valid_q |-> first_bin_q <= last_bin_q)
  `ZB_ASSERT(place_gap_bound, res_valid_i |-> res_i.gap_max <= 11'(Bins))
  `ZB_ASSERT(place_limits_ordered, delay_valid_q |-> low_limit <= high_limit)
  `ZB_ASSERT_KNOWN(place_done_known, done_o)

endmodule
