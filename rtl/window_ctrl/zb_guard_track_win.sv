// =============================================================================
// zb_guard_track_win.sv : tracking windows around every symbol prefix
// =============================================================================

module zb_guard_track_win
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int BufDepth = BuildLarge ? 4096 : 2048
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic                      busy_i,
    input  logic                      tick_valid_i,
    input  zb_tick_t                  tick_i,
    input  logic                      s1_valid_i,
    input  logic     [     SidxW-1:0] s1_idx_i,
    // s2: write and read requests of the sample with the tags of its term
    output logic                      valid_o,
    output logic                      wr_o,
    output logic                      rd_o,
    output logic                      ptr_reset_o,
    output logic                      first_o,
    output logic                      last_o,
    output logic                      keep_o,
    output logic     [ TrackBinW-1:0] bin_o,
    output logic     [ GuardLenW-1:0] glen_o,
    output logic     [StrideLogW-1:0] stride_log_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Arms
  // ===========================================================================
  // Every symbol tick arms the window around the prefix of the next symbol,
  // from half a guard before its boundary to one and a half guards after.
  // Windows of one run are one period apart, so a write and a read tracker
  // with a count of armed windows each walk them in order.
  localparam int LeftW = 2;

  function automatic logic [StrideLogW-1:0] stride_log2(logic [GuardLenW-1:0] length);
    for (int s = 0; s < 4; s++) begin
      if ((32'(length) << 2) <= (BufDepth << s)) begin
        return StrideLogW'(s);
      end
    end
    return StrideLogW'(4);
  endfunction

  zb_fft_size_e                  arm_size;
  logic         [ GuardLenW-1:0] arm_glen;
  logic         [     SidxW-1:0] arm_bound;
  logic         [     SidxW-1:0] arm_base;
  logic                          arm;
  logic                          arm_cont;
  logic                          arm_same;
  logic                          restart;
  logic                          drain_start;
  logic                          drain_end;
  logic                          run_q;
  logic                          drain_q;
  zb_fft_size_e                  size_q;
  zb_guard_e                     guard_q;
  logic         [     SidxW-1:0] bound_q;
  logic         [ GuardLenW-1:0] glen_q;
  logic         [StrideLogW-1:0] stride_log_q;
  logic         [     LeftW-1:0] wr_left_q;
  logic         [     LeftW-1:0] rd_left_q;
  logic         [     SidxW-1:0] wr_base_q;
  logic         [     SidxW-1:0] rd_base_q;

  assign arm_size = tick_i.desc.fft_size;
  assign arm_glen = guard_len(arm_size, tick_i.desc.guard);
  assign arm_bound = tick_i.start + (SidxW'(1'b1) << fft_log2(arm_size)) + SidxW'(arm_glen);
  assign arm_base = arm_bound - SidxW'(arm_glen >> 1);
  assign arm = tick_valid_i && !busy_i && !start_i && !abort_i
      && (tick_i.desc.slot inside {SLOT_P2, SLOT_DATA, SLOT_FC});
  assign arm_same = run_q && (arm_size == size_q) && (tick_i.desc.guard == guard_q);
  assign arm_cont = arm_same && (tick_i.start == bound_q);
  assign restart = arm && !arm_cont;


  // ===========================================================================
  // Offsets
  // ===========================================================================
  logic                 valid_q;
  logic [    SidxW-1:0] wr_off_q;
  logic [    SidxW-1:0] rd_off_q;
  logic [    SidxW-1:0] fft_len;
  logic [GuardLenW-1:0] stride;
  logic [          3:0] stride_mask;
  logic [    SidxW-1:0] span;
  logic [    SidxW-1:0] period;
  logic                 wr;
  logic                 rd;
  logic                 wr_end;
  logic                 rd_end;
  logic                 rd_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= s1_valid_i && !busy_i && !start_i && !abort_i && !(restart && !drain_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      wr_off_q <= s1_idx_i - wr_base_q;
      rd_off_q <= s1_idx_i - fft_len - rd_base_q;
    end
  end

  assign fft_len = SidxW'(1'b1) << fft_log2(size_q);
  assign stride = GuardLenW'(1) << stride_log_q;
  assign stride_mask = 4'(stride - 1'b1);
  assign span = SidxW'(glen_q) << 1;
  assign period = fft_len + SidxW'(glen_q);

  assign wr = valid_q && (wr_left_q != '0) && (wr_off_q < span)
      && ((wr_off_q[3:0] & stride_mask) == 4'b0000);
  assign rd = valid_q && (rd_left_q != '0) && (rd_off_q < span)
      && ((rd_off_q[3:0] & stride_mask) == 4'b0000);
  assign wr_end = wr && (wr_off_q == span - SidxW'(stride));
  assign rd_end = rd && (rd_off_q == span - SidxW'(stride));
  assign rd_first = rd_off_q == '0;
  assign drain_end = drain_q && rd_end;

  // A P1 or FEF slot ends the run, and the first tick after it starts a new
  // one. At 32K with a guard of 19/128 or 1/4 the kept window before the P1
  // is still being read then, so it is read to its end before the FIFO is
  // cleared. The new run writes nothing before its boundary, which lies more
  // than N after the tick.
  assign drain_start = restart && arm_same && (rd_left_q > LeftW'(1)) && !rd_end;

  // ===========================================================================
  // Bins
  // ===========================================================================
  // bin of a term is floor(8 o / G), stepped without a divider
  logic [GuardLenW-1:0] acc_q;
  logic [TrackBinW-1:0] bin_q;
  logic [GuardLenW-1:0] acc;
  logic [TrackBinW-1:0] bin;
  logic [GuardLenW-1:0] acc_next;

  assign acc = rd_first ? '0 : acc_q;
  assign bin = rd_first ? '0 : bin_q;
  assign acc_next = acc + (stride << 3);

  // ===========================================================================
  // Run state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      drain_q      <= 1'b0;
      size_q       <= FFT_1K;
      guard_q      <= GI_1_128;
      bound_q      <= '0;
      glen_q       <= '0;
      stride_log_q <= '0;
      wr_left_q    <= '0;
      rd_left_q    <= '0;
      wr_base_q    <= '0;
      rd_base_q    <= '0;
      acc_q        <= '0;
      bin_q        <= '0;
    end else if (start_i || abort_i) begin
      run_q     <= 1'b0;
      drain_q   <= 1'b0;
      wr_left_q <= '0;
      rd_left_q <= '0;
    end else begin
      if (restart) begin
        run_q        <= 1'b1;
        drain_q      <= drain_start;
        size_q       <= arm_size;
        guard_q      <= tick_i.desc.guard;
        bound_q      <= arm_bound;
        glen_q       <= arm_glen;
        stride_log_q <= stride_log2(arm_glen);
        wr_left_q    <= LeftW'(1);
        wr_base_q    <= arm_base;
      end else begin
        if (arm) begin
          bound_q <= arm_bound;
        end
        wr_left_q <= wr_left_q + LeftW'(arm) - LeftW'(wr_end);
        if (wr_end) begin
          wr_base_q <= wr_base_q + period;
        end
      end

      // the reader of a drained run keeps its window, then joins the new run
      if (restart && !drain_start) begin
        rd_left_q <= LeftW'(1);
        rd_base_q <= arm_base;
      end else if (drain_end) begin
        drain_q   <= 1'b0;
        rd_left_q <= wr_left_q + LeftW'(arm);
        rd_base_q <= wr_base_q;
      end else if (!drain_q && !restart) begin
        rd_left_q <= rd_left_q + LeftW'(arm) - LeftW'(rd_end);
        if (rd_end) begin
          rd_base_q <= rd_base_q + period;
        end
      end

      if (rd) begin
        if (acc_next >= glen_q) begin
          acc_q <= acc_next - glen_q;
          bin_q <= bin + 1'b1;
        end else begin
          acc_q <= acc_next;
          bin_q <= bin;
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign wr_o = wr;
  assign rd_o = rd;
  assign ptr_reset_o = (restart && !drain_start) || drain_end;
  assign first_o = rd_first;
  assign last_o = rd_end;
  // the window is kept only if the tick at its own boundary armed the next
  assign keep_o = rd_left_q > LeftW'(1);
  assign bin_o = bin;
  assign glen_o = glen_q;
  assign stride_log_o = stride_log_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(track_run_depth, arm && arm_cont && (rd_left_q == '1))
  `ZB_ASSERT_NEVER(track_drain_write, drain_q && wr)
  `ZB_ASSERT_NEVER(track_drain_arm_mode, drain_q && restart)

endmodule
