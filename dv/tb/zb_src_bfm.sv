// =============================================================================
// zb_src_bfm.sv : down-converter model playing input samples
// =============================================================================

module zb_src_bfm
  import zb_pkg::*;
#(
    parameter int unsigned ErrorsShown = 10
) (
    input  logic                    clk_i,
    input  logic                    pause_i,   // present no new sample
    input  logic                    hold_i,    // tready may be low, so wait for it
    output logic                    tvalid_o,
    input  logic                    tready_i,
    output logic        [2*InW-1:0] tdata_o,
    output logic                    done_o,
    output int unsigned             count_o
);

  // ===========================================================================
  // State
  // ===========================================================================
  int unsigned errors;
  int unsigned lost;
  int unsigned waited;  // samples that waited for tready inside a reset window
  bit          busy;  // a sample is presented

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    done_o   = 1'b0;
    count_o  = 0;
    errors   = 0;
    lost     = 0;
    waited   = 0;
    busy     = 1'b0;
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] src: %s", $time, msg);
  endfunction

  // ===========================================================================
  // One sample
  // ===========================================================================
  // The front end cannot be held, so a strobe that meets tready low outside a
  // reset window is a lost sample. Inside the window the sample stays
  // presented until it is accepted, as AXI4-Stream requires.
  task automatic send(input logic [2*InW-1:0] sample);
    bit stalled;
    busy = 1'b1;
    stalled = 1'b0;
    @(negedge clk_i);
    tdata_o  = sample;
    tvalid_o = 1'b1;
    forever begin
      @(posedge clk_i);
      if (tready_i === 1'b1) begin
        count_o++;
        break;
      end
      if (!hold_i) begin
        lost++;
        fail($sformatf("sample %0d lost: tready %b outside reset", count_o + lost, tready_i));
        break;
      end
      stalled = 1'b1;
    end
    if (stalled) waited++;
    busy = 1'b0;
    @(negedge clk_i);
    if (!busy) tvalid_o = 1'b0;
  endtask

  // ===========================================================================
  // Playback
  // ===========================================================================
  // strobe gaps, xorshift32 as in the sink
  function automatic logic [31:0] next_gap_random(input logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  task automatic play(input string path, input int unsigned spacing, input int unsigned spacing_max,
                      input int unsigned seed);
    int                 fd;
    int unsigned        gap;
    logic        [31:0] rng;
    int                 line_no;
    string              line;
    logic  [ 2*InW-1:0] sample;
    logic  [2*InW+31:0] value;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      done_o = 1'b1;
      return;
    end

    // The sink draws from the same seed, so the gap generator starts from a
    // scrambled state to keep the two patterns apart.
    rng     = 32'(seed) ^ 32'h9e3779b9;
    if (rng == 0) rng = 32'h2545f491;
    line_no = 0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_no++;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h", value) != 1 || value[2*InW+31:2*InW] != 0) begin
        fail($sformatf("%s:%0d: unparsed line", path, line_no));
        continue;
      end
      sample = value[2*InW-1:0];
      while (pause_i) @(posedge clk_i);
      send(sample);
      gap = spacing;
      if (spacing_max > spacing) begin
        rng = next_gap_random(rng);
        gap = spacing + rng % (spacing_max - spacing + 1);
      end
      repeat (gap - 1) @(posedge clk_i);
    end
    $fclose(fd);
    done_o = 1'b1;
  endtask

endmodule
