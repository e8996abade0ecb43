// =============================================================================
// tb_guard_track.sv : guard tracking and loss detection test
// =============================================================================

module tb_guard_track;
  import zb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        td_valid;
  zb_td_t                      td;
  logic                        start;
  logic                        abort;
  zb_p1_res_t                  p1;
  logic                        done;
  zb_guard_res_t               result;
  logic          [  SidxW-1:0] first_start;
  logic          [       16:0] symbol_len;
  logic                        tick_valid;
  zb_tick_t                    tick;
  logic          [        7:0] loss_syms;
  logic          [MetricW-1:0] loss_threshold;
  zb_win_stat_t                stat;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic               place_valid;
  logic        [13:0] place_advance;
  logic        [13:0] place_zone_advance;
  // the prefix mean is checked in the window control benches
  /* verilator lint_off UNUSEDSIGNAL */
  logic               prefix_valid;
  logic signed [15:0] prefix_mean;
  /* verilator lint_on UNUSEDSIGNAL */

  zb_guard_corr u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .td_valid_i          (td_valid),
      .td_i                (td),
      .start_i             (start),
      .abort_i             (abort),
      .keep_i              (1'b0),
      .p1_i                (p1),
      .done_o              (done),
      .result_o            (result),
      .first_start_o       (first_start),
      .symbol_len_o        (symbol_len),
      .place_valid_o       (place_valid),
      .place_advance_o     (place_advance),
      .place_zone_advance_o(place_zone_advance),
      .tick_valid_i        (tick_valid),
      .tick_i              (tick),
      .loss_syms_i         (loss_syms),
      .loss_thresh_i       (loss_threshold),
      .stat_o              (stat),
      .prefix_valid_o      (prefix_valid),
      .prefix_mean_o       (prefix_mean)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  int   errors;
  int   checks;
  int   seen;
  int   lost_seen;
  int   num_expect;
  int   exp_fine    [];
  int   exp_frac    [];
  int   exp_metric  [];
  int   exp_lost    [];
  int   exp_bound   [];
  logic published_q;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t %s", $time, msg);
  endtask

  // the fields of a window are read in the clock after they change
  always @(posedge clk) begin
    if (!rst_n) begin
      published_q <= 1'b0;
    end else begin
      if (published_q) begin
        checks++;
        if (seen >= num_expect) begin
          fail("window published beyond the expected ones");
        end else if (int'(stat.fine_timing) != exp_fine[seen] ||
                     int'(stat.frac_off) != exp_frac[seen] ||
                     int'(stat.guard_metric) != exp_metric[seen] ||
                     int'(stat.lost) != exp_lost[seen]) begin
          fail($sformatf(
               "window %0d (boundary %0d): timing %0d phase %0d metric %0d lost %0d, model %0d %0d %0d %0d",
               seen,
               exp_bound[seen],
               int'(stat.fine_timing),
               int'(stat.frac_off),
               stat.guard_metric,
               stat.lost,
               exp_fine[seen],
               exp_frac[seen],
               exp_metric[seen],
               exp_lost[seen]
               ));
        end else begin
          $display("window %0d (boundary %0d): timing %0d phase %0d metric %0d lost %0d", seen,
                   exp_bound[seen], int'(stat.fine_timing), int'(stat.frac_off), stat.guard_metric,
                   stat.lost);
        end
        seen++;
      end else if (stat.lost) begin
        fail("lost without a published window");
      end
      if (stat.lost) begin
        lost_seen++;
      end
      published_q <= u_dut.u_metric.u_track_eval.publish;
    end
  end

  // ===========================================================================
  // One case
  // ===========================================================================
  task automatic run_case(input string path);
    int fd_in;
    int log2n, guard, syms, threshold, first_idx, num_samples, num_ticks;
    int cut_idx, cut_kind;
    int next_tick;
    int tick_start[];
    int tick_slot[];
    int tick_seq[];
    int sample_re[];
    int sample_im[];
    int exp_losses;

    fd_in = $fopen(path, "r");
    if (fd_in == 0) begin
      $fatal(1, "no case file %s", path);
    end
    void'($fscanf(
        fd_in,
        "%d %d %d %d %d %d %d %d %d %d",
        log2n,
        guard,
        syms,
        threshold,
        first_idx,
        num_samples,
        num_ticks,
        num_expect,
        cut_idx,
        cut_kind
    ));
    sample_re  = new[num_samples];
    sample_im  = new[num_samples];
    tick_start = new[num_ticks];
    tick_slot  = new[num_ticks];
    tick_seq   = new[num_ticks];
    exp_fine   = new[num_expect];
    exp_frac   = new[num_expect];
    exp_metric = new[num_expect];
    exp_lost   = new[num_expect];
    exp_bound  = new[num_expect];
    for (int i = 0; i < num_samples; i++) begin
      void'($fscanf(fd_in, "%d %d", sample_re[i], sample_im[i]));
    end
    for (int i = 0; i < num_ticks; i++) begin
      void'($fscanf(fd_in, "%d %d %d", tick_start[i], tick_slot[i], tick_seq[i]));
    end
    exp_losses = 0;
    for (int i = 0; i < num_expect; i++) begin
      void'($fscanf(
          fd_in,
          "%d %d %d %d %d",
          exp_fine[i],
          exp_frac[i],
          exp_metric[i],
          exp_lost[i],
          exp_bound[i]
      ));
      exp_losses += exp_lost[i];
    end
    $fclose(fd_in);
    $display("case %s: N %0d guard %0d, %0d samples, %0d ticks, %0d windows", path, 1 << log2n,
             guard, num_samples, num_ticks, num_expect);

    // reset between cases, and a sample in the first clock after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen = 0;
    lost_seen = 0;
    loss_syms = 8'(syms);
    loss_threshold = MetricW'(threshold);

    next_tick = 0;
    for (int i = 0; i < num_samples; i++) begin
      td_valid <= 1'b1;
      td.idx <= SidxW'(first_idx + i);
      td.re <= TdW'(sample_re[i]);
      td.im <= TdW'(sample_im[i]);
      @(negedge clk);
      td_valid <= 1'b0;
      @(negedge clk);
      if (next_tick < num_ticks && tick_start[next_tick] == first_idx + i) begin
        tick_valid <= 1'b1;
        tick <= '0;
        tick.start <= SidxW'(tick_start[next_tick]);
        tick.desc.slot <= zb_slot_e'(tick_slot[next_tick]);
        tick.desc.fft_size <= zb_fft_size_e'(log2n - 10);
        tick.desc.guard <= zb_guard_e'(guard);
        tick.desc.seq <= SeqW'(tick_seq[next_tick]);
        tick.desc.deliver <= 1'b1;
        next_tick++;
      end
      @(negedge clk);
      tick_valid <= 1'b0;

      // reset or abort between two samples, the next sample in the first
      // clock after it
      if (first_idx + i == cut_idx && cut_kind == 1) begin
        rst_n = 1'b0;
        @(negedge clk);
        checks++;
        if (stat != '0) begin
          fail("status not cleared by reset");
        end
        rst_n = 1'b1;
        @(negedge clk);
      end else if (first_idx + i == cut_idx && cut_kind == 2) begin
        abort <= 1'b1;
        @(negedge clk);
        abort <= 1'b0;
        @(negedge clk);
      end else begin
        repeat (2) @(negedge clk);
      end
    end
    repeat (300) @(negedge clk);

    checks++;
    if (seen != num_expect) begin
      fail($sformatf("%0d windows published, model %0d", seen, num_expect));
    end
    checks++;
    if (lost_seen != exp_losses) begin
      fail($sformatf("%0d losses, model %0d", lost_seen, exp_losses));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string dir;
    string name;
    int fd_list;

    if (!$value$plusargs("vec=%s", dir)) begin
      dir = "build/window/track_vec";
    end
    errors = 0;
    checks = 0;
    seen = 0;
    num_expect = 0;
    td_valid = 1'b0;
    td = '0;
    start = 1'b0;
    abort = 1'b0;
    p1 = '0;
    tick_valid = 1'b0;
    tick = '0;
    loss_syms = '0;
    loss_threshold = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);

    fd_list = $fopen({dir, "/gt_cases.txt"}, "r");
    if (fd_list == 0) begin
      $fatal(1, "no case list in %s", dir);
    end
    while ($fscanf(
        fd_list, "%s", name
    ) == 1) begin
      run_case({dir, "/gt_", name, ".txt"});
    end
    $fclose(fd_list);

    $display("tb_guard_track: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_guard_track FAILED");
    end
    $display("tb_guard_track PASSED");
    $finish;
  end

endmodule
