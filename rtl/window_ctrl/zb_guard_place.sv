// =============================================================================
// zb_guard_place.sv : first window advance from the prefix difference bins
// =============================================================================

module zb_guard_place
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int BinW = TermW + 11
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    // last placement term, then the bins through the read port
    input  logic                 start_i,
    input  logic                 fine_i,
    input  logic [GuardLenW-1:0] glen_i,
    output logic                 idle_o,
    output logic [PlaceBinW-1:0] read_bin_o,
    input  logic [     BinW-1:0] read_value_i,
    output logic                 valid_o,
    output logic [GuardLenW-1:0] advance_o,
    output logic [GuardLenW-1:0] zone_advance_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int AccW = BinW + PlaceBinW + 1;
  localparam int MomW = AccW + PlaceBinW;
  localparam int NumW = MomW + 6;
  localparam int PosW = 10;
  localparam int ProdW = PosW + GuardLenW;
  localparam int FracW = 5;

  typedef enum logic [3:0] {
    PLACE_IDLE,
    PLACE_RANGE,
    PLACE_LEVEL,
    PLACE_UP,
    PLACE_DOWN,
    PLACE_QUIET,
    PLACE_DIV,
    PLACE_OUT,
    PLACE_EDGE,
    PLACE_ZONE,
    PLACE_END
  } place_state_e;

  // ===========================================================================
  // Quiet span
  // ===========================================================================
  // The bins hold the prefix mismatch of the placement windows. Bins in the
  // span where every path repeats its own prefix hold noise and the drift of
  // a sampling offset alone, the others hold the power of at least one path.
  // The run of bins below twice the lowest bin plus a sixty-fourth of the range,
  // around the lowest bin, marks the span. The doubled floor keeps a span
  // lifted by the drift in one piece, whose bins scatter with their few
  // terms, and the run keeps a single low bin of a path region, which a few
  // terms allow, from being taken. The run and one bin
  // on each side then weigh in by their distance below half of the
  // range, which lets the bins at the edges of the span count by the part of
  // them it covers. The weighted centre is the middle of the span. The last
  // pass reads the bins from the last one down, so the moment comes from
  // tail sums. The end of the span is where the earliest path begins its
  // useful part. The bin above the run holds it, and the part of that bin
  // below the level of the next bin up places it to a thirty-second of a bin.
  place_state_e                 state_q;
  logic         [PlaceBinW-1:0] index_q;
  logic         [PlaceBinW-1:0] last_bin;
  logic         [     BinW-1:0] low_q;
  logic         [PlaceBinW-1:0] low_bin_q;
  logic         [     BinW-1:0] high_q;
  logic         [       BinW:0] run_level_q;
  logic         [     BinW-1:0] weight_level_q;
  logic         [PlaceBinW-1:0] run_lo_q;
  logic         [PlaceBinW-1:0] run_hi_q;
  logic                         in_run;
  logic                         in_span;
  logic         [     BinW-1:0] quiet;
  logic         [     AccW-1:0] tail_q;
  logic         [     AccW-1:0] tail_next;
  logic         [     MomW-1:0] moment_q;
  logic         [     NumW-1:0] rem_q;
  logic         [     NumW-1:0] divisor_q;
  logic         [     PosW-1:0] pos_q;
  logic         [          3:0] step_q;
  logic         [  GuardLenW:0] centre;
  logic         [  GuardLenW:0] span_end;
  logic         [  GuardLenW:0] advance;
  logic         [GuardLenW-1:0] advance_q;
  logic         [  PlaceBinW:0] edge_bin;
  logic         [     BinW-1:0] edge_q;
  logic         [     BinW-1:0] loud_q;
  logic         [    FracW-1:0] frac_q;
  logic         [  GuardLenW:0] zone_advance;
  logic         [GuardLenW-1:0] zone_advance_q;
  logic                         valid_q;

  assign last_bin = fine_i ? PlaceBinW'(31) : PlaceBinW'(15);
  assign read_bin_o = index_q;
  assign in_run = (BinW + 1)'(read_value_i) < run_level_q;
  assign in_span = ((PlaceBinW + 1)'(index_q) + 1'b1 >= (PlaceBinW + 1)'(run_lo_q))
      && ((PlaceBinW + 1)'(index_q) <= (PlaceBinW + 1)'(run_hi_q) + 1'b1);
  assign quiet = (in_span && weight_level_q > read_value_i) ? weight_level_q - read_value_i : '0;
  assign tail_next = tail_q + AccW'(quiet);

  // samples from the window start to the middle, rounded
  assign centre = (GuardLenW + 1)'((ProdW'(pos_q) * ProdW'(glen_i) + (ProdW'(1) << (fine_i ? 8 : 7)))
      >> (fine_i ? 9 : 8));
  assign span_end = (GuardLenW + 1)'(glen_i) << 1;
  always_comb begin
    advance = span_end - centre;
    if (advance > (GuardLenW + 1)'(glen_i - 1'b1)) begin
      advance = (GuardLenW + 1)'(glen_i - 1'b1);
    end
  end

  // the end of the span comes through the centre product in the last state
  assign edge_bin = (PlaceBinW + 1)'(run_hi_q) + 1'b1;
  always_comb begin
    zone_advance = (run_hi_q == last_bin) ? '0 : span_end - centre;
    if (zone_advance > (GuardLenW + 1)'(glen_i - 1'b1)) begin
      zone_advance = (GuardLenW + 1)'(glen_i - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PLACE_IDLE;
      index_q        <= '0;
      low_q          <= '0;
      low_bin_q      <= '0;
      high_q         <= '0;
      run_level_q    <= '0;
      weight_level_q <= '0;
      run_lo_q       <= '0;
      run_hi_q       <= '0;
      tail_q         <= '0;
      moment_q       <= '0;
      rem_q          <= '0;
      divisor_q      <= '0;
      pos_q          <= '0;
      step_q         <= '0;
      advance_q      <= '0;
      edge_q         <= '0;
      loud_q         <= '0;
      frac_q         <= '0;
      zone_advance_q <= '0;
      valid_q        <= 1'b0;
    end else if (clear_i) begin
      state_q <= PLACE_IDLE;
      valid_q <= 1'b0;
    end else begin
      valid_q <= 1'b0;
      case (state_q)
        PLACE_IDLE: begin
          if (start_i) begin
            state_q <= PLACE_RANGE;
            index_q <= '0;
          end
        end
        PLACE_RANGE: begin
          if (index_q == '0 || read_value_i < low_q) begin
            low_q     <= read_value_i;
            low_bin_q <= index_q;
          end
          if (index_q == '0 || read_value_i > high_q) begin
            high_q <= read_value_i;
          end
          if (index_q == last_bin) begin
            state_q <= PLACE_LEVEL;
          end else begin
            index_q <= index_q + 1'b1;
          end
        end
        PLACE_LEVEL: begin
          run_level_q    <= ((BinW + 1)'(low_q) << 1) + (BinW + 1)'((high_q - low_q) >> 6);
          weight_level_q <= BinW'(((BinW + 1)'(low_q) + (BinW + 1)'(high_q)) >> 1);
          run_lo_q       <= low_bin_q;
          run_hi_q       <= low_bin_q;
          edge_q         <= high_q;
          loud_q         <= high_q;
          tail_q         <= '0;
          moment_q       <= '0;
          if (low_bin_q != last_bin) begin
            state_q <= PLACE_UP;
            index_q <= low_bin_q + 1'b1;
          end else if (low_bin_q != '0) begin
            state_q <= PLACE_DOWN;
            index_q <= low_bin_q - 1'b1;
          end else begin
            state_q <= PLACE_QUIET;
            index_q <= last_bin;
          end
        end
        PLACE_UP: begin
          if (in_run) begin
            run_hi_q <= index_q;
          end
          if (in_run && index_q != last_bin) begin
            index_q <= index_q + 1'b1;
          end else if (low_bin_q != '0) begin
            state_q <= PLACE_DOWN;
            index_q <= low_bin_q - 1'b1;
          end else begin
            state_q <= PLACE_QUIET;
            index_q <= last_bin;
          end
        end
        PLACE_DOWN: begin
          if (in_run) begin
            run_lo_q <= index_q;
          end
          if (in_run && index_q != '0) begin
            index_q <= index_q - 1'b1;
          end else begin
            state_q <= PLACE_QUIET;
            index_q <= last_bin;
          end
        end
        PLACE_QUIET: begin
          tail_q <= tail_next;
          if ((PlaceBinW + 1)'(index_q) == edge_bin) begin
            edge_q <= read_value_i;
          end
          if ((PlaceBinW + 1)'(index_q) == edge_bin + 1'b1) begin
            loud_q <= read_value_i;
          end
          if (index_q != '0) begin
            moment_q <= moment_q + MomW'(tail_next);
            index_q  <= index_q - 1'b1;
          end else begin
            state_q   <= PLACE_DIV;
            rem_q     <= (NumW'(moment_q) << 5) + (NumW'(tail_next) << 4);
            divisor_q <= NumW'(tail_next) << (PosW - 1);
            pos_q     <= '0;
            step_q    <= '0;
          end
        end
        PLACE_DIV: begin
          if (divisor_q == '0) begin
            // a flat profile leaves the window in the middle of the guard
            state_q        <= PLACE_IDLE;
            advance_q      <= glen_i >> 1;
            zone_advance_q <= glen_i >> 1;
            valid_q        <= 1'b1;
          end else begin
            if (rem_q >= divisor_q) begin
              rem_q <= rem_q - divisor_q;
              pos_q <= {pos_q[PosW-2:0], 1'b1};
            end else begin
              pos_q <= {pos_q[PosW-2:0], 1'b0};
            end
            divisor_q <= divisor_q >> 1;
            step_q    <= step_q + 1'b1;
            if (step_q == 4'(PosW - 1)) begin
              state_q <= PLACE_OUT;
            end
          end
        end
        PLACE_OUT: begin
          state_q   <= PLACE_EDGE;
          advance_q <= GuardLenW'(advance);
          rem_q     <= (loud_q > edge_q) ? NumW'(loud_q - edge_q) << FracW : '0;
          divisor_q <= (loud_q > low_q) ? NumW'(loud_q - low_q) << (FracW - 1) : '0;
          step_q    <= '0;
        end
        PLACE_EDGE: begin
          if (divisor_q != '0 && rem_q >= divisor_q) begin
            rem_q  <= rem_q - divisor_q;
            frac_q <= {frac_q[FracW-2:0], 1'b1};
          end else begin
            frac_q <= {frac_q[FracW-2:0], 1'b0};
          end
          divisor_q <= divisor_q >> 1;
          step_q    <= step_q + 1'b1;
          if (step_q == 4'(FracW - 1)) begin
            state_q <= PLACE_ZONE;
          end
        end
        PLACE_ZONE: begin
          state_q <= PLACE_END;
          pos_q   <= {edge_bin[PlaceBinW-1:0], frac_q};
        end
        PLACE_END: begin
          state_q        <= PLACE_IDLE;
          zone_advance_q <= GuardLenW'(zone_advance);
          valid_q        <= 1'b1;
        end
        default: begin
          state_q <= PLACE_IDLE;
        end
      endcase
    end
  end

  assign idle_o = state_q == PLACE_IDLE;
  assign valid_o = valid_q;
  assign advance_o = advance_q;
  assign zone_advance_o = zone_advance_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(place_restart_busy, start_i && (state_q != PLACE_IDLE))
  `ZB_ASSERT_NEVER(place_range_order, (state_q == PLACE_QUIET) && (low_q > high_q))
  `ZB_ASSERT_NEVER(place_run_order, (state_q == PLACE_QUIET) && (run_lo_q > run_hi_q))
  `ZB_ASSERT_NEVER(place_edge_order, (state_q == PLACE_OUT) && (edge_q < low_q || loud_q < low_q))

endmodule
