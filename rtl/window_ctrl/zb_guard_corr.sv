// =============================================================================
// zb_guard_corr.sv : guard length search after a decoded P1
// =============================================================================

module zb_guard_corr
  import zb_pkg::*;
#(
    localparam int BufDepth = BuildLarge ? 4096 : 2048,
    localparam int BufAddrW = $clog2(BufDepth),
    localparam int SlotW    = 17
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        td_valid_i,
    input  zb_td_t                      td_i,
    input  logic                        start_i,
    input  logic                        abort_i,
    // only end_idx and s2 of the P1 result are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_p1_res_t                  p1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        done_o,
    output zb_guard_res_t               result_o,
    output logic          [  SidxW-1:0] first_start_o,
    output logic          [  SlotW-1:0] symbol_len_o,
    // tracking of every symbol prefix on the timer grid
    input  logic                        tick_valid_i,
    input  zb_tick_t                    tick_i,
    input  logic          [        7:0] loss_syms_i,
    input  logic          [MetricW-1:0] loss_thresh_i,
    output zb_win_stat_t                stat_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths and search constants
  // ===========================================================================
  localparam int SampleW = 2 * TdW;
  localparam int ProdW = 2 * TdW + 1;
  localparam int GuardLenW = 14;
  localparam int NumGuards = 7;
  localparam int StrideLogW = 3;
  localparam int CountW = 4;
  localparam int FirstSym = 2;
  localparam int CompareLong = 7;
  localparam int CompareShort = 3;
  // samples between the last term and the first boundary the timer may take
  localparam logic [SidxW-1:0] DecideMargin = 64;

  // ===========================================================================
  // Mode helpers
  // ===========================================================================
  function automatic logic [2:0] longest_guard(logic [NumGuards-1:0] mask);
    logic [2:0] longest;
    longest = '0;
    for (int g = 0; g < NumGuards; g++) begin
      if (mask[g]) begin
        longest = 3'(g);
      end
    end
    return longest;
  endfunction

  // every window of one symbol must fit the buffer at this stride
  function automatic logic [StrideLogW-1:0] stride_log2(logic [17:0] span);
    for (int s = 0; s < 4; s++) begin
      if (32'(span) <= (BufDepth << s)) begin
        return StrideLogW'(s);
      end
    end
    return StrideLogW'(4);
  endfunction

  // ===========================================================================
  // Search parameters
  // ===========================================================================
  zb_fft_size_e                 start_size;
  logic         [NumGuards-1:0] start_mask;
  logic         [          2:0] start_longest;
  logic         [         17:0] start_span;
  logic         [   CountW-1:0] start_compare;
  logic         [    SlotW-1:0] start_sym_len [NumGuards];
  logic         [    SlotW-1:0] start_max_len;
  logic         [    SidxW-1:0] start_freeze;

  assign start_size = s2_fft(p1_i.s2[3:1]);
  assign start_mask = s2_guard_mask(p1_i.s2[3:1]);
  assign start_longest = longest_guard(start_mask);
  assign start_compare = (start_mask == '1) ? CountW'(CompareLong) : CountW'(CompareShort);
  assign start_max_len = start_sym_len[start_longest];

  always_comb begin
    start_span = '0;
    for (int g = 0; g < NumGuards; g++) begin
      if (start_mask[g]) begin
        start_span = start_span + (18'(guard_len(start_size, zb_guard_e'(g))) << 1);
      end
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_start_len
    assign start_sym_len[g] = (SlotW'(1) << fft_log2(
        start_size
    )) + SlotW'(guard_len(
        start_size, zb_guard_e'(g)
    ));
  end

  // the last term has partner offset (FirstSym + C + 1) (N + Gmax) - s
  always_comb begin
    if (start_compare == CountW'(CompareLong)) begin
      start_freeze = (SidxW'(start_max_len) << 3) + (SidxW'(start_max_len) << 1);
    end else begin
      start_freeze = (SidxW'(start_max_len) << 2) + (SidxW'(start_max_len) << 1);
    end
    start_freeze = start_freeze + DecideMargin;
  end

  zb_fft_size_e                  size_q;
  logic         [ NumGuards-1:0] mask_q;
  logic         [     SidxW-1:0] end_q;
  logic         [           2:0] longest_q;
  logic         [StrideLogW-1:0] stride_log_q;
  logic         [    CountW-1:0] last_sym_q;
  logic         [     SidxW-1:0] freeze_q;
  logic         [     SidxW-1:0] fft_len;
  logic         [ GuardLenW-1:0] stride;
  logic         [           3:0] stride_mask;
  logic         [ GuardLenW-1:0] glen         [NumGuards];
  logic         [     SlotW-1:0] sym_len      [NumGuards];

  assign fft_len = SidxW'(1'b1) << fft_log2(size_q);
  assign stride = GuardLenW'(1) << stride_log_q;
  assign stride_mask = 4'(stride - 1'b1);

  for (genvar g = 0; g < NumGuards; g++) begin : g_len
    assign glen[g] = guard_len(size_q, zb_guard_e'(g));
    assign sym_len[g] = SlotW'(fft_len) + SlotW'(glen[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q       <= FFT_1K;
      mask_q       <= '0;
      end_q        <= '0;
      longest_q    <= '0;
      stride_log_q <= '0;
      last_sym_q   <= '0;
      freeze_q     <= '0;
    end else if (start_i) begin
      size_q       <= start_size;
      mask_q       <= start_mask;
      end_q        <= p1_i.end_idx;
      longest_q    <= start_longest;
      stride_log_q <= stride_log2(start_span);
      last_sym_q   <= CountW'(FirstSym) + start_compare;
      freeze_q     <= start_freeze;
    end
  end

  // ===========================================================================
  // Sample and offset registers
  // ===========================================================================
  logic                    busy_q;
  logic                    s1_valid_q;
  logic signed [  TdW-1:0] s1_re_q;
  logic signed [  TdW-1:0] s1_im_q;
  logic        [SidxW-1:0] s1_idx_q;
  logic                    s2_valid_q;
  logic signed [  TdW-1:0] s2_re_q;
  logic signed [  TdW-1:0] s2_im_q;
  logic        [SidxW-1:0] offset_q;
  logic        [SidxW-1:0] partner_q;
  logic                    track_valid_q;
  logic        [SidxW-1:0] track_wr_off_q;
  logic        [SidxW-1:0] track_rd_off_q;
  logic        [SidxW-1:0] track_wr_base_q;
  logic        [SidxW-1:0] track_rd_base_q;
  logic        [SidxW-1:0] track_fft_len;
  logic                    track_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      track_valid_q <= 1'b0;
    end else begin
      s1_valid_q    <= td_valid_i;
      s2_valid_q    <= s1_valid_q && busy_q && !start_i && !abort_i;
      track_valid_q <= s1_valid_q && !busy_q && !start_i && !abort_i && !track_restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (td_valid_i) begin
      s1_re_q  <= td_i.re;
      s1_im_q  <= td_i.im;
      s1_idx_q <= td_i.idx;
    end
    if (s1_valid_q) begin
      s2_re_q <= s1_re_q;
      s2_im_q <= s1_im_q;
      offset_q <= s1_idx_q - end_q;
      partner_q <= s1_idx_q - end_q - fft_len;
      track_wr_off_q <= s1_idx_q - track_wr_base_q;
      track_rd_off_q <= s1_idx_q - track_fft_len - track_rd_base_q;
    end
  end

  // ===========================================================================
  // Search state
  // ===========================================================================
  logic       metric_valid;
  logic       metric_found;
  logic [2:0] metric_guard;
  logic       first_q;
  logic       frozen_q;
  logic       offset_neg;
  logic       late;
  logic       finish;
  logic       decided;

  assign offset_neg = offset_q[SidxW-1];
  // the windows of symbol 2 start at 2N + G(g) at the earliest
  assign late = s2_valid_q && first_q && !offset_neg && (offset_q >= (fft_len << 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      first_q  <= 1'b0;
      frozen_q <= 1'b0;
    end else if (abort_i || start_i) begin
      busy_q   <= start_i && !abort_i;
      first_q  <= 1'b1;
      frozen_q <= 1'b0;
    end else begin
      if (finish) begin
        busy_q <= 1'b0;
      end
      if (s2_valid_q) begin
        first_q <= 1'b0;
        if (!offset_neg && offset_q >= freeze_q) begin
          frozen_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Candidate windows
  // ===========================================================================
  // Candidate g has one window per symbol k = 2 .. 2 + C, from k (N + G) - G
  // to k (N + G) + G. The write trackers follow the sample offset and the
  // read trackers the partner offset, so every window sample passes through
  // the buffer as one FIFO.
  logic                 active;
  logic                 aligned_wr;
  logic                 aligned_rd;
  logic [    SidxW-1:0] wr_start_q [NumGuards];
  logic [    SidxW-1:0] rd_start_q [NumGuards];
  logic [   CountW-1:0] wr_sym_q   [NumGuards];
  logic [   CountW-1:0] rd_sym_q   [NumGuards];
  logic [    SidxW-1:0] wr_pos     [NumGuards];
  logic [    SidxW-1:0] rd_pos     [NumGuards];
  logic [NumGuards-1:0] wr_in;
  logic [NumGuards-1:0] wr_end;
  logic [NumGuards-1:0] rd_in;
  logic [NumGuards-1:0] rd_end;
  logic [NumGuards-1:0] rd_main;
  logic [NumGuards-1:0] rd_ref;
  logic                 rd_last;
  logic                 win_wr;
  logic                 win_rd;

  assign active = s2_valid_q && busy_q && !late;
  assign aligned_wr = (offset_q[3:0] & stride_mask) == 4'b0000;
  assign aligned_rd = (partner_q[3:0] & stride_mask) == 4'b0000;

  for (genvar g = 0; g < NumGuards; g++) begin : g_win
    assign wr_pos[g] = offset_q - wr_start_q[g];
    assign rd_pos[g] = partner_q - rd_start_q[g];
    assign wr_in[g] = mask_q[g] && aligned_wr && (wr_sym_q[g] <= last_sym_q)
        && (wr_pos[g] < (SidxW'(glen[g]) << 1));
    assign wr_end[g] = wr_in[g] && (wr_pos[g] == (SidxW'(glen[g]) << 1) - SidxW'(stride));
    assign rd_in[g] = mask_q[g] && aligned_rd && (rd_sym_q[g] <= last_sym_q)
        && (rd_pos[g] < (SidxW'(glen[g]) << 1));
    assign rd_end[g] = rd_in[g] && (rd_pos[g] == (SidxW'(glen[g]) << 1) - SidxW'(stride));
    assign rd_main[g] = rd_pos[g] >= SidxW'(glen[g]);
    assign rd_ref[g] = rd_sym_q[g] == CountW'(FirstSym);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_start_q[g] <= '0;
        rd_start_q[g] <= '0;
        wr_sym_q[g]   <= '0;
        rd_sym_q[g]   <= '0;
      end else if (start_i) begin
        wr_start_q[g] <= SidxW'(start_sym_len[g]) + (SidxW'(1'b1) << fft_log2(start_size));
        rd_start_q[g] <= SidxW'(start_sym_len[g]) + (SidxW'(1'b1) << fft_log2(start_size));
        wr_sym_q[g]   <= CountW'(FirstSym);
        rd_sym_q[g]   <= CountW'(FirstSym);
      end else if (active) begin
        if (wr_end[g]) begin
          wr_start_q[g] <= wr_start_q[g] + SidxW'(sym_len[g]);
          wr_sym_q[g]   <= wr_sym_q[g] + 1'b1;
        end
        if (rd_end[g]) begin
          rd_start_q[g] <= rd_start_q[g] + SidxW'(sym_len[g]);
          rd_sym_q[g]   <= rd_sym_q[g] + 1'b1;
        end
      end
    end
  end

  assign rd_last = rd_end[longest_q] && (rd_sym_q[longest_q] == last_sym_q);
  assign win_wr  = active && !offset_neg && (|wr_in);
  assign win_rd  = active && !partner_q[SidxW-1] && (|rd_in);

  // ===========================================================================
  // Symbol grid of every candidate
  // ===========================================================================
  // Each tracker holds the next boundary of its candidate. The decision
  // comes less than one symbol before the freeze offset, so one step at
  // most moves the chosen boundary past it.
  logic [SidxW-1:0] grid_q    [NumGuards];
  logic [ SymW-1:0] grid_sym_q[NumGuards];
  logic [SidxW-1:0] pick_grid;
  logic [ SymW-1:0] pick_sym;

  always_comb begin
    pick_grid = grid_q[metric_guard];
    pick_sym  = grid_sym_q[metric_guard];
    if (pick_grid < freeze_q) begin
      pick_grid = pick_grid + SidxW'(sym_len[metric_guard]);
      pick_sym  = pick_sym + 1'b1;
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_grid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grid_q[g]     <= '0;
        grid_sym_q[g] <= '0;
      end else if (start_i) begin
        grid_q[g]     <= SidxW'(start_sym_len[g]) << 1;
        grid_sym_q[g] <= SymW'(FirstSym);
      end else if (s2_valid_q && busy_q && (offset_q == grid_q[g])) begin
        grid_q[g]     <= grid_q[g] + SidxW'(sym_len[g]);
        grid_sym_q[g] <= grid_sym_q[g] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tracking windows
  // ===========================================================================
  // Every symbol tick arms the window around the prefix of the next symbol,
  // from half a guard before its boundary to one and a half guards after.
  // Windows of one run are one period apart, so a write and a read tracker
  // with a count of armed windows each walk them in order.
  localparam int LeftW = 2;

  zb_fft_size_e                  arm_size;
  logic         [ GuardLenW-1:0] arm_glen;
  logic         [     SidxW-1:0] arm_bound;
  logic         [     SidxW-1:0] arm_base;
  logic                          arm;
  logic                          arm_cont;
  logic                          track_run_q;
  zb_fft_size_e                  track_size_q;
  zb_guard_e                     track_guard_q;
  logic         [     SidxW-1:0] track_bound_q;
  logic         [ GuardLenW-1:0] track_glen_q;
  logic         [StrideLogW-1:0] track_stride_log_q;
  logic         [     LeftW-1:0] track_wr_left_q;
  logic         [     LeftW-1:0] track_rd_left_q;
  logic         [ GuardLenW-1:0] track_stride;
  logic         [           3:0] track_stride_mask;
  logic         [     SidxW-1:0] track_span;
  logic         [     SidxW-1:0] track_period;
  logic                          track_wr;
  logic                          track_rd;
  logic                          track_wr_end;
  logic                          track_rd_end;
  logic                          track_rd_first;
  logic                          track_rd_keep;
  logic         [ GuardLenW-1:0] track_acc_q;
  logic         [           3:0] track_bin_q;
  logic         [ GuardLenW-1:0] track_acc;
  logic         [           3:0] track_bin;
  logic         [ GuardLenW-1:0] track_acc_next;

  function automatic logic [StrideLogW-1:0] track_stride_log2(logic [GuardLenW-1:0] length);
    for (int s = 0; s < 4; s++) begin
      if ((32'(length) << 2) <= (BufDepth << s)) begin
        return StrideLogW'(s);
      end
    end
    return StrideLogW'(4);
  endfunction

  assign arm_size = tick_i.desc.fft_size;
  assign arm_glen = guard_len(arm_size, tick_i.desc.guard);
  assign arm_bound = tick_i.start + (SidxW'(1'b1) << fft_log2(arm_size)) + SidxW'(arm_glen);
  assign arm_base = arm_bound - SidxW'(arm_glen >> 1);
  assign arm = tick_valid_i && !busy_q && !start_i && !abort_i
      && (tick_i.desc.slot inside {SLOT_P2, SLOT_DATA, SLOT_FC});
  assign arm_cont = track_run_q && (tick_i.start == track_bound_q)
      && (arm_size == track_size_q) && (tick_i.desc.guard == track_guard_q);
  assign track_restart = arm && !arm_cont;

  assign track_fft_len = SidxW'(1'b1) << fft_log2(track_size_q);
  assign track_stride = GuardLenW'(1) << track_stride_log_q;
  assign track_stride_mask = 4'(track_stride - 1'b1);
  assign track_span = SidxW'(track_glen_q) << 1;
  assign track_period = track_fft_len + SidxW'(track_glen_q);

  assign track_wr = track_valid_q && (track_wr_left_q != '0) && (track_wr_off_q < track_span)
      && ((track_wr_off_q[3:0] & track_stride_mask) == 4'b0000);
  assign track_rd = track_valid_q && (track_rd_left_q != '0) && (track_rd_off_q < track_span)
      && ((track_rd_off_q[3:0] & track_stride_mask) == 4'b0000);
  assign track_wr_end = track_wr && (track_wr_off_q == track_span - SidxW'(track_stride));
  assign track_rd_end = track_rd && (track_rd_off_q == track_span - SidxW'(track_stride));
  assign track_rd_first = track_rd_off_q == '0;
  // the window is kept only if the tick at its own boundary armed the next
  assign track_rd_keep = track_rd_left_q > LeftW'(1);

  // bin of a term is floor(8 o / G), stepped without a divider
  assign track_acc = track_rd_first ? '0 : track_acc_q;
  assign track_bin = track_rd_first ? '0 : track_bin_q;
  assign track_acc_next = track_acc + (track_stride << 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_run_q        <= 1'b0;
      track_size_q       <= FFT_1K;
      track_guard_q      <= GI_1_128;
      track_bound_q      <= '0;
      track_glen_q       <= '0;
      track_stride_log_q <= '0;
      track_wr_left_q    <= '0;
      track_rd_left_q    <= '0;
      track_wr_base_q    <= '0;
      track_rd_base_q    <= '0;
      track_acc_q        <= '0;
      track_bin_q        <= '0;
    end else if (start_i || abort_i) begin
      track_run_q     <= 1'b0;
      track_wr_left_q <= '0;
      track_rd_left_q <= '0;
    end else if (track_restart) begin
      track_run_q        <= 1'b1;
      track_size_q       <= arm_size;
      track_guard_q      <= tick_i.desc.guard;
      track_bound_q      <= arm_bound;
      track_glen_q       <= arm_glen;
      track_stride_log_q <= track_stride_log2(arm_glen);
      track_wr_left_q    <= LeftW'(1);
      track_rd_left_q    <= LeftW'(1);
      track_wr_base_q    <= arm_base;
      track_rd_base_q    <= arm_base;
    end else begin
      if (arm) begin
        track_bound_q <= arm_bound;
      end
      track_wr_left_q <= track_wr_left_q + LeftW'(arm) - LeftW'(track_wr_end);
      track_rd_left_q <= track_rd_left_q + LeftW'(arm) - LeftW'(track_rd_end);
      if (track_wr_end) begin
        track_wr_base_q <= track_wr_base_q + track_period;
      end
      if (track_rd_end) begin
        track_rd_base_q <= track_rd_base_q + track_period;
      end
      if (track_rd) begin
        if (track_acc_next >= track_glen_q) begin
          track_acc_q <= track_acc_next - track_glen_q;
          track_bin_q <= track_bin + 1'b1;
        end else begin
          track_acc_q <= track_acc_next;
          track_bin_q <= track_bin;
        end
      end
    end
  end

  // ===========================================================================
  // FIFO pointers and buffer requests
  // ===========================================================================
  logic        [ BufAddrW-1:0] fifo_wr_ptr_q;
  logic        [ BufAddrW-1:0] fifo_rd_ptr_q;
  logic                        s3_wr_q;
  logic                        s3_rd_q;
  logic        [ BufAddrW-1:0] s3_wr_addr_q;
  logic        [ BufAddrW-1:0] s3_rd_addr_q;
  logic        [NumGuards-1:0] s3_add_q;
  logic        [NumGuards-1:0] s3_main_q;
  logic        [NumGuards-1:0] s3_ref_q;
  logic                        s3_last_q;
  logic signed [      TdW-1:0] s3_re_q;
  logic signed [      TdW-1:0] s3_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= 1'b0;
      s3_rd_q       <= 1'b0;
    end else if (start_i || abort_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= 1'b0;
      s3_rd_q       <= 1'b0;
    end else if (track_restart) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      s3_wr_q       <= win_wr || track_wr;
      s3_rd_q       <= win_rd || track_rd;
    end else begin
      s3_wr_q <= win_wr || track_wr;
      s3_rd_q <= win_rd || track_rd;
      if (win_wr || track_wr) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (win_rd || track_rd) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
    end
  end

  // tracking tags travel with each read
  logic       s3_track_q;
  logic       s3_tfirst_q;
  logic       s3_tlast_q;
  logic       s3_tkeep_q;
  logic [3:0] s3_tbin_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q || track_valid_q) begin
      s3_wr_addr_q <= fifo_wr_ptr_q;
      s3_rd_addr_q <= fifo_rd_ptr_q;
      s3_add_q     <= s2_valid_q ? rd_in : '0;
      s3_main_q    <= rd_main;
      s3_ref_q     <= rd_ref;
      s3_last_q    <= s2_valid_q && rd_last;
      s3_re_q      <= s2_re_q;
      s3_im_q      <= s2_im_q;
      s3_track_q   <= track_valid_q;
      s3_tfirst_q  <= track_rd_first;
      s3_tlast_q   <= track_rd_end;
      s3_tkeep_q   <= track_rd_keep;
      s3_tbin_q    <= track_bin;
    end
  end

  // ===========================================================================
  // Segment buffer
  // ===========================================================================
  // A window sample is written in s3 and its partner read in s4, both from
  // registered requests, so one port serves both and no logic sits in front
  // of the macro. The read data is registered before any arithmetic.
  logic                        s4_rd_q;
  logic        [ BufAddrW-1:0] s4_rd_addr_q;
  logic        [NumGuards-1:0] s4_add_q;
  logic        [NumGuards-1:0] s4_main_q;
  logic        [NumGuards-1:0] s4_ref_q;
  logic                        s4_last_q;
  logic signed [      TdW-1:0] s4_re_q;
  logic signed [      TdW-1:0] s4_im_q;
  logic                        s5_valid_q;
  logic        [NumGuards-1:0] s5_add_q;
  logic        [NumGuards-1:0] s5_main_q;
  logic        [NumGuards-1:0] s5_ref_q;
  logic                        s5_last_q;
  logic signed [      TdW-1:0] s5_re_q;
  logic signed [      TdW-1:0] s5_im_q;
  logic                        s6_valid_q;
  logic        [NumGuards-1:0] s6_add_q;
  logic        [NumGuards-1:0] s6_main_q;
  logic        [NumGuards-1:0] s6_ref_q;
  logic                        s6_last_q;
  logic signed [      TdW-1:0] s6_re_q;
  logic signed [      TdW-1:0] s6_im_q;
  logic        [  SampleW-1:0] buf_rdata;
  logic        [  SampleW-1:0] buf_rdata_q;
  logic                        flush;
  logic                        s4_track_q;
  logic                        s4_tfirst_q;
  logic                        s4_tlast_q;
  logic                        s4_tkeep_q;
  logic        [          3:0] s4_tbin_q;
  logic                        s5_track_q;
  logic                        s5_tfirst_q;
  logic                        s5_tlast_q;
  logic                        s5_tkeep_q;
  logic        [          3:0] s5_tbin_q;
  logic                        s6_track_q;
  logic                        s6_tfirst_q;
  logic                        s6_tlast_q;
  logic                        s6_tkeep_q;
  logic        [          3:0] s6_tbin_q;
  logic                        s7_track_q;
  logic                        s7_tfirst_q;
  logic                        s7_tlast_q;
  logic                        s7_tkeep_q;
  logic        [          3:0] s7_tbin_q;

  assign flush = start_i || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_rd_q    <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_rd_q    <= s3_rd_q && !flush;
      s5_valid_q <= s4_rd_q && !flush;
      s6_valid_q <= s5_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_rd_q) begin
      s4_rd_addr_q <= s3_rd_addr_q;
      s4_add_q     <= s3_add_q;
      s4_main_q    <= s3_main_q;
      s4_ref_q     <= s3_ref_q;
      s4_last_q    <= s3_last_q;
      s4_re_q      <= s3_re_q;
      s4_im_q      <= s3_im_q;
      s4_track_q   <= s3_track_q;
      s4_tfirst_q  <= s3_tfirst_q;
      s4_tlast_q   <= s3_tlast_q;
      s4_tkeep_q   <= s3_tkeep_q;
      s4_tbin_q    <= s3_tbin_q;
    end
    if (s4_rd_q) begin
      s5_add_q <= s4_add_q;
      s5_main_q <= s4_main_q;
      s5_ref_q <= s4_ref_q;
      s5_last_q <= s4_last_q;
      s5_re_q <= s4_re_q;
      s5_im_q <= s4_im_q;
      s5_track_q <= s4_track_q;
      s5_tfirst_q <= s4_tfirst_q;
      s5_tlast_q <= s4_tlast_q;
      s5_tkeep_q <= s4_tkeep_q;
      s5_tbin_q <= s4_tbin_q;
    end
    if (s5_valid_q) begin
      buf_rdata_q <= buf_rdata;
      s6_add_q    <= s5_add_q;
      s6_main_q   <= s5_main_q;
      s6_ref_q    <= s5_ref_q;
      s6_last_q   <= s5_last_q;
      s6_re_q     <= s5_re_q;
      s6_im_q     <= s5_im_q;
      s6_track_q  <= s5_track_q;
      s6_tfirst_q <= s5_tfirst_q;
      s6_tlast_q  <= s5_tlast_q;
      s6_tkeep_q  <= s5_tkeep_q;
      s6_tbin_q   <= s5_tbin_q;
    end
  end

  zb_ram_sp #(
      .Depth(BufDepth),
      .Width(SampleW)
  ) u_segment_buf (
      .clk_i  (clk_i),
      .en_i   (s3_wr_q || s4_rd_q),
      .we_i   (s3_wr_q),
      .addr_i (s3_wr_q ? s3_wr_addr_q : s4_rd_addr_q),
      .wmask_i('1),
      .wdata_i({s3_im_q, s3_re_q}),
      .rdata_o(buf_rdata)
  );

  // ===========================================================================
  // Products
  // ===========================================================================
  logic                        s7_valid_q;
  logic        [NumGuards-1:0] s7_add_q;
  logic        [NumGuards-1:0] s7_main_q;
  logic        [NumGuards-1:0] s7_ref_q;
  logic                        s7_last_q;
  logic signed [    ProdW-1:0] s7_corr_re_q;
  logic signed [    ProdW-1:0] s7_corr_im_q;
  logic        [    ProdW-1:0] s7_energy_q;
  logic signed [    ProdW-1:0] a_re;
  logic signed [    ProdW-1:0] a_im;
  logic signed [    ProdW-1:0] b_re;
  logic signed [    ProdW-1:0] b_im;
  logic signed [    ProdW-1:0] corr_re;
  logic signed [    ProdW-1:0] corr_im;
  logic        [    ProdW-1:0] energy;

  assign a_re = ProdW'(signed'(buf_rdata_q[TdW-1:0]));
  assign a_im = ProdW'(signed'(buf_rdata_q[SampleW-1:TdW]));
  assign b_re = ProdW'(s6_re_q);
  assign b_im = ProdW'(s6_im_q);
  assign corr_re = a_re * b_re + a_im * b_im;
  assign corr_im = a_im * b_re - a_re * b_im;
  // the sum reaches 2**28 for full-scale negative samples, so it is unsigned
  assign energy = a_re * a_re + a_im * a_im + b_re * b_re + b_im * b_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_add_q     <= s6_add_q;
      s7_main_q    <= s6_main_q;
      s7_ref_q     <= s6_ref_q;
      s7_last_q    <= s6_last_q;
      s7_corr_re_q <= corr_re;
      s7_corr_im_q <= corr_im;
      s7_energy_q  <= energy;
      s7_track_q   <= s6_track_q;
      s7_tfirst_q  <= s6_tfirst_q;
      s7_tlast_q   <= s6_tlast_q;
      s7_tkeep_q   <= s6_tkeep_q;
      s7_tbin_q    <= s6_tbin_q;
    end
  end

  // ===========================================================================
  // Candidate metrics and decision
  // ===========================================================================
  zb_guard_metric u_metric (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (flush),
      .mask_i        (mask_q),
      .term_valid_i  (s7_valid_q),
      .term_add_i    (s7_add_q),
      .term_main_i   (s7_main_q),
      .term_ref_i    (s7_ref_q),
      .term_last_i   (s7_last_q),
      .term_re_i     (s7_corr_re_q),
      .term_im_i     (s7_corr_im_q),
      .term_energy_i (s7_energy_q),
      .result_valid_o(metric_valid),
      .result_found_o(metric_found),
      .result_guard_o(metric_guard),
      .loss_clear_i  (start_i),
      .track_valid_i (s7_valid_q && s7_track_q),
      .track_first_i (s7_tfirst_q),
      .track_last_i  (s7_tlast_q),
      .track_keep_i  (s7_tkeep_q),
      .track_bin_i   (s7_tbin_q),
      .track_glen_i  (track_glen_q),
      .loss_syms_i   (loss_syms_i),
      .loss_thresh_i (loss_thresh_i),
      .stat_o        (stat_o)
  );

  assign decided = busy_q && metric_valid;
  assign finish  = decided || late;

  // ===========================================================================
  // Result
  // ===========================================================================
  logic                      done_q;
  zb_guard_res_t             result_q;
  logic          [SidxW-1:0] result_grid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      result_q      <= '0;
      result_grid_q <= '0;
    end else begin
      done_q <= finish && !flush;
      if (finish && !flush) begin
        result_q.grid_start <= end_q;
        if (decided && metric_found) begin
          result_q.found     <= 1'b1;
          result_q.guard     <= zb_guard_e'(metric_guard);
          result_q.first_sym <= pick_sym;
          result_grid_q      <= pick_grid;
        end else begin
          result_q.found     <= 1'b0;
          result_q.guard     <= GI_1_128;
          result_q.first_sym <= '0;
          result_grid_q      <= '0;
        end
      end
    end
  end

  assign symbol_len_o = sym_len[result_q.guard];
  assign first_start_o = result_q.grid_start + result_grid_q;
  assign done_o = done_q;
  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(buf_port_clash, s3_wr_q && s4_rd_q)
  `ZB_ASSERT_NEVER(fifo_overrun, win_wr && (fifo_wr_ptr_q + 1'b1 == fifo_rd_ptr_q))
  `ZB_ASSERT_NEVER(decide_after_freeze, decided && frozen_q)
  `ZB_ASSERT_KNOWN(done_known, done_o)
  `ZB_ASSERT_NEVER(track_fifo_overrun, track_wr && (fifo_wr_ptr_q + 1'b1 == fifo_rd_ptr_q))
  `ZB_ASSERT_NEVER(track_run_depth, arm && arm_cont && (track_rd_left_q == '1))
  `ZB_ASSERT_NEVER(track_during_search, track_valid_q && s2_valid_q)

endmodule
