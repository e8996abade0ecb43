// =============================================================================
// zb_p1_corr.sv : P1 delay correlator and threshold test
// =============================================================================

module zb_p1_corr
  import zb_pkg::*;
#(
    localparam int RW = 12,
    localparam int MagW = 28,
    localparam int MetricSumW = MagW + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [   MetricW-1:0] threshold_i,
    // samples from the history, current and 1024 earlier
    input  logic                         r_valid_i,
    input  logic        [     SidxW-1:0] r_idx_i,
    input  logic signed [        RW-1:0] r_re_i,
    input  logic signed [        RW-1:0] r_im_i,
    input  logic signed [        RW-1:0] lag_re_i,
    input  logic signed [        RW-1:0] lag_im_i,
    // one result per sample
    output logic                         out_valid_o,
    output logic        [     SidxW-1:0] out_idx_o,
    output logic        [MetricSumW-1:0] out_metric_o,
    output logic                         out_above_o,
    output logic        [    PhaseW-1:0] out_angle1_o,
    output logic        [    PhaseW-1:0] out_angle2_o,
    output logic        [      MagW-1:0] out_early_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int ProdW = 2 * RW + 1;
  localparam int PsW = 16;
  localparam int PowerW = 16;
  localparam int EnergyW = 26;
  localparam int QW = 27;
  localparam int Lag = 1024;
  localparam int SpanB = 482;
  localparam int SpanEarly = 128;
  localparam int PeriodLog2 = 10;
  localparam int Q1Depth = 1024;
  localparam int Q2Depth = 512;
  localparam int Q1AddrW = $clog2(Q1Depth);
  localparam int Q2AddrW = $clog2(Q2Depth);
  localparam int RotIter = 14;
  localparam int RotLatency = RotIter + 2;
  localparam int VecIter = 14;
  localparam int VecLatency = VecIter + 1;
  localparam int FillW = $clog2(Lag + 1);
  // both windows are complete from the 2,048th sample after reset on
  localparam int Warm = 2 * Lag - 1;
  localparam int WarmW = $clog2(Warm + 1);
  localparam int PipeLen = 40;
  localparam int FifoDepth = 8;
  localparam int GainW = 15;
  // CORDIC vectoring gain 1.64676 at 2**14
  localparam logic [GainW-1:0] VecGain = 15'd26981;
  localparam int GainFracW = 14;
  localparam int ScaledW = EnergyW + 1;
  localparam int CompareW = MetricSumW + MetricW + 1;
  localparam int EarlyShift = 3;
  localparam int WideW = CompareW + EarlyShift;

  // pipeline steps, in clocks after r_valid_i
  localparam int StRot1 = 2;
  localparam int StRot2 = 3;
  localparam int StRead1 = StRot1 + RotLatency - 2;
  localparam int StRead2 = StRead1 + 1;
  localparam int StRead3 = StRead2 + 1;
  localparam int StQ1 = StRot1 + RotLatency;
  localparam int StQ2 = StRot2 + RotLatency;
  localparam int StVec1 = StQ1 + 1;
  localparam int StVec2 = StQ2 + 1;
  localparam int StVec3 = StVec2 + 1;
  localparam int StOut1 = StVec1 + VecLatency;
  localparam int StOut2 = StVec2 + VecLatency;

  typedef logic signed [PsW-1:0] ps_t;

  logic [PipeLen-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[PipeLen-2:0], r_valid_i};
    end
  end

  // ===========================================================================
  // Products and powers
  // ===========================================================================
  logic signed [ProdW-1:0] prod_re_q;
  logic signed [ProdW-1:0] prod_im_q;
  logic [ProdW-1:0] pow_now_q;
  logic [ProdW-1:0] pow_lag_q;
  logic [SidxW-1:0] idx_q;
  ps_t ps_re_q;
  ps_t ps_im_q;
  logic [PowerW-1:0] w_now_q;
  logic [PowerW-1:0] w_lag_q;
  logic [PhaseW-1:0] rho_q;
  logic [SidxW-1:0] idx_2q;

  function automatic ps_t round_prod(input logic signed [ProdW-1:0] value);
    logic signed [ProdW:0] sum;
    sum = ((ProdW + 1)'(value) + (ProdW + 1)'(1 <<< 7)) >>> 8;
    if (sum > (ProdW + 1)'((1 <<< (PsW - 1)) - 1)) begin
      return ps_t'((1 <<< (PsW - 1)) - 1);
    end else if (sum < -(ProdW + 1)'(1 <<< (PsW - 1))) begin
      return ps_t'(-(1 <<< (PsW - 1)));
    end
    return sum[PsW-1:0];
  endfunction

  function automatic logic [PowerW-1:0] round_power(input logic [ProdW-1:0] value);
    return PowerW'((value + ProdW'(1 << 7)) >> 8);
  endfunction

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      prod_re_q <= ProdW'(r_re_i) * ProdW'(lag_re_i) + ProdW'(r_im_i) * ProdW'(lag_im_i);
      prod_im_q <= ProdW'(r_im_i) * ProdW'(lag_re_i) - ProdW'(r_re_i) * ProdW'(lag_im_i);
      pow_now_q <= ProdW'(r_re_i * r_re_i) + ProdW'(r_im_i * r_im_i);
      pow_lag_q <= ProdW'(lag_re_i * lag_re_i) + ProdW'(lag_im_i * lag_im_i);
      idx_q     <= r_idx_i;
    end
    if (stage_q[0]) begin
      ps_re_q <= round_prod(prod_re_q);
      ps_im_q <= round_prod(prod_im_q);
      w_now_q <= round_power(pow_now_q);
      w_lag_q <= round_power(pow_lag_q);
      rho_q   <= {idx_q[PeriodLog2-1:0], (PhaseW - PeriodLog2)'(0)};
      idx_2q  <= idx_q;
    end
  end

  // ===========================================================================
  // Power sum
  // ===========================================================================
  logic [EnergyW-1:0] energy_q;
  logic [EnergyW-1:0] energy_next;

  assign energy_next = energy_q + EnergyW'(w_now_q) - EnergyW'(w_lag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q <= '0;
    end else if (stage_q[1]) begin
      energy_q <= energy_next;
    end
  end

  // ===========================================================================
  // Shift removal, one rotator for both signs
  // ===========================================================================
  logic rot_in_valid;
  logic [PhaseW-1:0] rot_phase;
  logic rot_valid;
  ps_t rot_re;
  ps_t rot_im;

  assign rot_in_valid = stage_q[StRot1-1] || stage_q[StRot2-1];
  assign rot_phase    = stage_q[StRot1-1] ? rho_q : -rho_q;

  zb_cordic_rot #(
      .Width(PsW),
      .Iter (RotIter)
  ) u_shift (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rot_in_valid),
      .in_re_i    (ps_re_q),
      .in_im_i    (ps_im_q),
      .in_phase_i (rot_phase),
      .out_valid_o(rot_valid),
      .out_re_o   (rot_re),
      .out_im_o   (rot_im)
  );

  // ===========================================================================
  // Delay lines and moving sums
  // ===========================================================================
  logic [Q1AddrW-1:0] q1_ptr_q;
  logic [Q2AddrW-1:0] q2_ptr_q;
  logic [FillW-1:0] fill_q;
  logic q1_rd_en;
  logic [Q1AddrW-1:0] q1_rd_addr;
  logic [2*PsW-1:0] q1_rd_data;
  logic [2*PsW-1:0] q2_rd_data;
  logic [2*PsW-1:0] q1_old_q;
  logic [2*PsW-1:0] q2_old_q;
  logic live_span_q;
  logic live_early_q;
  logic live_lag_q;
  logic q1_write;
  logic q2_write;

  assign q1_write = stage_q[StQ1-1];
  assign q2_write = stage_q[StQ2-1];
  assign q1_rd_en = stage_q[StRead1-1] || stage_q[StRead2-1] || stage_q[StRead3-1];

  always_comb begin
    if (stage_q[StRead1-1]) begin
      q1_rd_addr = q1_ptr_q;
    end else if (stage_q[StRead2-1]) begin
      q1_rd_addr = q1_ptr_q - Q1AddrW'(SpanB);
    end else begin
      q1_rd_addr = q1_ptr_q - Q1AddrW'(Lag - SpanEarly);
    end
  end

  zb_ram_2p #(
      .Depth(Q1Depth),
      .Width(2 * PsW)
  ) u_q1_delay (
      .clk_i    (clk_i),
      .wr_en_i  (q1_write),
      .wr_addr_i(q1_ptr_q),
      .wr_data_i({rot_im, rot_re}),
      .rd_en_i  (q1_rd_en),
      .rd_addr_i(q1_rd_addr),
      .rd_data_o(q1_rd_data)
  );

  zb_ram_2p #(
      .Depth(Q2Depth),
      .Width(2 * PsW)
  ) u_q2_delay (
      .clk_i    (clk_i),
      .wr_en_i  (q2_write),
      .wr_addr_i(q2_ptr_q),
      .wr_data_i({rot_im, rot_re}),
      .rd_en_i  (stage_q[StRead1-1]),
      .rd_addr_i(q2_ptr_q - Q2AddrW'(SpanB)),
      .rd_data_o(q2_rd_data)
  );

  function automatic logic signed [QW-1:0] live_part(input ps_t value, input logic live);
    return live ? QW'(value) : '0;
  endfunction

  logic signed [QW-1:0] sum1_re_q;
  logic signed [QW-1:0] sum1_im_q;
  logic signed [QW-1:0] sum2_re_q;
  logic signed [QW-1:0] sum2_im_q;
  logic signed [QW-1:0] early_re_q;
  logic signed [QW-1:0] early_im_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[StRead1]) begin
      q1_old_q <= q1_rd_data;
      q2_old_q <= q2_rd_data;
    end
  end

  // the fill count is taken before the sample's own write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_ptr_q     <= '0;
      q2_ptr_q     <= '0;
      fill_q       <= '0;
      live_span_q  <= 1'b0;
      live_early_q <= 1'b0;
      live_lag_q   <= 1'b0;
      sum1_re_q    <= '0;
      sum1_im_q    <= '0;
      sum2_re_q    <= '0;
      sum2_im_q    <= '0;
      early_re_q   <= '0;
      early_im_q   <= '0;
    end else begin
      if (stage_q[StRead1-1]) begin
        live_span_q  <= (fill_q >= FillW'(SpanB));
        live_early_q <= (fill_q >= FillW'(Lag - SpanEarly));
        live_lag_q   <= (fill_q == FillW'(Lag));
      end
      if (q1_write) begin
        q1_ptr_q <= q1_ptr_q + 1'b1;
        sum1_re_q <= sum1_re_q + live_part(
            q1_rd_data[PsW-1:0], live_span_q
        ) - live_part(
            q1_old_q[PsW-1:0], live_lag_q
        );
        sum1_im_q <= sum1_im_q + live_part(
            q1_rd_data[2*PsW-1:PsW], live_span_q
        ) - live_part(
            q1_old_q[2*PsW-1:PsW], live_lag_q
        );
        if (fill_q != FillW'(Lag)) begin
          fill_q <= fill_q + 1'b1;
        end
      end
      // the early read returns in the clock after the write
      if (stage_q[StRead3]) begin
        early_re_q <= early_re_q + live_part(
            q1_rd_data[PsW-1:0], live_early_q
        ) - live_part(
            q1_old_q[PsW-1:0], live_lag_q
        );
        early_im_q <= early_im_q + live_part(
            q1_rd_data[2*PsW-1:PsW], live_early_q
        ) - live_part(
            q1_old_q[2*PsW-1:PsW], live_lag_q
        );
      end
      if (q2_write) begin
        q2_ptr_q  <= q2_ptr_q + 1'b1;
        sum2_re_q <= sum2_re_q + QW'(rot_re) - live_part(q2_old_q[PsW-1:0], live_span_q);
        sum2_im_q <= sum2_im_q + QW'(rot_im) - live_part(q2_old_q[2*PsW-1:PsW], live_span_q);
      end
    end
  end

  // ===========================================================================
  // Magnitude and phase, one vectoring CORDIC for both sums
  // ===========================================================================
  logic vec_in_valid;
  logic signed [QW-1:0] vec_in_re;
  logic signed [QW-1:0] vec_in_im;
  logic vec_valid;
  logic [QW:0] vec_mag;
  logic [PhaseW-1:0] vec_phase;

  assign vec_in_valid = stage_q[StVec1-1] || stage_q[StVec2-1] || stage_q[StVec3-1];

  always_comb begin
    if (stage_q[StVec1-1]) begin
      vec_in_re = sum1_re_q;
      vec_in_im = sum1_im_q;
    end else if (stage_q[StVec2-1]) begin
      vec_in_re = sum2_re_q;
      vec_in_im = sum2_im_q;
    end else begin
      vec_in_re = early_re_q;
      vec_in_im = early_im_q;
    end
  end

  zb_cordic_vec #(
      .Width(QW),
      .Iter (VecIter)
  ) u_vec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vec_in_valid),
      .in_re_i    (vec_in_re),
      .in_im_i    (vec_in_im),
      .out_valid_o(vec_valid),
      .out_mag_o  (vec_mag),
      .out_phase_o(vec_phase)
  );

  // ===========================================================================
  // Power and index alongside the CORDICs
  // ===========================================================================
  localparam int FifoW = EnergyW + SidxW;

  logic fifo_in_ready;
  logic fifo_out_valid;
  logic [FifoW-1:0] fifo_out;
  logic fifo_pop;
  logic [$clog2(FifoDepth+1)-1:0] unused_fifo_count;

  assign fifo_pop = stage_q[StOut2-1];

  zb_fifo #(
      .Width(FifoW),
      .Depth(FifoDepth)
  ) u_side (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (stage_q[1]),
      .in_ready_o (fifo_in_ready),
      .in_data_i  ({energy_next, idx_2q}),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (unused_fifo_count)
  );

  // ===========================================================================
  // Metric and threshold
  // ===========================================================================
  logic [MagW-1:0] mag1_q;
  logic [PhaseW-1:0] angle1_q;
  logic [MetricSumW-1:0] metric_q;
  logic [ScaledW-1:0] scaled_q;
  logic [PhaseW-1:0] angle1_2q;
  logic [PhaseW-1:0] angle2_q;
  logic [SidxW-1:0] out_idx_q;
  logic [EnergyW+GainW-1:0] energy_gain;
  logic out_valid_q;
  logic above_q;
  logic [WarmW-1:0] warm_q;
  logic warm;
  logic [MetricSumW-1:0] metric_2q;
  logic [PhaseW-1:0] angle1_3q;
  logic [PhaseW-1:0] angle2_2q;
  logic [SidxW-1:0] out_idx_2q;
  logic [MagW-1:0] early_mag_q;

  assign energy_gain = (EnergyW + GainW)'(fifo_out[FifoW-1-:EnergyW]) * (EnergyW + GainW)'(VecGain);

  // A P1 also passes when the early metric, scaled to the whole window, is
  // above the threshold and the whole metric above 7/8 of it. The early part
  // holds only the first path where a later one cancels the whole metric.
  logic [CompareW-1:0] level;
  logic whole_above;
  logic early_above;

  assign level = CompareW'(threshold_i) * CompareW'(scaled_q);
  assign whole_above = (CompareW'(metric_q) << MetricW) >= level;
  assign early_above = ((WideW'(vec_mag) << (MetricW + EarlyShift)) >= WideW'(level)) &&
      ((WideW'(metric_q) << (MetricW + EarlyShift)) >= (WideW'(level) << EarlyShift) - WideW'(level));

  always_ff @(posedge clk_i) begin
    if (stage_q[StOut1-1]) begin
      mag1_q   <= vec_mag;
      angle1_q <= vec_phase;
    end
    if (fifo_pop) begin
      metric_q  <= MetricSumW'(mag1_q) + MetricSumW'(vec_mag);
      scaled_q  <= ScaledW'((energy_gain + (EnergyW + GainW)'(1 << (GainFracW - 1))) >> GainFracW);
      angle1_2q <= angle1_q;
      angle2_q  <= vec_phase;
      out_idx_q <= fifo_out[SidxW-1:0];
    end
    if (stage_q[StOut2]) begin
      above_q <= warm && (metric_q != '0) && (whole_above || early_above);
      metric_2q <= metric_q;
      angle1_3q <= angle1_2q;
      angle2_2q <= angle2_q;
      out_idx_2q <= out_idx_q;
      early_mag_q <= vec_mag;
    end
  end

  assign warm = (warm_q == WarmW'(Warm));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      warm_q      <= '0;
    end else begin
      out_valid_q <= stage_q[StOut2];
      if (stage_q[StOut2] && !warm) begin
        warm_q <= warm_q + 1'b1;
      end
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_idx_o    = out_idx_2q;
  assign out_metric_o = metric_2q;
  assign out_above_o  = above_q;
  assign out_angle1_o = angle1_3q;
  assign out_angle2_o = angle2_2q;
  assign out_early_o  = early_mag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(sample_gap, r_valid_i |=> !r_valid_i [* 4])
  `ZB_ASSERT(side_fifo_room, stage_q[1] |-> fifo_in_ready)
  `ZB_ASSERT(side_fifo_aligned, fifo_pop |-> fifo_out_valid && vec_valid)
  `ZB_ASSERT(q1_rotated_in_step, q1_write |-> rot_valid)
  `ZB_ASSERT(q2_rotated_in_step, q2_write |-> rot_valid)
  `ZB_ASSERT(vec_first_in_step, stage_q[StOut1-1] |-> vec_valid)
  `ZB_ASSERT(vec_early_in_step, stage_q[StOut2] |-> vec_valid)
  `ZB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
