// =============================================================================
// zb_fft_parts_tb.sv : sweep of the shared FFT modules at 1K
// =============================================================================

module zb_fft_parts_tb;

  import zb_fft_pkg::*;

  localparam int Log2N = 10;
  localparam int ClkHalf = 5;

  logic                    clk_i;
  logic                    rst_ni;
  logic        [Log2N-1:0] tw_idx;
  logic signed [  TwW-1:0] tw_re;
  logic signed [  TwW-1:0] tw_im;
  logic                    addr_valid;
  logic        [PassW-1:0] pass;
  logic        [Log2N-3:0] bfly;
  logic                    out_valid;
  logic        [Log2N-1:0] idx        [4];
  logic        [Log2N-1:0] out_tw_idx [3];
  logic                    radix2;

  initial begin
    clk_i = 1'b0;
  end

  always #(ClkHalf) clk_i = ~clk_i;

  zb_fft_twiddle #(
      .Log2Max(Log2N)
  ) u_twiddle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .idx_i  (tw_idx),
      .tw_re_o(tw_re),
      .tw_im_o(tw_im)
  );

  zb_fft_addr #(
      .Log2Max(Log2N)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (addr_valid),
      .log2n_i    (Log2W'(Log2N)),
      .pass_i     (pass),
      .bfly_i     (bfly),
      .out_valid_o(out_valid),
      .idx_o      (idx),
      .tw_idx_o   (out_tw_idx),
      .radix2_o   (radix2)
  );

  task automatic tick();
    @(posedge clk_i);
    #1;
  endtask

  initial begin
    string dir;
    int out_fd;

    if (!$value$plusargs("case=%s", dir)) begin
      $fatal(1, "missing +case=<directory>");
    end
    out_fd = $fopen({dir, "/parts.txt"}, "w");
    if (out_fd == 0) begin
      $fatal(1, "cannot open %s/parts.txt", dir);
    end
    rst_ni = 1'b1;
    addr_valid = 1'b0;
    tw_idx = '0;
    pass = '0;
    bfly = '0;
    #1 rst_ni = 1'b0;
    repeat (2) tick();
    rst_ni = 1'b1;

    // twiddles, two clocks behind the index, so one loop turn behind here
    for (int t = 0; t <= (1 << Log2N); t++) begin
      tw_idx = Log2N'(t);
      tick();
      if (t >= 1) begin
        $fwrite(out_fd, "T %0d %0d %0d\n", t - 1, tw_re, tw_im);
      end
    end

    // indices of every butterfly of every pass, one clock behind
    for (int p = 0; p < (Log2N + 1) / 2; p++) begin
      for (int b = 0; b < (1 << (Log2N - 2)); b++) begin
        addr_valid = 1'b1;
        pass = PassW'(p);
        bfly = (Log2N - 2)'(b);
        tick();
        addr_valid = 1'b0;
        if (!out_valid) begin
          $fatal(1, "address output not valid");
        end
        $fwrite(out_fd, "A %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", p, b, idx[0], idx[1],
                idx[2], idx[3], out_tw_idx[0], out_tw_idx[1], out_tw_idx[2], radix2);
      end
    end
    $fclose(out_fd);
    $display("SUMMARY parts done");
    $finish;
  end

endmodule
