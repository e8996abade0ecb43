// =============================================================================
// zb_host.sv : host script player on the APB requester
// =============================================================================

module zb_host
  import zb_pkg::*;
#(
    parameter int          HostId      = 0,
    parameter int unsigned ErrorsShown = 10
) (
    input  logic        clk_i,
    input  logic        irq_i,
    input  logic        stop_i,     // leave the script at the next command
    input  int unsigned samples_i,  // input samples sent so far
    output logic        stall_o,    // hold the sink not ready
    output logic        done_o
);

  int unsigned errors;
  int unsigned commands;
  bit          trace;
  int          reads_fd;  // reads.txt of RV, open once used

  initial begin
    reads_fd = 0;
    stall_o  = 1'b0;
    done_o   = 1'b0;
    errors   = 0;
    commands = 0;
    trace    = $test$plusargs("host_trace");
  end

  // ===========================================================================
  // Output seen by the host
  // ===========================================================================
  // A host that reads L1 waits for the P2 symbols on the output, so the
  // player follows the accepted beats: the run of P2 symbols delivered from
  // symbol 0 in the current frame, and the input sample count at the first
  // data beat.
  zb_out_user_t            out_user;
  logic         [FrmW-1:0] p2_frame;
  int unsigned             p2_run;
  int unsigned             p2_run_max;
  bit                      data_seen;
  int unsigned             data_sample;

  assign out_user = zb_out_user_t'(zb_tb_top.m_tuser);

  initial begin
    p2_frame    = '0;
    p2_run      = 0;
    p2_run_max  = 0;
    data_seen   = 1'b0;
    data_sample = 0;
  end

  // symbol end awaited by WAITOUT
  bit              out_armed;
  bit              out_hit;
  logic [     2:0] out_slot;
  logic [SymW-1:0] out_sym;

  initial begin
    out_armed = 1'b0;
    out_hit   = 1'b0;
    out_slot  = '0;
    out_sym   = '0;
  end

  always @(posedge clk_i) begin
    if (zb_tb_top.m_tvalid === 1'b1 && zb_tb_top.m_tready === 1'b1 && zb_tb_top.m_tlast === 1'b1 &&
        !out_user.aborted && out_armed && out_user.slot == out_slot && out_user.sym_idx == out_sym)
      out_hit = 1'b1;
  end

  always @(posedge clk_i) begin
    if (zb_tb_top.m_tvalid === 1'b1 && zb_tb_top.m_tready === 1'b1 && !out_user.aborted) begin
      if (out_user.slot == SLOT_DATA && !data_seen) begin
        data_seen   = 1'b1;
        data_sample = samples_i;
      end

      if (out_user.slot == SLOT_P2 && zb_tb_top.m_tlast === 1'b1) begin
        if (out_user.frame_idx != p2_frame) begin
          p2_frame = out_user.frame_idx;
          p2_run   = 0;
        end
        if (out_user.sym_idx == SymW'(p2_run)) p2_run++;
        if (p2_run > p2_run_max) p2_run_max = p2_run;
      end
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] host: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Script
  // ===========================================================================
  task automatic run(input string path);
    int                 fd;
    int                 line_no;
    int                 fields;
    string              line;
    string              command;
    logic        [31:0] addr;
    logic        [31:0] data;
    logic        [31:0] mask;
    int unsigned        count;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      done_o = 1'b1;
      return;
    end

    line_no = 0;
    while (!stop_i) begin
      if ($fgets(line, fd) == 0) break;
      line_no++;
      command = "";
      fields  = $sscanf(line, "%s", command);
      if (fields != 1 || command.len() == 0 || command.substr(0, 0) == "#") continue;
      commands++;
      if (line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (trace) $display("[%0t] host: %s", $time, line);

      // APB accesses
      if (command == "W" || command == "WE") begin
        fields = $sscanf(line, "%s %h %h", command, addr, data);
        if (fields != 3 || addr >= (1 << ApbAddrW)) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        zb_tb_top.u_apb.lock(HostId);
        if (command == "W") zb_tb_top.u_apb.write(addr[ApbAddrW-1:0], data);
        else zb_tb_top.u_apb.write_error(addr[ApbAddrW-1:0], data);
        zb_tb_top.u_apb.unlock(HostId);
      end else if (command == "R") begin
        fields = $sscanf(line, "%s %h %h %h", command, addr, data, mask);
        if (fields != 4 || addr >= (1 << ApbAddrW)) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        zb_tb_top.u_apb.lock(HostId);
        zb_tb_top.u_apb.read(addr[ApbAddrW-1:0], data, mask);
        zb_tb_top.u_apb.unlock(HostId);

        // waits
      end else if (command == "WAITCLK") begin
        if ($sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        repeat (count) @(posedge clk_i);
      end else if (command == "WAITSMP") begin
        if ($sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        while (!stop_i && samples_i < count) @(posedge clk_i);
      end else if (command == "STALL") begin
        if ($sscanf(line, "%s %d", command, count) != 2) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        $display("[%0t] host: sink stalled for %0d clocks at input sample %0d", $time, count,
                 samples_i);
        stall_o = 1'b1;
        repeat (count) @(posedge clk_i);
        stall_o = 1'b0;
      end else if (command == "WAITIRQ") begin
        while (!stop_i && irq_i !== 1'b1) @(posedge clk_i);

        // output
      end else if (command == "WAITP2") begin
        if ($sscanf(line, "%s %d", command, count) != 2 || count == 0) begin
          fail($sformatf("%s:%0d: unparsed line", path, line_no));
          continue;
        end
        while (!stop_i && p2_run_max < count) @(posedge clk_i);
        if (p2_run_max >= count)
          $display(
              "[%0t] host: P2 symbols 0 to %0d of frame %0d delivered at input sample %0d",
              $time,
              count - 1,
              p2_frame,
              samples_i
          );
      end else if (command == "WAITDATA") begin
        wait_data(path, line_no, line);
      end else if (command == "WAITOUT") begin
        wait_out(path, line_no, line);
      end else if (command == "RV") begin
        read_log(path, line_no, line);
      end else if (command == "IRQ") begin
        irq_level(path, line_no, line);
      end else if (command == "RLOG") begin
        read_print(path, line_no, line);
      end else if (command == "P2CLEAR") begin
        p2_run     = 0;
        p2_run_max = 0;
      end else begin
        fail($sformatf("%s:%0d: unknown command %s", path, line_no, command));
      end
    end

    $fclose(fd);
    if (reads_fd != 0) $fclose(reads_fd);
    reads_fd = 0;
    done_o   = 1'b1;
  endtask

  // ===========================================================================
  // Logged reads and interrupt level
  // ===========================================================================
  // RV <addr> reads a register and writes address, value and the input
  // sample count to reads.txt beside the script, for a check after the run.
  task automatic read_log(input string path, input int line_no, input string line);
    string        command;
    string        folder;
    logic  [31:0] addr;
    logic  [31:0] data;

    if ($sscanf(line, "%s %h", command, addr) != 2 || addr >= (1 << ApbAddrW)) begin
      fail($sformatf("%s:%0d: unparsed line", path, line_no));
      return;
    end
    if (reads_fd == 0) begin
      folder = "";
      for (int i = path.len() - 1; i >= 0; i--) begin
        if (path.substr(i, i) == "/") begin
          folder = path.substr(0, i);
          break;
        end
      end
      reads_fd = $fopen({folder, "reads.txt"}, "w");
      if (reads_fd == 0) begin
        fail($sformatf("cannot open %sreads.txt", folder));
        return;
      end
    end
    zb_tb_top.u_apb.lock(HostId);
    zb_tb_top.u_apb.read_value(addr[ApbAddrW-1:0], data);
    zb_tb_top.u_apb.unlock(HostId);
    $fwrite(reads_fd, "%05h %08h %0d\n", addr, data, samples_i);
    $fflush(reads_fd);
  endtask

  // IRQ <level>: irq_o must be at that level now
  task automatic irq_level(input string path, input int line_no, input string line);
    string       command;
    int unsigned level;

    if ($sscanf(line, "%s %d", command, level) != 2 || level > 1) begin
      fail($sformatf("%s:%0d: unparsed line", path, line_no));
      return;
    end
    if (irq_i !== 1'(level))
      fail($sformatf("irq_o is %b at input sample %0d, expected %0d", irq_i, samples_i, level));
  endtask

  // WAITDATA <first P1 sample> <frame samples> <frames allowed>, in input
  // samples. It measures the first data beat against the first P1 and fails
  // when none has come within the allowed frames.
  task automatic wait_data(input string path, input int line_no, input string line);
    string       command;
    int unsigned p1_sample;
    int unsigned frame_samples;
    int unsigned frames;
    int unsigned limit;
    real         delay;

    if ($sscanf(
            line, "%s %d %d %d", command, p1_sample, frame_samples, frames
        ) != 4 || frame_samples == 0) begin
      fail($sformatf("%s:%0d: unparsed line", path, line_no));
      return;
    end

    limit = p1_sample + frames * frame_samples;
    while (!stop_i && !data_seen && samples_i < limit) @(posedge clk_i);
    if (stop_i) return;

    if (!data_seen) begin
      fail($sformatf(
           "no data beat within %0d frames (%0d samples) of the first P1",
           frames,
           frames * frame_samples
           ));
      return;
    end

    delay = real'(int'(data_sample) - int'(p1_sample)) / real'(frame_samples);
    $display(
        "[%0t] host: first data beat at input sample %0d, %0.3f frames after the first P1, limit %0d",
        $time, data_sample, delay, frames);
    if (data_sample > limit)
      fail($sformatf("first data beat %0.3f frames after the first P1, limit %0d", delay, frames));
  endtask

  // WAITOUT <slot> <symbol>: wait for the last beat of the next symbol of
  // that slot type and index, in any frame
  task automatic wait_out(input string path, input int line_no, input string line);
    string       command;
    int unsigned slot;
    int unsigned symbol;

    if ($sscanf(line, "%s %d %d", command, slot, symbol) != 3 || slot > 7) begin
      fail($sformatf("%s:%0d: unparsed line", path, line_no));
      return;
    end

    out_slot  = 3'(slot);
    out_sym   = SymW'(symbol);
    out_hit   = 1'b0;
    out_armed = 1'b1;
    while (!stop_i && !out_hit) @(posedge clk_i);
    out_armed = 1'b0;
    if (out_hit)
      $display(
          "[%0t] host: slot %0d symbol %0d delivered at input sample %0d",
          $time,
          slot,
          symbol,
          samples_i
      );
  endtask

  // RLOG <addr> <label>: read a register and print its value with the label
  // and the input sample count, for checks made after the run
  task automatic read_print(input string path, input int line_no, input string line);
    string        command;
    string        label;
    logic  [31:0] addr;
    logic  [31:0] data;

    if ($sscanf(line, "%s %h %s", command, addr, label) != 3 || addr >= (1 << ApbAddrW)) begin
      fail($sformatf("%s:%0d: unparsed line", path, line_no));
      return;
    end

    zb_tb_top.u_apb.lock(HostId);
    zb_tb_top.u_apb.read_value(addr[ApbAddrW-1:0], data);
    zb_tb_top.u_apb.unlock(HostId);
    $display("[%0t] host: RLOG %s %05x %08x at input sample %0d", $time, label, addr, data,
             samples_i);
  endtask

endmodule
