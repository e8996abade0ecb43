// =============================================================================
// zb_sink_bfm.sv : deinterleaver model with random backpressure
// =============================================================================

module zb_sink_bfm
  import zb_pkg::*;
#(
    parameter int unsigned ErrorsShown = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                stall_i,   // hold tready low
    input  logic                tvalid_i,
    output logic                tready_o,
    input  logic [  2*LlrW-1:0] tdata_i,
    input  logic [OutUserW-1:0] tuser_i,
    input  logic                tlast_i
);

  // ===========================================================================
  // State
  // ===========================================================================
  int unsigned                errors;
  int unsigned                beats;
  int unsigned                ready_pct;
  logic        [        31:0] rng_q;
  int                         out_fd;
  bit                         held_q;
  logic        [  2*LlrW-1:0] held_data_q;
  logic        [OutUserW-1:0] held_user_q;
  logic                       held_last_q;

  initial begin
    tready_o  = 1'b0;
    errors    = 0;
    beats     = 0;
    ready_pct = 100;
    rng_q     = 32'h1;
    out_fd    = 0;
    held_q    = 1'b0;
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] sink: %s", $time, msg);
  endfunction

  task automatic configure(input int unsigned percent, input int unsigned seed,
                           input string out_path);
    ready_pct = percent;
    rng_q = (seed == 0) ? 32'h2545f491 : 32'(seed);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) fail($sformatf("cannot open %s", out_path));
  endtask

  function automatic void close();
    if (out_fd != 0) $fclose(out_fd);
    out_fd = 0;
  endfunction

  // xorshift32, so a seed gives the same ready pattern on every simulator
  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  // ===========================================================================
  // Accept, record and check the hold rule
  // ===========================================================================
  always @(posedge clk_i) begin
    logic [31:0] rng;

    if (rst_ni && held_q) begin
      if (tvalid_i !== 1'b1) fail("presented beat withdrawn before it was accepted");
      else if (tdata_i !== held_data_q || tuser_i !== held_user_q || tlast_i !== held_last_q)
        fail("presented beat changed before it was accepted");
    end

    if (rst_ni && tvalid_i === 1'b1 && tready_o) begin
      beats++;
      if (out_fd != 0) $fwrite(out_fd, "%08h %016h %0d\n", tdata_i, tuser_i, tlast_i);
    end

    held_q      <= rst_ni && tvalid_i === 1'b1 && !tready_o;
    held_data_q <= tdata_i;
    held_user_q <= tuser_i;
    held_last_q <= tlast_i;

    rng = next_random(rng_q);
    rng_q    <= rng;
    tready_o <= !stall_i && (rng % 100) < ready_pct;
  end

endmodule
