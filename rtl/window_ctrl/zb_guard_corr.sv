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
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      td_valid_i,
    input  zb_td_t                    td_i,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic          [      7:0] guard_syms_i,
    // only end_idx and s2 of the P1 result are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_p1_res_t                p1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      done_o,
    output zb_guard_res_t             result_o,
    output logic          [SidxW-1:0] first_start_o,
    output logic          [SlotW-1:0] symbol_len_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int SampleW = 2 * TdW;
  localparam int ProdW = 2 * TdW + 1;
  localparam int GuardLenW = 14;
  localparam int OffsetW = 16;
  localparam int NumGuards = 7;
  localparam int MaxRounds = 3;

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

  function automatic logic [1:0] stride_log2(logic [GuardLenW-1:0] gmax);
    if (32'(gmax) <= BufDepth) begin
      return 2'd0;
    end else if (2 * 32'(gmax) <= 3 * BufDepth) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // stride of the later symbols, whose windows must all fit the buffer
  function automatic logic [1:0] later_log2(logic [15:0] total);
    if (32'(total) <= BufDepth) begin
      return 2'd0;
    end else if (32'(total) <= 2 * BufDepth) begin
      return 2'd1;
    end else if (32'(total) <= 4 * BufDepth) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // ===========================================================================
  // Search parameters
  // ===========================================================================
  zb_fft_size_e                 size_q;
  logic         [NumGuards-1:0] mask_q;
  logic         [    SidxW-1:0] end_q;
  logic         [GuardLenW-1:0] gmax_q;
  logic         [          2:0] longest_q;
  logic         [          1:0] stride_log_q;
  logic         [          1:0] later_log_q;
  logic         [          1:0] rounds_max_q;
  logic         [          1:0] stride_mask;
  logic         [          2:0] later_mask;
  logic         [  OffsetW-1:0] fft_len;
  logic         [GuardLenW-1:0] stride;
  logic         [GuardLenW-1:0] later_stride;
  logic         [          2:0] start_longest;
  logic         [GuardLenW-1:0] start_gmax;
  logic         [         15:0] start_total;
  zb_fft_size_e                 start_size;
  logic         [NumGuards-1:0] start_mask;
  logic         [GuardLenW-1:0] glen          [NumGuards];
  logic         [    SlotW-1:0] sym_len       [NumGuards];

  assign start_size = s2_fft(p1_i.s2[3:1]);
  assign start_mask = s2_guard_mask(p1_i.s2[3:1]);
  assign start_longest = longest_guard(start_mask);
  assign start_gmax = guard_len(start_size, zb_guard_e'(start_longest));
  assign fft_len = OffsetW'(1) << fft_log2(size_q);
  assign stride = GuardLenW'(1) << stride_log_q;
  assign stride_mask = 2'(stride - 1'b1);
  assign later_stride = GuardLenW'(1) << later_log_q;
  assign later_mask = 3'(later_stride - 1'b1);

  always_comb begin
    start_total = '0;
    for (int g = 0; g < NumGuards; g++) begin
      if (start_mask[g]) begin
        start_total = start_total + 16'(guard_len(start_size, zb_guard_e'(g)));
      end
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_len
    assign glen[g] = guard_len(size_q, zb_guard_e'(g));
    assign sym_len[g] = SlotW'(fft_len) + SlotW'(glen[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q       <= FFT_1K;
      mask_q       <= '0;
      end_q        <= '0;
      gmax_q       <= '0;
      longest_q    <= '0;
      stride_log_q <= '0;
      later_log_q  <= '0;
      rounds_max_q <= 2'd1;
    end else if (start_i) begin
      size_q       <= start_size;
      mask_q       <= start_mask;
      end_q        <= p1_i.end_idx;
      gmax_q       <= start_gmax;
      longest_q    <= start_longest;
      stride_log_q <= stride_log2(start_gmax);
      later_log_q  <= later_log2(start_total);
      if (guard_syms_i == '0) begin
        rounds_max_q <= 2'd1;
      end else if (guard_syms_i >= 8'(MaxRounds)) begin
        rounds_max_q <= 2'(MaxRounds);
      end else begin
        rounds_max_q <= guard_syms_i[1:0];
      end
    end
  end

  // ===========================================================================
  // Sample register
  // ===========================================================================
  logic                    s1_valid_q;
  logic signed [  TdW-1:0] s1_re_q;
  logic signed [  TdW-1:0] s1_im_q;
  logic        [SidxW-1:0] s1_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= td_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (td_valid_i) begin
      s1_re_q  <= td_i.re;
      s1_im_q  <= td_i.im;
      s1_idx_q <= td_i.idx;
    end
  end

  // ===========================================================================
  // Search state
  // ===========================================================================
  logic                 busy_q;
  logic                 region_q;
  logic                 fill_done_q;
  logic                 late_check_q;
  logic                 a_big_q;
  logic [  OffsetW-1:0] a_q;
  logic [ BufAddrW-1:0] block_addr_q;
  logic [GuardLenW-1:0] read_off_q;
  logic                 reads_done_q;
  logic                 finish;
  logic                 late;

  logic [    SidxW-1:0] offset;
  logic [    SidxW-1:0] partner_off;
  logic                 offset_neg;
  logic                 aligned;
  logic                 beyond;
  logic                 first_wr;
  logic [ BufAddrW-1:0] first_wr_addr;
  logic                 region_start;
  logic                 fill_end;
  logic                 first_rd;
  logic [ BufAddrW-1:0] first_rd_addr;
  logic [GuardLenW-1:0] next_off;
  logic [NumGuards-1:0] first_add;
  logic [NumGuards-1:0] first_end;
  logic                 first_last;

  assign offset = s1_idx_q - end_q;
  assign offset_neg = offset[SidxW-1];
  assign aligned = (offset[1:0] & stride_mask) == 2'b00;
  assign beyond = offset >= SidxW'(gmax_q);
  assign partner_off = offset - SidxW'(fft_len);

  // first-symbol writes
  always_comb begin
    first_wr = 1'b0;
    first_wr_addr = s1_idx_q[BufAddrW-1:0];
    region_start = 1'b0;
    fill_end = 1'b0;
    if (s1_valid_q) begin
      if (!busy_q) begin
        first_wr = 1'b1;
      end else if (!fill_done_q) begin
        if (offset_neg) begin
          first_wr = 1'b1;
        end else if (!region_q) begin
          if (aligned) begin
            region_start = 1'b1;
            fill_end = beyond;
            first_wr = !beyond;
          end else begin
            first_wr = 1'b1;
          end
        end else if (beyond) begin
          fill_end = 1'b1;
        end else if (aligned) begin
          first_wr      = 1'b1;
          first_wr_addr = block_addr_q;
        end
      end
    end
  end

  // first-symbol reads
  always_comb begin
    first_rd = s1_valid_q && busy_q && region_q && !late_check_q && !reads_done_q
        && (partner_off == SidxW'(read_off_q));
    if (OffsetW'(read_off_q) < a_q) begin
      first_rd_addr = end_q[BufAddrW-1:0] + read_off_q[BufAddrW-1:0];
    end else begin
      first_rd_addr = end_q[BufAddrW-1:0] + a_q[BufAddrW-1:0]
          + BufAddrW'((OffsetW'(read_off_q) - a_q) >> stride_log_q);
    end
  end

  // candidate windows of the first symbol
  assign next_off = read_off_q + stride;

  for (genvar g = 0; g < NumGuards; g++) begin : g_first_win
    assign first_add[g] = mask_q[g] && (read_off_q < glen[g]);
    assign first_end[g] = mask_q[g] && (next_off == glen[g]);
  end

  assign first_last = next_off == gmax_q;

  // late search
  always_comb begin
    late = a_big_q || (a_q >= fft_len);
    if (OffsetW'(gmax_q) > a_q) begin
      if (32'(a_q) + ((32'(gmax_q) - 32'(a_q)) >> stride_log_q) > BufDepth) begin
        late = 1'b1;
      end
    end else if (32'(a_q) > BufDepth) begin
      late = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      region_q     <= 1'b0;
      fill_done_q  <= 1'b0;
      late_check_q <= 1'b0;
      a_big_q      <= 1'b0;
      a_q          <= '0;
      block_addr_q <= '0;
      read_off_q   <= '0;
      reads_done_q <= 1'b0;
    end else if (abort_i || start_i) begin
      busy_q       <= start_i && !abort_i;
      region_q     <= 1'b0;
      fill_done_q  <= 1'b0;
      late_check_q <= 1'b0;
      a_big_q      <= 1'b0;
      a_q          <= '0;
      block_addr_q <= '0;
      read_off_q   <= '0;
      reads_done_q <= 1'b0;
    end else begin
      if (finish) begin
        busy_q <= 1'b0;
      end
      late_check_q <= region_start;
      if (region_start) begin
        region_q     <= 1'b1;
        a_big_q      <= offset[SidxW-1:OffsetW] != '0;
        a_q          <= offset[OffsetW-1:0];
        block_addr_q <= s1_idx_q[BufAddrW-1:0] + 1'b1;
      end else if (first_wr && region_q) begin
        block_addr_q <= block_addr_q + 1'b1;
      end
      if (fill_end) begin
        fill_done_q <= 1'b1;
      end
      if (first_rd) begin
        read_off_q <= next_off;
        if (first_last) begin
          reads_done_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Later symbols
  // ===========================================================================
  // After a first symbol without a guard, symbols 2 and on are tried. Each
  // candidate then has its own prefix window at k (N + G) of symbol k, and
  // the samples of all windows pass through the buffer as one FIFO.
  logic                 retry_q;
  logic [ BufAddrW-1:0] fifo_wr_ptr_q;
  logic [ BufAddrW-1:0] fifo_rd_ptr_q;
  logic [    SidxW-1:0] wr_start_q       [NumGuards];
  logic [    SidxW-1:0] rd_start_q       [NumGuards];
  logic [    SidxW-1:0] wr_pos           [NumGuards];
  logic [    SidxW-1:0] rd_pos           [NumGuards];
  logic                 later_aligned_wr;
  logic                 later_aligned_rd;
  logic [NumGuards-1:0] later_wr_in;
  logic [NumGuards-1:0] later_wr_end;
  logic [NumGuards-1:0] later_rd_in;
  logic [NumGuards-1:0] later_rd_end;
  logic                 later_active;
  logic                 later_wr;
  logic                 later_rd;

  assign later_active = s1_valid_q && busy_q && retry_q;
  assign later_aligned_wr = (offset[2:0] & later_mask) == 3'b000;
  assign later_aligned_rd = (partner_off[2:0] & later_mask) == 3'b000;

  for (genvar g = 0; g < NumGuards; g++) begin : g_later_win
    assign wr_pos[g] = offset - wr_start_q[g];
    assign rd_pos[g] = partner_off - rd_start_q[g];
    assign later_wr_in[g] = mask_q[g] && later_aligned_wr && (wr_pos[g] < SidxW'(glen[g]));
    assign later_wr_end[g] = mask_q[g] && later_aligned_wr
        && (wr_pos[g] == SidxW'(glen[g] - later_stride));
    assign later_rd_in[g] = mask_q[g] && later_aligned_rd && (rd_pos[g] < SidxW'(glen[g]));
    assign later_rd_end[g] = mask_q[g] && later_aligned_rd
        && (rd_pos[g] == SidxW'(glen[g] - later_stride));

    // the trackers hold after a search, so the result can read them
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_start_q[g] <= '0;
        rd_start_q[g] <= '0;
      end else if (busy_q && !retry_q) begin
        wr_start_q[g] <= SidxW'(sym_len[g]) << 1;
        rd_start_q[g] <= SidxW'(sym_len[g]) << 1;
      end else if (later_active) begin
        if (later_wr_end[g]) begin
          wr_start_q[g] <= wr_start_q[g] + SidxW'(sym_len[g]);
        end
        if (later_rd_end[g]) begin
          rd_start_q[g] <= rd_start_q[g] + SidxW'(sym_len[g]);
        end
      end
    end
  end

  assign later_wr = later_active && !offset_neg && (|later_wr_in);
  assign later_rd = later_active && !partner_off[SidxW-1] && (|later_rd_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
    end else if (start_i || abort_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
    end else begin
      if (later_wr) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (later_rd) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Segment buffer
  // ===========================================================================
  // Writes go in the clock after the sample and reads one clock later, so a
  // sample can store itself and fetch its partner from the single port.
  logic                        wr_en;
  logic        [ BufAddrW-1:0] wr_addr;
  logic                        s2_valid_q;
  logic        [ BufAddrW-1:0] s2_addr_q;
  logic        [NumGuards-1:0] s2_add_q;
  logic        [NumGuards-1:0] s2_end_q;
  logic signed [      TdW-1:0] s2_re_q;
  logic signed [      TdW-1:0] s2_im_q;
  logic        [  SampleW-1:0] buf_rdata;

  assign wr_en   = first_wr || later_wr;
  assign wr_addr = later_wr ? fifo_wr_ptr_q : first_wr_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (first_rd || later_rd) && !abort_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_rd || later_rd) begin
      s2_addr_q <= later_rd ? fifo_rd_ptr_q : first_rd_addr;
      s2_add_q  <= later_rd ? later_rd_in : first_add;
      s2_end_q  <= later_rd ? later_rd_end : first_end;
      s2_re_q   <= s1_re_q;
      s2_im_q   <= s1_im_q;
    end
  end

  zb_ram_sp #(
      .Depth(BufDepth),
      .Width(SampleW)
  ) u_segment_buf (
      .clk_i  (clk_i),
      .en_i   (wr_en || s2_valid_q),
      .we_i   (wr_en),
      .addr_i (wr_en ? wr_addr : s2_addr_q),
      .wmask_i('1),
      .wdata_i({s1_im_q, s1_re_q}),
      .rdata_o(buf_rdata)
  );

  // ===========================================================================
  // Products
  // ===========================================================================
  logic                        s3_valid_q;
  logic        [NumGuards-1:0] s3_add_q;
  logic        [NumGuards-1:0] s3_end_q;
  logic signed [      TdW-1:0] s3_re_q;
  logic signed [      TdW-1:0] s3_im_q;
  logic signed [    ProdW-1:0] a_re;
  logic signed [    ProdW-1:0] a_im;
  logic signed [    ProdW-1:0] b_re;
  logic signed [    ProdW-1:0] b_im;
  logic signed [    ProdW-1:0] corr_re;
  logic signed [    ProdW-1:0] corr_im;
  logic        [    ProdW-1:0] energy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !abort_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_add_q <= s2_add_q;
      s3_end_q <= s2_end_q;
      s3_re_q  <= s2_re_q;
      s3_im_q  <= s2_im_q;
    end
  end

  assign a_re = ProdW'(signed'(buf_rdata[TdW-1:0]));
  assign a_im = ProdW'(signed'(buf_rdata[SampleW-1:TdW]));
  assign b_re = ProdW'(s3_re_q);
  assign b_im = ProdW'(s3_im_q);
  assign corr_re = a_re * b_re + a_im * b_im;
  assign corr_im = a_im * b_re - a_re * b_im;
  // the sum reaches 2**28 for full-scale negative samples, so it is unsigned
  assign energy = a_re * a_re + a_im * a_im + b_re * b_re + b_im * b_im;

  logic                        s4_valid_q;
  logic        [NumGuards-1:0] s4_add_q;
  logic        [NumGuards-1:0] s4_end_q;
  logic signed [    ProdW-1:0] s4_corr_re_q;
  logic signed [    ProdW-1:0] s4_corr_im_q;
  logic        [    ProdW-1:0] s4_energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !abort_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_add_q     <= s3_add_q;
      s4_end_q     <= s3_end_q;
      s4_corr_re_q <= corr_re;
      s4_corr_im_q <= corr_im;
      s4_energy_q  <= energy;
    end
  end

  // ===========================================================================
  // Candidate metrics
  // ===========================================================================
  logic       round_valid;
  logic       round_found;
  logic [2:0] round_guard;

  zb_guard_metric u_metric (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start_i || abort_i),
      .mask_i       (mask_q),
      .longest_i    (longest_q),
      .term_valid_i (s4_valid_q),
      .term_add_i   (s4_add_q),
      .term_end_i   (s4_end_q),
      .term_re_i    (s4_corr_re_q),
      .term_im_i    (s4_corr_im_q),
      .term_energy_i(s4_energy_q),
      .round_valid_o(round_valid),
      .round_found_o(round_found),
      .round_guard_o(round_guard)
  );

  // ===========================================================================
  // Rounds
  // ===========================================================================
  logic [1:0] rounds_done_q;
  logic       decided;

  assign decided = busy_q && round_valid && (round_found || (rounds_done_q + 1'b1 >= rounds_max_q));
  assign finish = decided || (late_check_q && late);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q       <= 1'b0;
      rounds_done_q <= '0;
    end else if (start_i || abort_i) begin
      retry_q       <= 1'b0;
      rounds_done_q <= '0;
    end else if (busy_q && round_valid) begin
      rounds_done_q <= rounds_done_q + 1'b1;
      retry_q       <= !decided;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  logic                      done_q;
  zb_guard_res_t             result_q;
  logic          [      1:0] result_rounds_q;
  logic          [SidxW-1:0] result_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q          <= 1'b0;
      result_q        <= '0;
      result_rounds_q <= '0;
    end else begin
      done_q <= finish && !start_i && !abort_i;
      if (finish && !start_i && !abort_i) begin
        result_q.grid_start <= end_q;
        result_rounds_q     <= rounds_done_q;
        if (decided) begin
          result_q.found <= round_found;
          result_q.guard <= zb_guard_e'(round_guard);
          // the first symbol counts as round 0, later rounds are symbols 2 and 3
          if (!round_found) begin
            result_q.first_sym <= '0;
          end else if (rounds_done_q == '0) begin
            result_q.first_sym <= SymW'(2);
          end else begin
            result_q.first_sym <= SymW'(rounds_done_q) + SymW'(3);
          end
        end else begin
          result_q.found     <= 1'b0;
          result_q.guard     <= GI_1_128;
          result_q.first_sym <= '0;
        end
      end
    end
  end

  // The read tracker of the chosen guard has moved past every window it
  // used, so it points one symbol before the first slot of the timer.
  assign symbol_len_o = sym_len[result_q.guard];
  assign result_start = rd_start_q[result_q.guard]
      + ((result_rounds_q == '0) ? '0 : SidxW'(symbol_len_o));
  assign first_start_o = result_q.grid_start + result_start;
  assign done_o = done_q;
  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(buf_port_clash, wr_en && s2_valid_q)
  `ZB_ASSERT_NEVER(write_read_overlap, first_wr && later_wr)
  `ZB_ASSERT_NEVER(fifo_overrun, later_wr && (fifo_wr_ptr_q + 1'b1 == fifo_rd_ptr_q))
  `ZB_ASSERT_KNOWN(done_known, done_o)

endmodule
