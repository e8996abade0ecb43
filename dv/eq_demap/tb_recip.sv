// =============================================================================
// tb_recip.sv : reciprocal accuracy testbench
// =============================================================================

module tb_recip;

  localparam int HalfPeriod = 5;
  localparam int Random = 200_000;
  localparam real Bound = 1.0 / 131072.0;  // 2^-17 relative

  logic          clk;
  logic          rst_n;
  logic          in_valid;
  logic   [31:0] in_value;
  logic          out_valid;
  logic   [17:0] out_mant;
  logic   [ 4:0] out_exp;

  longint        sent      [$];
  int            checked;
  int            failed;
  real           worst;

  zb_recip u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_value_i (in_value),
      .out_valid_o(out_valid),
      .out_mant_o (out_mant),
      .out_exp_o  (out_exp)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // ===========================================================================
  // Checker
  // ===========================================================================
  initial begin
    longint value;
    real    result;
    real    error;
    forever begin
      @(negedge clk);
      if (rst_n && out_valid) begin
        value  = sent.pop_front();
        result = real'(out_mant) / 262144.0 / real'(64'd1 << out_exp);
        // a zero input is taken as one
        error  = (value == 0) ? result - 1.0 : result * real'(value) - 1.0;
        error  = (error < 0.0) ? -error : error;
        worst  = (error > worst) ? error : worst;
        checked++;
        if (error > Bound) begin
          failed++;
          if (failed < 10) begin
            $display("FAIL recip of %0d: %0d * 2^-18 * 2^-%0d, error %g", value, out_mant, out_exp,
                     error);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic send(input longint value);
    @(negedge clk);
    in_valid = 1'b1;
    in_value = value[31:0];
    sent.push_back(value);
  endtask

  initial begin
    checked = 0;
    failed = 0;
    worst = 0.0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_value = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // edges of every octave and of the seed table
    send(0);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      send(64'd1 << bit_index);
      send((64'd1 << bit_index) + 1);
      send((64'd2 << bit_index) - 1);
    end
    for (int index = 0; index < 256; index++) begin
      send(64'h8000_0000 + (64'(index) << 23));
      send(64'h8000_0000 + (64'(index) << 23) - 1);
    end

    for (int n = 0; n < Random; n++) begin
      send(64'($urandom) >> ($urandom % 32));
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);

    $display("tb_recip: %0d values, %0d outside 2^-17, worst relative error %g", checked, failed,
             worst);
    if (failed != 0 || checked != Random + 1 + 96 + 512) begin
      $display("tb_recip: FAIL");
      $fatal(1);
    end
    $display("tb_recip: PASS");
    $finish;
  end

endmodule
