// =============================================================================
// zb_fft_parts_tb.sv : sweep and limits of the shared FFT modules
// =============================================================================

module zb_fft_parts_tb;

  import zb_fft_pkg::*;

  localparam int Log2N = 10;
  localparam int ClkHalf = 5;

  logic                     clk_i;
  logic                     rst_ni;
  logic        [ Log2N-1:0] tw_idx;
  logic signed [   TwW-1:0] tw_re;
  logic signed [   TwW-1:0] tw_im;
  logic                     addr_valid;
  logic        [ PassW-1:0] pass;
  logic        [ Log2N-3:0] bfly;
  logic                     out_valid;
  logic        [ Log2N-1:0] idx            [4];
  logic        [ Log2N-1:0] out_tw_idx     [3];
  logic                     radix2;

  logic                     bfly_in_valid;
  logic                     bfly_radix2;
  logic        [ShiftW-1:0] bfly_shift;
  logic signed [  SmpW-1:0] x_re           [4];
  logic signed [  SmpW-1:0] x_im           [4];
  logic signed [   TwW-1:0] w_re           [3];
  logic signed [   TwW-1:0] w_im           [3];
  logic                     bfly_out_valid;
  logic signed [  SmpW-1:0] y_re           [4];
  logic signed [  SmpW-1:0] y_im           [4];
  logic                     bfly_sat;
  int                       out_fd;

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

  zb_fft_bfly u_bfly (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bfly_in_valid),
      .radix2_i   (bfly_radix2),
      .shift_i    (bfly_shift),
      .x_re_i     (x_re),
      .x_im_i     (x_im),
      .tw_re_i    (w_re),
      .tw_im_i    (w_im),
      .out_valid_o(bfly_out_valid),
      .y_re_o     (y_re),
      .y_im_o     (y_im),
      .sat_o      (bfly_sat)
  );

  // butterfly results in issue order
  always @(posedge clk_i) begin
    if (bfly_out_valid) begin
      $fwrite(out_fd, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", y_re[0], y_im[0], y_re[1],
              y_im[1], y_re[2], y_im[2], y_re[3], y_im[3], bfly_sat);
    end else if (bfly_sat) begin
      $fatal(1, "butterfly saturation without output valid");
    end
  end

  task automatic tick();
    @(posedge clk_i);
    #1;
  endtask

  // one butterfly per clock, inputs logged as issued
  task automatic butterfly(input logic radix2_mode, input int shift, input int xr[4],
                           input int xi[4], input int wr[3], input int wi[3]);
    bfly_in_valid = 1'b1;
    bfly_radix2 = radix2_mode;
    bfly_shift = ShiftW'(shift);
    for (int m = 0; m < 4; m++) begin
      x_re[m] = SmpW'(xr[m]);
      x_im[m] = SmpW'(xi[m]);
    end
    for (int k = 0; k < 3; k++) begin
      w_re[k] = TwW'(wr[k]);
      w_im[k] = TwW'(wi[k]);
    end
    $fwrite(out_fd, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            radix2_mode, shift, x_re[0], x_im[0], x_re[1], x_im[1], x_re[2], x_im[2], x_re[3],
            x_im[3], w_re[0], w_im[0], w_re[1], w_im[1], w_re[2], w_im[2]);
    tick();
    bfly_in_valid = 1'b0;
  endtask

  initial begin
    string dir;
    int unit_re[3];
    int unit_im[3];
    int random_x_re[4];
    int random_x_im[4];
    int random_w_re[3];
    int random_w_im[3];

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
    bfly_in_valid = 1'b0;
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

    // butterfly results exactly at the sample limits and one step beyond
    unit_re = '{32768, 32768, 32768};
    unit_im = '{0, 0, 0};
    butterfly(1'b0, 0, '{32767, 0, 0, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 0, '{32767, 0, 0, 0}, '{32767, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 0, '{-32768, 0, 0, 0}, '{-32768, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 0, '{32767, 0, 1, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 0, '{-32768, 0, -1, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 1, '{32767, 0, -32767, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b0, 1, '{32767, 0, -32768, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b1, 0, '{16383, -16384, 0, 0}, '{0, 0, 16383, -16384}, unit_re, unit_im);
    butterfly(1'b1, 0, '{16384, -16384, 0, 0}, '{0, 0, 0, 0}, unit_re, unit_im);
    butterfly(1'b1, 1, '{32767, 32767, 0, 0}, '{0, 0, 32767, 32767}, unit_re, unit_im);
    butterfly(1'b1, 1, '{32767, -32768, 0, 0}, '{0, 0, 0, 0}, unit_re, unit_im);

    // random butterflies over the whole input range
    for (int v = 0; v < 512; v++) begin
      for (int m = 0; m < 4; m++) begin
        random_x_re[m] = int'($signed(16'($urandom())));
        random_x_im[m] = int'($signed(16'($urandom())));
      end
      for (int k = 0; k < 3; k++) begin
        random_w_re[k] = int'($urandom_range(65536)) - 32768;
        random_w_im[k] = int'($urandom_range(65536)) - 32768;
      end
      butterfly(1'($urandom()), int'($urandom_range(3)), random_x_re, random_x_im, random_w_re,
                random_w_im);
    end
    repeat (6) tick();

    $fclose(out_fd);
    $display("SUMMARY parts done");
    $finish;
  end

endmodule
