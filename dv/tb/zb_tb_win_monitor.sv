// =============================================================================
// zb_tb_win_monitor.sv : log of slot ticks and window commands
// =============================================================================

module zb_tb_win_monitor
  import zb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        s_tvalid_i,
    input logic        s_tready_i,
    input logic        tick_valid_i,
    input zb_tick_t    tick_i,
    input logic        win_valid_i,
    input zb_win_cmd_t win_i
);

  // ===========================================================================
  // State
  // ===========================================================================
  int              fd;
  longint unsigned cycle;
  longint unsigned strobes;
  longint unsigned strobe_cycle;  // clock of the newest accepted input sample
  int unsigned     ticks;
  int unsigned     windows;

  initial begin
    fd           = 0;
    cycle        = 0;
    strobes      = 0;
    strobe_cycle = 0;
    ticks        = 0;
    windows      = 0;
  end

  task automatic open(input string path);
    fd = $fopen(path, "w");
  endtask

  function automatic void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  // ===========================================================================
  // Log lines
  // ===========================================================================
  // Each line carries the clock, the input samples accepted since the hard
  // reset and the clock of the newest one, so the checker can find the input
  // sample behind a TD index from the documented pipeline latency.
  function automatic string desc_text(input zb_sym_desc_t desc);
    return $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", desc.slot, desc.frame_idx, desc.sym_idx,
                     desc.fft_size, desc.guard, desc.deliver, desc.seq, desc.last);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (fd != 0 && tick_valid_i === 1'b1) begin
        ticks++;
        $fwrite(fd, "T %0d %0d %0d %0d 0 %s\n", cycle, strobes, strobe_cycle, tick_i.start,
                desc_text(tick_i.desc));
      end
      if (fd != 0 && win_valid_i === 1'b1) begin
        windows++;
        $fwrite(fd, "W %0d %0d %0d %0d %0d %s\n", cycle, strobes, strobe_cycle, win_i.start,
                int'(win_i.move), desc_text(win_i.desc));
      end
      if (s_tvalid_i === 1'b1 && s_tready_i === 1'b1) begin
        strobes++;
        strobe_cycle = cycle;
      end
    end
    cycle++;
  end

endmodule
