// =============================================================================
// zb_tb_top.sv : top-level testbench of zb_ofdm_top
// =============================================================================

`include "zb_ofdm_regs.svh"

module zb_tb_top;
  import zb_pkg::*;

  timeunit 1ns; timeprecision 100fs;

  localparam realtime ClkHalf = 7.8125;  // 64 MHz
  localparam int unsigned PorCycles = 10;
  localparam int unsigned SourceDelay = 16;  // clocks from reset release to the first sample

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk;
  logic por_n;
  logic rst_n;
  logic hard_reset;

  // rst_ni starts high and falls before the first clock edge, so every
  // asynchronous reset sees a falling edge even from a random initial state
  initial begin
    clk   = 1'b0;
    por_n = 1'b1;
    #1;
    por_n = 1'b0;
  end

  always #(ClkHalf) clk = ~clk;

  assign rst_n = por_n && !hard_reset;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic                       s_tvalid;
  logic                       s_tready;
  logic        [   2*InW-1:0] s_tdata;
  logic                       m_tvalid;
  logic                       m_tready;
  logic        [  2*LlrW-1:0] m_tdata;
  logic        [OutUserW-1:0] m_tuser;
  logic                       m_tlast;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [ApbAddrW-1:0] paddr;
  logic        [ApbDataW-1:0] pwdata;
  logic        [         3:0] pstrb;
  logic        [         2:0] pprot;
  logic                       pready;
  logic        [ApbDataW-1:0] prdata;
  logic                       pslverr;
  logic                       irq;

  logic                       src_done;
  int unsigned                src_count;
  logic                       src_hold;
  logic                       src_pause;
  logic                       sink_stall;
  logic                       host_stop;
  logic                       host_stall;
  logic                       host_done;
  logic                       reset_done;
  logic                       reset_hold;
  logic                       stall_ok;

  // ===========================================================================
  // Soft reset seen on the bus
  // ===========================================================================
  // A completed write of CTRL.SOFT_RST opens a window in which s_axis may hold
  // tready low. The window closes SoftRelease cycles after the bit is cleared,
  // so a datapath reset that releases a few cycles late is not a lost sample.
  localparam int unsigned SoftRelease = 8;
  localparam logic [ApbAddrW-1:0] AddrCtrl = ApbAddrW'(`ZB_REG_CTRL);
  localparam logic [ApbDataW-1:0] CtrlSoftReset = `ZB_CTRL_SOFT_RST;

  logic        soft_reset_q;
  int unsigned soft_release_q;
  logic        soft_reset_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q   <= 1'b0;
      soft_release_q <= 0;
    end else begin
      if (psel && penable && pready && pwrite && !pslverr && paddr == AddrCtrl)
        soft_reset_q <= (pwdata & CtrlSoftReset) != 0;
      if (soft_reset_q) soft_release_q <= SoftRelease;
      else if (soft_release_q != 0) soft_release_q <= soft_release_q - 1;
    end
  end

  assign soft_reset_window = soft_reset_q || soft_release_q != 0;

  // A soft reset may close the open symbol with one aborted beat, and the
  // order checks start over once it is released. A hard reset also restarts
  // them.
  logic soft_reset_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_seen_q <= 1'b0;
      u_scb.restart();
    end else begin
      soft_reset_seen_q <= soft_reset_q;
      if (soft_reset_q && !soft_reset_seen_q) u_scb.allow_abort();
      if (!soft_reset_q && soft_reset_seen_q) u_scb.restart();
    end
  end

  assign src_hold = !rst_n || reset_hold || soft_reset_window;
  assign stall_ok = src_hold;

  // ===========================================================================
  // Design
  // ===========================================================================
  zb_ofdm_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tlast_o (m_tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Models
  // ===========================================================================
  zb_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  zb_src_bfm u_src (
      .clk_i   (clk),
      .pause_i (src_pause),
      .hold_i  (src_hold),
      .tvalid_o(s_tvalid),
      .tready_i(s_tready),
      .tdata_o (s_tdata),
      .done_o  (src_done),
      .count_o (src_count)
  );

  zb_sink_bfm u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stall_i (sink_stall || host_stall),
      .tvalid_i(m_tvalid),
      .tready_o(m_tready),
      .tdata_i (m_tdata),
      .tuser_i (m_tuser),
      .tlast_i (m_tlast)
  );

  zb_host u_host (
      .clk_i    (clk),
      .irq_i    (irq),
      .stop_i   (host_stop),
      .samples_i(src_count),
      .stall_o  (host_stall),
      .done_o   (host_done)
  );

  zb_tb_scoreboard u_scb (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(m_tvalid),
      .tready_i(m_tready),
      .tdata_i (m_tdata),
      .tuser_i (m_tuser),
      .tlast_i (m_tlast)
  );

  zb_tb_reset u_reset (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_tready_i  (s_tready),
      .m_tvalid_i  (m_tvalid),
      .m_tready_i  (m_tready),
      .m_tdata_i   (m_tdata),
      .m_tuser_i   (m_tuser),
      .m_tlast_i   (m_tlast),
      .hard_reset_o(hard_reset),
      .src_hold_o  (reset_hold),
      .src_pause_o (src_pause),
      .sink_stall_o(sink_stall),
      .host_stop_o (host_stop),
      .done_o      (reset_done)
  );

  zb_tb_win_monitor u_win_mon (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_tvalid_i  (s_tvalid),
      .s_tready_i  (s_tready),
      .tick_valid_i(u_dut.tick_valid),
      .tick_i      (u_dut.tick),
      .win_valid_i (u_dut.win_valid),
      .win_i       (u_dut.win)
  );

  zb_tb_coverage u_coverage ();

  zb_tb_apb_test u_apb_test (
      .clk_i(clk),
      .irq_i(irq)
  );

  zb_tb_protocol u_protocol (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stall_ok_i(stall_ok),
      .s_tvalid_i(s_tvalid),
      .s_tready_i(s_tready),
      .s_tdata_i (s_tdata),
      .m_tvalid_i(m_tvalid),
      .m_tready_i(m_tready),
      .m_tdata_i (m_tdata),
      .m_tuser_i (m_tuser),
      .m_tlast_i (m_tlast),
      .psel_i    (psel),
      .penable_i (penable),
      .pwrite_i  (pwrite),
      .paddr_i   (paddr),
      .pwdata_i  (pwdata),
      .pstrb_i   (pstrb),
      .pprot_i   (pprot),
      .pready_i  (pready),
      .prdata_i  (prdata),
      .pslverr_i (pslverr),
      .irq_i     (irq)
  );

  // ===========================================================================
  // Case configuration
  // ===========================================================================
  string           case_dir;
  string           case_name;
  string           out_path;
  string           test;
  string           mode;
  int unsigned     spacing;
  int unsigned     spacing_max;
  int unsigned     ready_pct;
  int unsigned     seed;
  longint unsigned max_cycles;
  int unsigned     tail_cycles;
  int unsigned     open_end;
  int unsigned     reset_beats;
  int unsigned     reset_quiet;
  int unsigned     cfg_errors;
  longint unsigned cycles;
  bit              finished;

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  function automatic string trim(input string text);
    int first;
    int last;
    first = 0;
    last  = text.len() - 1;
    while (first <= last && is_space(text[first])) first++;
    while (last >= first && is_space(text[last])) last--;
    return (first > last) ? "" : text.substr(first, last);
  endfunction

  function automatic void cfg_fail(input string msg);
    cfg_errors++;
    $display("[%0t] config: %s", $time, msg);
  endfunction

  function automatic bit is_number(input string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 1'b0;
    return 1'b1;
  endfunction

  task automatic read_cfg(input string path);
    int    fd;
    int    line_no;
    int    equals;
    string line;
    string key;
    string value;
    bit    [7:0] seen;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      cfg_fail($sformatf("cannot open %s", path));
      return;
    end

    seen    = '0;
    line_no = 0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_no++;
      line = trim(line);
      if (line.len() == 0 || line[0] == "#") continue;
      equals = -1;
      for (int i = line.len() - 1; i > 0; i--) begin
        if (line[i] == "=") equals = i;
      end
      if (equals <= 0 || equals == line.len() - 1) begin
        cfg_fail($sformatf("%s:%0d: unparsed line", path, line_no));
        continue;
      end
      key   = trim(line.substr(0, equals - 1));
      value = trim(line.substr(equals + 1, line.len() - 1));

      if (key == "mode") begin
        mode    = value;
        seen[4] = 1'b1;
        if (mode != "bittrue" && mode != "metric")
          cfg_fail($sformatf("%s:%0d: mode %s unknown", path, line_no, mode));
      end else if (!is_number(value)) begin
        cfg_fail($sformatf("%s:%0d: %s is not a number", path, line_no, value));
      end else if (key == "spacing") begin
        spacing = value.atoi();
        seen[0] = 1'b1;
      end else if (key == "spacing_max") begin
        spacing_max = value.atoi();
        seen[7]     = 1'b1;
      end else if (key == "ready_pct") begin
        ready_pct = value.atoi();
        seen[1]   = 1'b1;
      end else if (key == "seed") begin
        seed    = value.atoi();
        seen[2] = 1'b1;
      end else if (key == "max_cycles") begin
        void'($sscanf(value, "%d", max_cycles));
        seen[3] = 1'b1;
      end else if (key == "tail_cycles") begin
        void'($sscanf(value, "%d", tail_cycles));
        seen[5] = 1'b1;
      end else if (key == "open_end") begin
        open_end = value.atoi();
        seen[6]  = 1'b1;
      end else begin
        cfg_fail($sformatf("%s:%0d: key %s unknown", path, line_no, key));
      end
    end
    $fclose(fd);

    if (seen != '1) cfg_fail($sformatf("%s: missing keys (found mask %08b)", path, seen));
    if (open_end > 1) cfg_fail($sformatf("open_end %0d is not 0 or 1", open_end));
    if (spacing < 5) cfg_fail($sformatf("spacing %0d below 5", spacing));
    if (spacing_max < spacing)
      cfg_fail($sformatf("spacing_max %0d below spacing %0d", spacing_max, spacing));
    if (ready_pct > 100) cfg_fail($sformatf("ready_pct %0d above 100", ready_pct));
    if (max_cycles == 0) cfg_fail("max_cycles is zero");
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================
  function automatic void finish_test(input string reason);
    int unsigned total;
    string       why;

    finished = 1'b1;
    u_sink.close();
    if (symbols_fd != 0) $fclose(symbols_fd);
    symbols_fd = 0;
    u_win_mon.close();
    u_scb.final_check();

    total = cfg_errors + u_apb.errors + u_src.errors + u_sink.errors + u_host.errors +
        u_scb.errors + u_reset.errors + u_apb_test.errors + u_protocol.errors;

    $display("--------------------------------------------------------------------------");
    $display("case             %s", case_name);
    $display("test             %s", test);
    $display("cycles           %0d", cycles);
    $display("samples          %0d sent, %0d lost", u_src.count_o, u_src.lost);
    $display("host commands    %0d", u_host.commands);
    $display("beats            %0d (%0d cells, %0d symbols, %0d closing, %0d aborted)",
             u_scb.beats, u_scb.cells, u_scb.symbols, u_scb.closing_beats, u_scb.aborted_beats);
    $display("erased cells     %0d%s", u_scb.erased_cells,
             u_scb.left_open ? ", last symbol left open" : "");
    $display("expect mismatch  %0d", u_scb.mismatches);
    $display("errors           config %0d, apb %0d, src %0d, sink %0d, host %0d", cfg_errors,
             u_apb.errors, u_src.errors, u_sink.errors, u_host.errors);
    $display("                 scoreboard %0d, reset %0d, apb test %0d, protocol %0d",
             u_scb.errors, u_reset.errors, u_apb_test.errors, u_protocol.errors);
    $display("--------------------------------------------------------------------------");

    why = reason;
    if (why == "" && total != 0) why = $sformatf("%0d errors", total);
    if (why == "") begin
      $display("TB RESULT: PASS %s", case_name);
      $finish;
    end else begin
      $display("TB RESULT: FAIL %s (%s)", case_name, why);
      $fatal(1, "test failed");
    end
  endfunction

  // cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!finished && max_cycles != 0 && cycles + 1 >= max_cycles)
      finish_test($sformatf("watchdog: %0d cycles", max_cycles));
  end

  // symbol ends, for latency checks
  int symbols_fd = 0;

  always @(posedge clk) begin
    zb_out_user_t user;
    user = zb_out_user_t'(m_tuser);
    if (symbols_fd != 0 && rst_n && m_tvalid === 1'b1 && m_tready && m_tlast === 1'b1)
      $fwrite(symbols_fd, "%0d %0d %0d %0d\n", cycles, src_count, user.frame_idx, user.sym_idx);
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int slash;

    $timeformat(-9, 1, " ns", 0);
    cycles      = 0;
    finished    = 1'b0;
    cfg_errors  = 0;
    spacing     = 0;
    spacing_max = 0;
    ready_pct   = 0;
    seed        = 0;
    max_cycles  = 0;
    tail_cycles = 0;
    open_end    = 0;
    mode        = "";
    test        = "case";
    reset_beats = 100;
    reset_quiet = 20000;

    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      case_dir = "";
      cfg_fail("no +case_dir given");
    end
    slash = -1;
    for (int i = 0; i < case_dir.len(); i++) if (case_dir[i] == "/") slash = i;
    case_name = (slash >= 0 && slash < case_dir.len() - 1) ?
        case_dir.substr(slash + 1, case_dir.len() - 1) : case_dir;
    out_path = {case_dir, "/out.hex"};
    void'($value$plusargs("out=%s", out_path));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("reset_beats=%d", reset_beats));
    void'($value$plusargs("reset_quiet=%d", reset_quiet));
    if (test != "case") case_name = {case_name, "+", test};
    if (test != "case" && test != "hard_reset" && test != "soft_reset" && test != "apb_errors" &&
        test != "reg_map" && test != "bank_commit" && test != "reg_update")
      cfg_fail($sformatf("test %s unknown", test));

    read_cfg({case_dir, "/case.cfg"});
    if (cfg_errors != 0) finish_test("case configuration");

    u_sink.configure(ready_pct, seed, out_path);
    u_scb.allow_open_end(open_end == 1 && test == "case");
    symbols_fd = $fopen({case_dir, "/symbols.txt"}, "w");
    if (test == "case") u_win_mon.open({case_dir, "/windows.txt"});
    if (mode == "bittrue" && test == "case") u_scb.open_expect({case_dir, "/expect.hex"});

    // power-on reset, released on a falling edge
    repeat (PorCycles) @(posedge clk);
    @(negedge clk);
    por_n = 1'b1;
    @(posedge clk);

    // The register tests run alone. Every other test plays the case, and a reset
    // test interrupts it.
    if (test == "apb_errors") begin
      u_apb_test.run();
    end else if (test == "reg_map") begin
      u_apb_test.run_map();
    end else if (test == "bank_commit") begin
      u_apb_test.run_commit();
    end else if (test == "reg_update") begin
      u_apb_test.run_update();
    end else begin
      fork
        u_host.run({case_dir, "/host.txt"});
        begin
          repeat (SourceDelay) @(posedge clk);
          u_src.play({case_dir, "/input.hex"}, spacing, spacing_max, seed);
        end
        if (test == "hard_reset") u_reset.run_hard(reset_beats, reset_quiet);
        else if (test == "soft_reset") u_reset.run_soft(reset_beats, reset_quiet);
      join_none
      if (test == "case") wait (src_done && host_done);
      else wait (reset_done);
    end
    repeat (tail_cycles) @(posedge clk);
    finish_test("");
  end

endmodule
