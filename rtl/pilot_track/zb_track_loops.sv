// =============================================================================
// zb_track_loops.sv : carrier and timing loop filters
// =============================================================================

module zb_track_loops
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      hold_i,
    input  logic                      gate_i,
    // checkpoints at each record, restored by a late judgement
    input  logic                      acq_start_i,
    input  logic                      record_i,
    input  logic                      slip_restore_i,
    input  logic         [RatioW-1:0] cfg_ratio_i,
    input  logic                      delta_valid_i,
    input  logic signed  [PhaseW-1:0] delta_i,
    input  logic                      slope_valid_i,
    input  logic signed  [SlopeW-1:0] slope_i,
    input  zb_fft_size_e              size_i,
    output logic signed  [  NcoW-1:0] carrier_o,
    output logic signed  [RatioW-1:0] timing_o
);

  `include "zb_assert.svh"

  localparam int CarrierGainShift = 5;
  localparam int TimingGainShift = 3;
  localparam int TimingLimitShift = 11;
  localparam int ScaleW = 16;
  localparam int ProdW = SlopeW + ScaleW + 1;

  localparam logic signed [NcoW-1:0] CarrierOne = 1;

  logic [3:0] log2_size;
  logic       update_hold;

  assign log2_size   = 4'(fft_log2(size_i));
  assign update_hold = hold_i || gate_i;

  // ===========================================================================
  // Checkpoints
  // ===========================================================================
  // Entry 0 holds the loops as they were at the newest record and entry 1
  // those at the record before. A first slipped symbol restores entry 1, the
  // values before the update of the symbol before it, and entry 0 takes the
  // same values, so a later restore cannot bring a removed update back.
  localparam int Checkpoints = 2;

  logic signed [  NcoW-1:0] carrier_q;
  logic signed [RatioW-1:0] timing_q;
  logic signed [  NcoW-1:0] carrier_mark_q[Checkpoints];
  logic signed [RatioW-1:0] timing_mark_q [Checkpoints];
  logic                     restore;
  logic signed [  NcoW-1:0] carrier_back;
  logic signed [RatioW-1:0] timing_back;

  // an acquisition start loads both entries, so a restore returns to it
  assign restore      = !hold_i && !acq_start_i && slip_restore_i;
  assign carrier_back = carrier_mark_q[Checkpoints-1];
  assign timing_back  = timing_mark_q[Checkpoints-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Checkpoints; k++) begin
        carrier_mark_q[k] <= '0;
        timing_mark_q[k]  <= '0;
      end
    end else if (acq_start_i) begin
      for (int k = 0; k < Checkpoints; k++) begin
        carrier_mark_q[k] <= carrier_q;
        timing_mark_q[k]  <= timing_q;
      end
    end else if (restore) begin
      carrier_mark_q[0] <= carrier_back;
      timing_mark_q[0]  <= timing_back;
    end else if (record_i) begin
      carrier_mark_q[0] <= carrier_q;
      timing_mark_q[0]  <= timing_q;
      for (int k = 1; k < Checkpoints; k++) begin
        carrier_mark_q[k] <= carrier_mark_q[k-1];
        timing_mark_q[k]  <= timing_mark_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Carrier loop
  // ===========================================================================
  // The word step that cancels a phase step d per symbol is d 2^16 / Ns, so
  // a step of d 2^(14 - log2 N) corrects about a quarter of it.
  logic signed [NcoW-1:0] carrier_step;
  logic        [     2:0] carrier_shift;

  assign carrier_shift = 3'(log2_size - 4'd9);
  assign carrier_step = ((NcoW'(delta_i) <<< CarrierGainShift) +
                         (CarrierOne <<< (carrier_shift - 1'b1))) >>> carrier_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
    end else if (restore) begin
      carrier_q <= carrier_back;
    end else if (delta_valid_i && !update_hold) begin
      carrier_q <= carrier_q + carrier_step;
    end
  end

  // ===========================================================================
  // Timing loop
  // ===========================================================================
  logic                     product_valid_q;
  logic signed [ ProdW-1:0] product_q;
  logic        [       3:0] product_log2_q;
  logic signed [  RatioW:0] timing_step;
  logic        [       4:0] timing_shift;
  logic signed [RatioW-1:0] timing_limit;
  logic signed [  RatioW:0] timing_sum;
  logic signed [  RatioW:0] timing_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= slope_valid_i && !update_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slope_valid_i) begin
      product_q      <= ProdW'(slope_i) * $signed({1'b0, cfg_ratio_i[RatioW-1-:ScaleW]});
      product_log2_q <= log2_size;
    end
  end

  assign timing_shift = 5'(product_log2_q) + 5'(TimingGainShift);
  assign timing_step  = (RatioW + 1)'((product_q + (ProdW'(1) <<< (timing_shift - 1'b1))) >>>
                                      timing_shift);
  assign timing_limit = signed'(cfg_ratio_i >> TimingLimitShift);
  assign timing_sum   = (RatioW + 1)'(timing_q) - timing_step;

  // a restore drops an update in the same clock and is limited as one
  assign timing_next  = restore ? (RatioW + 1)'(timing_back) : timing_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= '0;
    end else if (product_valid_q || restore) begin
      if (timing_next > (RatioW + 1)'(timing_limit)) begin
        timing_q <= timing_limit;
      end else if (timing_next < -(RatioW + 1)'(timing_limit)) begin
        timing_q <= -timing_limit;
      end else begin
        timing_q <= timing_next[RatioW-1:0];
      end
    end
  end

  assign carrier_o = carrier_q;
  assign timing_o  = timing_q;

  // ===========================================================================
  // Restore to record
  // ===========================================================================
  logic restored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restored_q <= 1'b0;
    end else if (restore) begin
      restored_q <= 1'b1;
    end else if (record_i) begin
      restored_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(hold_moves_carrier, $past(hold_i) && $past(rst_ni) && $changed(carrier_o))
  `ZB_ASSERT_NEVER(update_after_restore,
                   restored_q && !restore && ((delta_valid_i && !update_hold) || product_valid_q))

endmodule
