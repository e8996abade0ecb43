// =============================================================================
// zb_p1_peak.sv : P1 peak search and fractional offset
// =============================================================================

module zb_p1_peak
  import zb_pkg::*;
#(
    localparam int MetricSumW = 29,
    localparam int EarlyW     = MetricSumW - 1,
    localparam int EdgeW      = 11
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         search_en_i,
    // correlator results
    input  logic                         in_valid_i,
    input  logic        [     SidxW-1:0] in_idx_i,
    input  logic        [MetricSumW-1:0] in_metric_i,
    input  logic                         in_above_i,
    input  logic        [    PhaseW-1:0] in_angle1_i,
    input  logic        [    PhaseW-1:0] in_angle2_i,
    input  logic        [    EarlyW-1:0] in_early_i,
    // a decode is running
    input  logic                         decode_busy_i,
    // decision
    output logic                         decide_o,
    output logic        [     SidxW-1:0] peak_idx_o,
    output logic signed [    PhaseW-1:0] frac_o
);

  `include "zb_assert.svh"

  localparam int Hold = 64;
  localparam int HoldW = $clog2(Hold);
  localparam int PeriodLog2 = 10;
  localparam int TopW = $clog2(EarlyW);
  localparam int LevelW = TopW + 2;
  localparam int EdgeSteps = 4;
  localparam int EdgeOffset = 48;
  localparam int EdgeNear = 48;
  localparam int EdgeReach = 200;
  localparam int EdgeLate = 16;
  localparam int ShiftFracW = 7;

  typedef enum logic [1:0] {
    PEAK_IDLE,
    PEAK_TRACK,
    PEAK_HELD
  } peak_state_e;

  peak_state_e state_q;
  peak_state_e state_d;
  logic [HoldW-1:0] hold_q;
  logic [HoldW-1:0] hold_d;
  logic [SidxW-1:0] best_idx_q;
  logic [MetricSumW-1:0] best_metric_q;
  logic [PhaseW-1:0] best_angle1_q;
  logic [PhaseW-1:0] best_angle2_q;
  logic [MetricSumW-1:0] floor_q;
  logic stronger;
  logic take_best;
  logic run_start;
  logic decide;

  // While a decode runs only a peak above the decided one may start a search,
  // so the falling edge and side lobes of that P1 never abort its decode.
  assign stronger = in_metric_i > floor_q;

  // ===========================================================================
  // Search state
  // ===========================================================================
  always_comb begin
    state_d   = state_q;
    hold_d    = hold_q;
    take_best = 1'b0;
    run_start = 1'b0;
    decide    = 1'b0;
    case (state_q)
      PEAK_IDLE: begin
        if (in_valid_i && in_above_i && search_en_i && (!decode_busy_i || stronger)) begin
          state_d   = PEAK_TRACK;
          take_best = 1'b1;
          run_start = 1'b1;
          hold_d    = '0;
        end
      end
      PEAK_TRACK: begin
        if (in_valid_i) begin
          if (!search_en_i) begin
            state_d = PEAK_IDLE;
          end else if (in_metric_i > best_metric_q) begin
            take_best = 1'b1;
            hold_d    = '0;
          end else if (hold_q == HoldW'(Hold - 1)) begin
            state_d = PEAK_HELD;
            decide  = 1'b1;
          end else begin
            hold_d = hold_q + 1'b1;
          end
        end
      end
      default: begin
        if (in_valid_i && in_above_i && search_en_i && stronger) begin
          state_d   = PEAK_TRACK;
          take_best = 1'b1;
          hold_d    = '0;
        end else if (in_valid_i && !in_above_i) begin
          state_d = PEAK_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PEAK_IDLE;
      hold_q  <= '0;
      floor_q <= '0;
    end else begin
      state_q <= state_d;
      hold_q  <= hold_d;
      if (decide) begin
        floor_q <= best_metric_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_best) begin
      best_idx_q    <= in_idx_i;
      best_metric_q <= in_metric_i;
      best_angle1_q <= in_angle1_i;
      best_angle2_q <= in_angle2_i;
    end
  end

  // ===========================================================================
  // Edge of the run
  // ===========================================================================
  // Level of the early metric, about 1/4 octave per step. Entry k holds the
  // first sample of the run that reached the top level less k. A search that
  // starts from PEAK_HELD continues the run of the decision before it, so a
  // restart on a flat top keeps the edge of the first path.
  function automatic logic [LevelW-1:0] level_of(input logic [EarlyW-1:0] value);
    logic [TopW-1:0] top;
    top = '0;
    for (int b = 1; b < EarlyW; b++) begin
      if (value[b]) begin
        top = TopW'(b);
      end
    end
    return {top, 2'({value, 2'b00} >> top)};
  endfunction

  logic [LevelW-1:0] level;
  logic [LevelW-1:0] top_q;
  logic [LevelW-1:0] top_d;
  logic [ EdgeW-1:0] edge_q[EdgeSteps+1];
  logic [ EdgeW-1:0] edge_d[EdgeSteps+1];
  logic [LevelW-1:0] rise;

  assign level = level_of(in_early_i);
  assign rise  = level - top_q;

  always_comb begin
    top_d  = top_q;
    edge_d = edge_q;
    if (run_start) begin
      top_d = level;
      for (int k = 0; k <= EdgeSteps; k++) begin
        edge_d[k] = in_idx_i[EdgeW-1:0];
      end
    end else if (state_q != PEAK_IDLE && in_valid_i && level > top_q) begin
      top_d = level;
      for (int k = 0; k <= EdgeSteps; k++) begin
        edge_d[k] = in_idx_i[EdgeW-1:0];
        for (int j = 1; j <= k; j++) begin
          if (rise == LevelW'(j)) begin
            edge_d[k] = edge_q[k-j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    top_q  <= top_d;
    edge_q <= edge_d;
  end

  // a search that will abandon a decode lies past the peak of that decode
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else if (take_best && state_q != PEAK_TRACK) begin
      restart_q <= (state_q == PEAK_HELD) || decode_busy_i;
    end
  end

  // ===========================================================================
  // Fractional offset
  // ===========================================================================
  // The C-A angle carries +2*pi*P/1024 and the B-A angle the opposite, with
  // P the first P1 sample, so both are corrected before they are averaged.
  logic [PhaseW-1:0] start_phase;
  logic [PhaseW-1:0] angle_ca;
  logic [PhaseW-1:0] angle_ba;
  logic signed [PhaseW-1:0] angle_diff;
  logic [PhaseW-1:0] frac;

  assign start_phase = {best_idx_q[PeriodLog2-1:0] + 1'b1, (PhaseW - PeriodLog2)'(0)};
  assign angle_ca    = best_angle1_q - start_phase;
  assign angle_ba    = best_angle2_q + start_phase;
  assign angle_diff  = $signed(angle_ba - angle_ca);
  assign frac        = angle_ca + $unsigned(angle_diff >>> 1);

  // The P1 end is taken at the peak when the rising edge lies near it, from
  // the edge when that lies at most EdgeReach before the peak, and otherwise
  // where the angles place it. Part A is read at the same end. On one path
  // the edge falls 43 to 88 samples before the peak, because the early sum
  // grows unevenly, so a lead up to EdgeNear is taken as no lead at all.
  logic        [EdgeW-1:0] edge_lead;
  logic signed [EdgeW-1:0] end_back;
  logic        [SidxW-1:0] end_idx;

  assign edge_lead = best_idx_q[EdgeW-1:0] - edge_d[EdgeSteps] - EdgeW'(EdgeOffset);

  always_comb begin
    if (edge_lead <= EdgeW'(EdgeNear) ||
        (edge_lead >= EdgeW'((1 << EdgeW) - EdgeLate) && !restart_q)) begin
      end_back = '0;
    end else if (edge_lead <= EdgeW'(EdgeReach)) begin
      end_back = $signed(edge_lead);
    end else begin
      end_back = EdgeW'(angle_diff >>> ShiftFracW);
    end
  end

  assign end_idx = best_idx_q - SidxW'(end_back);

  logic decide_q;
  logic [SidxW-1:0] peak_idx_q;
  logic signed [PhaseW-1:0] frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q   <= 1'b0;
      peak_idx_q <= '0;
      frac_q     <= '0;
    end else begin
      decide_q <= decide;
      if (decide) begin
        peak_idx_q <= end_idx;
        frac_q     <= $signed(frac);
      end
    end
  end

  assign decide_o   = decide_q;
  assign peak_idx_o = peak_idx_q;
  assign frac_o     = frac_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(decide_in_track, decide |-> state_q == PEAK_TRACK)
  `ZB_ASSERT_KNOWN(decide_known, decide_o)

endmodule
