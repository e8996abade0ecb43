// =============================================================================
// zb_eq_rot_search.sv : 16-candidate max-log search for rotated cells
// =============================================================================

module zb_eq_rot_search
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // realigned cell
    input  logic        in_valid_i,
    input  zb_eq_pair_t in_i,
    output logic        in_take_o,
    // cell with its LLRs
    output logic        out_valid_o,
    output zb_eq_dem_t  out_o,
    input  logic        out_pop_i,
    output logic        empty_o
);

  `include "zb_assert.svh"

  localparam int Phases = Candidates / CandPerStep;
  localparam int StepCountW = $clog2(Phases);
  localparam int CandIdxW = $clog2(Candidates);
  localparam int ProjW = LevelW + RotConstW + 1;
  localparam int BaseW = UW + RotConstW + 1;
  localparam int AngleShift = AngleFracW - UFracW;
  localparam int SquareW = 2 * DistW;
  localparam int DistShift = 2 * UFracW - DFracW;
  localparam int LlrShift = WFracW + DFracW - 4;
  localparam logic [LlrW-2:0] LlrMax = {(LlrW - 1) {1'b1}};
  localparam int InFlightW = $clog2(SearchFifoDepth + 1);
  localparam int LevelEstW = UW + 2;  // level estimate, 14 fractional bits
  localparam logic signed [LevelEstW-1:0] One = LevelEstW'(1 << UFracW);

  typedef struct packed {
    logic signed [LevelW-1:0] a_re;
    logic signed [LevelW-1:0] a_im;
  } point_t;

  typedef struct packed {
    logic signed [UW-1:0] u_re;
    logic signed [UW-1:0] u_im;
    zb_const_e            cons;
  } point_u_t;

  typedef struct packed {
    logic [WW-1:0] w_i;
    logic [WW-1:0] w_q;
  } weights_t;

  // only the tags, CSI and LLRs of a rotated cell reach the demapper
  typedef struct packed {
    zb_eq_tag_t                   tag;
    logic [CsiW-1:0]              csi;
    logic                         erased;
    logic [BitsMax-1:0][LlrW-1:0] llr;
  } found_t;

  typedef struct packed {
    logic               first;
    logic               last;
    logic [BitsMax-1:0] bits;
  } cand_ctx_t;

  // cell record held over the four search steps
  logic                                             rec_valid_q;
  logic          [ StepCountW-1:0]                  phase_q;
  zb_eq_pair_t                                      rec_q;
  logic                                             dominant_re_q;
  logic signed   [  LevelEstW-1:0]                  base_q;
  logic                                             take;
  logic                                             slot_free;
  logic                                             dominant_re;
  logic signed   [      BaseW-1:0]                  base_full;
  logic signed   [  LevelEstW-1:0]                  base;
  logic          [  RotConstW-1:0]                  tan_q;
  logic          [            2:0]                  bits_q;

  // candidate pipeline, one step of four candidates per stage
  logic          [            3:0]                  stage_valid_q;
  point_t                                           cand_point     [CandPerStep];
  logic          [    FoldMax-1:0]                  label_re       [CandPerStep];
  logic          [    FoldMax-1:0]                  label_im       [CandPerStep];
  logic          [    BitsMax-1:0]                  cand_bits      [CandPerStep];
  cand_ctx_t                                        ctx1_q         [CandPerStep];
  cand_ctx_t                                        ctx2_q         [CandPerStep];
  cand_ctx_t                                        ctx3_q         [CandPerStep];
  cand_ctx_t                                        ctx4_q         [CandPerStep];
  point_t                                           point1_q       [CandPerStep];
  logic signed   [      DistW-1:0]                  dist_re2_q     [CandPerStep];
  logic signed   [      DistW-1:0]                  dist_im2_q     [CandPerStep];
  logic          [         DW-1:0]                  sq_re3_q       [CandPerStep];
  logic          [         DW-1:0]                  sq_im3_q       [CandPerStep];
  logic          [CandMetricW-1:0]                  metric4_q      [CandPerStep];
  point_u_t                                         point_u1_q;
  weights_t                                         weights1_q;
  weights_t                                         weights2_q;
  weights_t                                         weights3_q;

  // minimum per bit and value
  logic          [CandPerStep-1:0][CandPerStep-1:0] ahead;
  logic          [CandPerStep-1:0]                  pick;
  logic          [CandMetricW-1:0]                  step_largest;
  logic          [    BitsMax-1:0][CandMetricW-1:0] step_min0;
  logic          [    BitsMax-1:0][CandMetricW-1:0] step_min1;
  logic          [    BitsMax-1:0]                  step_has0;
  logic          [    BitsMax-1:0]                  step_has1;
  logic          [    BitsMax-1:0][CandMetricW-1:0] min0_q;
  logic          [    BitsMax-1:0][CandMetricW-1:0] min1_q;
  logic          [    BitsMax-1:0]                  seen0_q;
  logic          [    BitsMax-1:0]                  seen1_q;
  logic          [    BitsMax-1:0][CandMetricW-1:0] min0;
  logic          [    BitsMax-1:0][CandMetricW-1:0] min1;
  logic          [    BitsMax-1:0]                  seen0;
  logic          [    BitsMax-1:0]                  seen1;
  logic          [CandMetricW-1:0]                  largest;
  logic          [CandMetricW-1:0]                  largest_q;
  // the result reads the I record, the Q CSI and the erased flag
  /* verilator lint_off UNUSEDSIGNAL */
  zb_eq_pair_t                                      rec_hold_q;
  zb_eq_pair_t                                      rec5_q;
  zb_rot_const_t                                    angle1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             done_q;
  found_t                                           result;
  found_t                                           found;
  logic          [  InFlightW-1:0]                  in_flight_q;
  logic                                             fifo_valid;
  logic                                             fifo_slot_free;

  // ===========================================================================
  // Level helpers
  // ===========================================================================
  function automatic logic [FoldMax-1:0] labels(input logic signed [LevelW-1:0] level,
                                                input logic [2:0] width);
    logic signed [   LevelW:0] g;
    logic        [FoldMax-1:0] result_bits;
    g = (LevelW + 1)'(level);
    result_bits = '0;
    for (int j = 0; j < FoldMax; j++) begin
      if (j < int'(width)) begin
        result_bits[j] = g < 0;
        g = ((g < 0) ? -g : g) - ((LevelW + 1)'(1) <<< (int'(width) - j - 1));
      end
    end
    return result_bits;
  endfunction

  // odd level nearest to t, or the lower of the two nearest
  function automatic logic signed [LevelW-1:0] nearest(input logic signed [LevelEstW-1:0] t,
                                                       input logic [2:0] width, input logic lower);
    logic signed [LevelEstW-1:0] shifted;
    logic signed [LevelEstW-1:0] half;
    logic signed [LevelEstW-1:0] level;
    logic signed [LevelEstW-1:0] top;
    shifted = lower ? t - One : t;
    half = shifted >>> (UFracW + 1);
    level = half * 2 + 1;
    top = (LevelEstW'(1) <<< width) - 1;
    if (lower) begin
      top = top - 2;
    end
    if (level > top) begin
      level = top;
    end else if (level < -(LevelEstW'(1) <<< width) + 1) begin
      level = -(LevelEstW'(1) <<< width) + 1;
    end
    return LevelW'(level);
  endfunction

  // c a1 - s a2 on the 14-bit level grid
  function automatic logic signed [DistW-1:0] project(
      input logic signed [LevelW-1:0] a1, input logic [RotConstW-1:0] c,
      input logic signed [LevelW-1:0] a2, input logic [RotConstW-1:0] s);
    logic signed [ProjW:0] sum;
    sum = (ProjW + 1)'(a1) * $signed({1'b0, c}) - (ProjW + 1)'(a2) * $signed({1'b0, s});
    return DistW'((sum + (ProjW + 1)'(1 << (AngleShift - 1))) >>> AngleShift);
  endfunction

  // ===========================================================================
  // Take and dominant component
  // ===========================================================================
  // The component with the larger CSI resolves its own level for each level
  // of the other axis, so the set stays valid when the other one is erased.
  assign slot_free = in_flight_q != InFlightW'(SearchFifoDepth);
  assign in_take_o = in_valid_i && slot_free && (!rec_valid_q || phase_q == StepCountW'(Phases - 1));
  assign take = in_take_o;
  assign dominant_re = in_i.equalized.w >= in_i.w_q;
  assign base_full = $signed(
      dominant_re ? in_i.equalized.u_re : in_i.equalized.u_im
  ) * $signed(
      {1'b0, rot_const(in_i.equalized.tag.cons).sec_a}
  );
  assign base = LevelEstW'((base_full + BaseW'(1 << (AngleFracW - 1))) >>> AngleFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      phase_q     <= '0;
    end else if (take) begin
      rec_valid_q <= 1'b1;
      phase_q     <= '0;
    end else if (rec_valid_q) begin
      rec_valid_q <= phase_q != StepCountW'(Phases - 1);
      phase_q     <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      rec_q         <= in_i;
      dominant_re_q <= dominant_re;
      base_q        <= base;
      tan_q         <= rot_const(in_i.equalized.tag.cons).tan_a;
      bits_q        <= dim_bits(in_i.equalized.tag.cons);
    end
  end

  // ===========================================================================
  // Stage 1: candidate levels
  // ===========================================================================
  function automatic point_t candidate(input logic [CandIdxW-1:0] index);
    logic signed [   LevelW-1:0] other;
    logic signed [   LevelW-1:0] own;
    logic signed [LevelEstW-1:0] t;
    logic signed [      ProjW:0] slope;
    point_t                      point;
    case (rec_q.equalized.tag.cons)
      CONST_QPSK: begin
        point.a_re = index[1] ? 5'sd1 : -5'sd1;
        point.a_im = index[0] ? 5'sd1 : -5'sd1;
      end
      CONST_16QAM: begin
        point.a_re = LevelW'(2 * int'(index[3:2]) - 3);
        point.a_im = LevelW'(2 * int'(index[1:0]) - 3);
      end
      default: begin
        if (rec_q.equalized.tag.cons == CONST_64QAM) begin
          other = LevelW'(2 * int'(index[3:1]) - 7);
        end else begin
          other = LevelW'(2 * int'(index) - 15);
        end
        slope = (ProjW + 1)'(other) * $signed({1'b0, tan_q});
        slope = (slope + (ProjW + 1)'(1 << (AngleShift - 1))) >>> AngleShift;
        t = dominant_re_q ? base_q + LevelEstW'(slope) : base_q - LevelEstW'(slope);
        if (rec_q.equalized.tag.cons == CONST_64QAM) begin
          own = nearest(t, bits_q, 1'b1) + (index[0] ? 5'sd2 : 5'sd0);
        end else begin
          own = nearest(t, bits_q, 1'b0);
        end
        point.a_re = dominant_re_q ? own : other;
        point.a_im = dominant_re_q ? other : own;
      end
    endcase
    return point;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], rec_valid_q};
    end
  end

  always_comb begin
    for (int j = 0; j < CandPerStep; j++) begin
      cand_point[j] = candidate(CandIdxW'(int'(phase_q) * CandPerStep + j));
      label_re[j]   = labels(cand_point[j].a_re, bits_q);
      label_im[j]   = labels(cand_point[j].a_im, bits_q);
      for (int b = 0; b < FoldMax; b++) begin
        cand_bits[j][2*b]   = label_re[j][b];
        cand_bits[j][2*b+1] = label_im[j][b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    point_u1_q <= '{
        u_re: rec_q.equalized.u_re,
        u_im: rec_q.equalized.u_im,
        cons: rec_q.equalized.tag.cons
    };
    weights1_q <= '{w_i: rec_q.equalized.w, w_q: rec_q.w_q};
    for (int j = 0; j < CandPerStep; j++) begin
      point1_q[j]     <= cand_point[j];
      ctx1_q[j].first <= phase_q == '0;
      ctx1_q[j].last  <= phase_q == StepCountW'(Phases - 1);
      ctx1_q[j].bits  <= cand_bits[j];
    end
  end

  // ===========================================================================
  // Stage 2: distances on the level grid
  // ===========================================================================
  assign angle1 = rot_const(point_u1_q.cons);

  always_ff @(posedge clk_i) begin
    weights2_q <= weights1_q;
    for (int j = 0; j < CandPerStep; j++) begin
      dist_re2_q[j] <= DistW'(point_u1_q.u_re) - project(
          point1_q[j].a_re, angle1.cos_a, point1_q[j].a_im, angle1.sin_a
      );
      dist_im2_q[j] <= DistW'(point_u1_q.u_im) - project(
          point1_q[j].a_im, angle1.cos_a, -point1_q[j].a_re, angle1.sin_a
      );
      ctx2_q[j] <= ctx1_q[j];
    end
  end

  // ===========================================================================
  // Stage 3: squares
  // ===========================================================================
  // The square is the diagonal plus one row per magnitude bit holding only
  // the bits below it, half the partial products of a multiply. The rows are
  // gated, not selected, so that synthesis sums them in one adder tree.
  function automatic logic [DW-1:0] square(input logic signed [DistW-1:0] offset);
    logic [  DistW-1:0] magnitude;
    logic [SquareW-1:0] diagonal;
    logic [SquareW-1:0] full;
    magnitude = offset[DistW-1] ? $unsigned(-offset) : $unsigned(offset);
    diagonal  = '0;
    for (int i = 0; i < DistW; i++) begin
      diagonal[2*i] = magnitude[i];
    end
    full = diagonal + SquareW'(1 << (DistShift - 1));
    for (int i = 1; i < DistW; i++) begin
      full = full + ((SquareW'(magnitude & DistW'((1 << i) - 1)) << (i + 1))
                  & {SquareW{magnitude[i]}});
    end
    full = full >> DistShift;
    return (full > SquareW'({DW{1'b1}})) ? {DW{1'b1}} : DW'(full);
  endfunction

  always_ff @(posedge clk_i) begin
    weights3_q <= weights2_q;
    for (int j = 0; j < CandPerStep; j++) begin
      sq_re3_q[j] <= square(dist_re2_q[j]);
      sq_im3_q[j] <= square(dist_im2_q[j]);
      ctx3_q[j]   <= ctx2_q[j];
    end
  end

  // ===========================================================================
  // Stage 4: metric weighted by each component's own CSI
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < CandPerStep; j++) begin
      metric4_q[j] <= CandMetricW'(weigh(
          weights3_q.w_i, sq_re3_q[j]
      )) + CandMetricW'(weigh(
          weights3_q.w_q, sq_im3_q[j]
      ));
      ctx4_q[j] <= ctx3_q[j];
    end
  end

  // ===========================================================================
  // Stage 5: minimum per bit and value
  // ===========================================================================
  // One comparison per candidate pair orders the step, ties going to the
  // lower index, so each bit needs a single merge with its running minimum.
  always_comb begin
    ahead = '0;
    for (int j = 0; j < CandPerStep; j++) begin
      for (int k = j + 1; k < CandPerStep; k++) begin
        ahead[j][k] = metric4_q[j] <= metric4_q[k];
        ahead[k][j] = !ahead[j][k];
      end
    end

    step_largest = '0;
    for (int j = 0; j < CandPerStep; j++) begin
      pick[j] = 1'b1;
      for (int k = 0; k < CandPerStep; k++) begin
        if (k != j && ahead[j][k]) begin
          pick[j] = 1'b0;
        end
      end
      step_largest = step_largest | (pick[j] ? metric4_q[j] : '0);
    end

    step_min0 = '0;
    step_min1 = '0;
    step_has0 = '0;
    step_has1 = '0;
    for (int b = 0; b < BitsMax; b++) begin
      for (int j = 0; j < CandPerStep; j++) begin
        logic lowest;
        lowest = 1'b1;
        for (int k = 0; k < CandPerStep; k++) begin
          if (k != j && ctx4_q[k].bits[b] == ctx4_q[j].bits[b] && !ahead[j][k]) begin
            lowest = 1'b0;
          end
        end
        if (lowest && ctx4_q[j].bits[b]) begin
          step_min1[b] = step_min1[b] | metric4_q[j];
        end
        if (lowest && !ctx4_q[j].bits[b]) begin
          step_min0[b] = step_min0[b] | metric4_q[j];
        end
        step_has1[b] = step_has1[b] | ctx4_q[j].bits[b];
        step_has0[b] = step_has0[b] | !ctx4_q[j].bits[b];
      end
    end
  end

  always_comb begin
    largest = (ctx4_q[0].first || step_largest > largest_q) ? step_largest : largest_q;
    for (int b = 0; b < BitsMax; b++) begin
      min0[b]  = min0_q[b];
      min1[b]  = min1_q[b];
      seen0[b] = seen0_q[b] && !ctx4_q[0].first;
      seen1[b] = seen1_q[b] && !ctx4_q[0].first;
      if (step_has0[b] && (!seen0[b] || step_min0[b] < min0_q[b])) begin
        min0[b] = step_min0[b];
      end
      if (step_has1[b] && (!seen1[b] || step_min1[b] < min1_q[b])) begin
        min1[b] = step_min1[b];
      end
      seen0[b] = seen0[b] || step_has0[b];
      seen1[b] = seen1[b] || step_has1[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= stage_valid_q[3] && ctx4_q[0].last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[3]) begin
      min0_q <= min0;
      min1_q <= min1;
      seen0_q <= seen0;
      seen1_q <= seen1;
      largest_q <= largest;
    end
    if (rec_valid_q && phase_q == StepCountW'(Phases - 1)) begin
      rec_hold_q <= rec_q;
    end
    if (stage_valid_q[3] && ctx4_q[0].last) begin
      rec5_q <= rec_hold_q;
    end
  end

  // ===========================================================================
  // LLRs
  // ===========================================================================
  // A bit value with no candidate takes the largest metric of the set
  // instead of saturating, so a missing far hypothesis stays finite.
  function automatic logic [LlrW-1:0] llr(input logic [CandMetricW-1:0] metric0,
                                          input logic [CandMetricW-1:0] metric1, input logic has0,
                                          input logic has1);
    logic [  CandMetricW:0] delta;
    logic [CandMetricW-1:0] rounded;
    logic [       LlrW-2:0] magnitude;
    logic                   negative;
    logic [CandMetricW-1:0] hyp0;
    logic [CandMetricW-1:0] hyp1;
    hyp0 = has0 ? metric0 : largest_q;
    hyp1 = has1 ? metric1 : largest_q;
    delta = {1'b0, hyp1} - {1'b0, hyp0};
    negative = delta[CandMetricW];
    // |delta| and the rounding offset in one sum
    rounded  = ((negative ? ~delta[CandMetricW-1:0] : delta[CandMetricW-1:0])
             + CandMetricW'(negative) + CandMetricW'(1 << (LlrShift - 1))) >> LlrShift;
    magnitude = (rounded > CandMetricW'(LlrMax)) ? LlrMax : rounded[LlrW-2:0];
    return negative ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  always_comb begin
    result.tag    = rec5_q.equalized.tag;
    result.csi    = (rec5_q.csi_q < rec5_q.equalized.csi) ? rec5_q.csi_q : rec5_q.equalized.csi;
    result.erased = rec5_q.erased;
    for (int b = 0; b < BitsMax; b++) begin
      result.llr[b] = llr(min0_q[b], min1_q[b], seen0_q[b], seen1_q[b]);
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(take) - InFlightW'(out_pop_i);
    end
  end

  zb_eq_reserve_fifo #(
      .Width($bits(found_t)),
      .Depth(SearchFifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_free_o(fifo_slot_free),
      .slot_take_i(take),
      .in_valid_i (done_q),
      .in_data_i  (result),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_pop_i),
      .out_data_o (found)
  );

  always_comb begin
    out_o               = '0;
    out_o.equalized.tag = found.tag;
    out_o.equalized.csi = found.csi;
    out_o.rot           = 1'b1;
    out_o.erased        = found.erased;
    out_o.llr           = found.llr;
  end

  assign out_valid_o = fifo_valid;
  assign empty_o     = in_flight_q == '0;

  `ZB_ASSERT_NEVER(rot_search_pop_empty, out_pop_i && !fifo_valid)
  `ZB_ASSERT_NEVER(rot_search_take_full, take && !fifo_slot_free)
  `ZB_ASSERT_KNOWN(rot_search_valid_known, out_valid_o)
  `ZB_COVER(rot_search_erased, done_q && rec5_q.erased)

endmodule
