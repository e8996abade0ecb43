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
    output logic        done_o
);

  int unsigned errors;
  int unsigned commands;
  bit          trace;

  initial begin
    done_o   = 1'b0;
    errors   = 0;
    commands = 0;
    trace    = $test$plusargs("host_trace");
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
      end else if (command == "WAITIRQ") begin
        while (!stop_i && irq_i !== 1'b1) @(posedge clk_i);
      end else begin
        fail($sformatf("%s:%0d: unknown command %s", path, line_no, command));
      end
    end

    $fclose(fd);
    done_o = 1'b1;
  endtask

endmodule
