// =============================================================================
// tb_eq_demap.sv : equalizer and demapper unit testbench
// =============================================================================

module tb_eq_demap;

  import zb_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int ResetClocks = 5;
  localparam int IdleClocks = 1000;
  localparam int ChangeClocks = 100;
  localparam longint WatchdogClocks = 2_000_000;

  typedef struct {
    int re;
    int im;
    int h_re;
    int h_im;
    int phase;
    int car;
    int sos;
    int eos;
    int mark;
    int slot;
    int sym;
    int frame;
    int bank;
    int bank_valid;
    int cell_base;
    int gap;
    int reset;
    int h2_re;
    int h2_im;
    int miso;
    int last;
  } line_t;

  logic          clk;
  logic          rst_n;
  zb_cfg_t       cfg;
  logic          cell_valid;
  logic          cell_ready;
  zb_cell_beat_t cell_beat;
  logic          out_valid;
  logic          out_ready;
  zb_out_data_t  out_data;
  zb_out_user_t  out_user;
  logic          out_last;
  logic          err_valid;
  zb_err_t       err;

  line_t         lines               [$];
  string         dir;
  int            out_fd;
  int            ready_pct;
  int            seed;
  int            change_line;
  int            change_value;
  int            accepted;
  longint        clock_count;
  longint        first_accept;
  longint        last_accept;
  longint        first_beat;
  int            idle;
  // slowest symbol, as clocks over cell intervals from its first to last cell
  longint        sym_first;
  int            sym_cells;
  longint        worst_clocks;
  int            worst_intervals;
  // CSI source of the first two symbols after each reset
  bit            first_seen;
  bit            first_measured;
  bit            second_seen;
  bit            marker_taken;
  bit            second_after_marker;
  int            first_key;
  int            second_key;
  int            default_set;
  int            default_clear;
  int            default_errors;

  zb_eq_demap u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .cell_valid_i(cell_valid),
      .cell_ready_o(cell_ready),
      .cell_i      (cell_beat),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data),
      .out_user_o  (out_user),
      .out_last_o  (out_last),
      .err_valid_o (err_valid),
      .err_o       (err)
  );

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WatchdogClocks) begin
      $display("FAIL watchdog after %0d clocks", clock_count);
      $finish;
    end
  end

  // ===========================================================================
  // Case files
  // ===========================================================================
  task automatic read_cfg(input string path);
    int    fd;
    int    code;
    string key;
    int    bank;
    int    index;
    int    value;
    int    start;
    int    cons;
    int    rotated;
    int    fec;
    cfg = '0;
    fd  = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1 || key == "end") begin
        break;
      end
      case (key)
        "seg": begin
          code = $fscanf(fd, "%d %d %d %d %d %d", bank, index, start, cons, rotated, fec);
          cfg.bank[bank].seg[index].start = CellW'(start);
          cfg.bank[bank].seg[index].cons = zb_const_e'(cons);
          cfg.bank[bank].seg[index].rotated = rotated[0];
          cfg.bank[bank].seg[index].fec_cells = 16'(fec);
        end
        "n_seg": begin
          code = $fscanf(fd, "%d %d", bank, value);
          cfg.bank[bank].n_seg = 5'(value);
        end
        "min_rate", "min_agree", "min_faded", "channel_noise": begin
          code = $fscanf(fd, "%s", key);
        end
        "noise_change": begin
          code = $fscanf(fd, "%d %d", change_line, change_value);
        end
        "default_sym": begin
          code = $fscanf(fd, "%d %d", bank, value);
        end
        default: begin
          code = $fscanf(fd, "%d", value);
          case (key)
            "hold_noise":  cfg.hold_noise = value[0];
            "noise_var":   cfg.noise_var = PowW'(value);
            "cell_form":   cfg.cell_form = value[0];
            "l1pre_cells": cfg.l1pre_cells = 16'(value);
            "ready_pct":   ready_pct = value;
            "seed":        seed = value;
            default:       $fatal(1, "unknown key %s", key);
          endcase
        end
      endcase
    end
    $fclose(fd);
  endtask

  task automatic read_cells(input string path);
    int    fd;
    int    code;
    line_t line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    forever begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          line.re,
          line.im,
          line.h_re,
          line.h_im,
          line.phase,
          line.car,
          line.sos,
          line.eos,
          line.mark,
          line.slot,
          line.sym,
          line.frame,
          line.bank,
          line.bank_valid,
          line.cell_base,
          line.gap,
          line.reset,
          line.h2_re,
          line.h2_im,
          line.miso,
          line.last
      );
      if (code != 21) begin
        break;
      end
      lines.push_back(line);
    end
    $fclose(fd);
  endtask

  function automatic zb_cell_beat_t to_beat(input line_t line);
    zb_cell_beat_t beat;
    beat                 = '0;
    beat.re              = FdW'(line.re);
    beat.im              = FdW'(line.im);
    beat.h1_re           = HW'(line.h_re);
    beat.h1_im           = HW'(line.h_im);
    beat.h2_re           = HW'(line.h2_re);
    beat.h2_im           = HW'(line.h2_im);
    beat.phase           = PhaseW'(line.phase);
    beat.car             = CarW'(line.car);
    beat.sos             = line.sos[0];
    beat.eos             = line.eos[0];
    beat.mark            = zb_mark_e'(line.mark);
    beat.desc.slot       = zb_slot_e'(line.slot);
    beat.desc.sym_idx    = SymW'(line.sym);
    beat.desc.frame_idx  = FrmW'(line.frame);
    beat.desc.bank       = line.bank[0];
    beat.desc.bank_valid = line.bank_valid[0];
    beat.desc.deliver    = 1'b1;
    beat.desc.cell_base  = CellW'(line.cell_base);
    beat.desc.miso       = line.miso[0];
    beat.desc.last       = line.last[0];
    return beat;
  endfunction

  // ===========================================================================
  // Sink and monitors
  // ===========================================================================
  // After reset with HOLD_NOISE clear, the first symbol runs on NOISE_VAR and
  // every beat of it carries csi_default. Once that symbol has a decided cell,
  // the next symbol runs on its measured variance and carries none, unless a
  // marker came between them. Closing beats carry no CSI and are skipped.
  task automatic check_csi_default();
    int key;
    if (cfg.hold_noise || (out_user.erased && out_data == '0)) begin
      return;
    end
    key = int'({out_user.frame_idx, out_user.sym_idx});
    if (!first_seen) begin
      first_seen = 1'b1;
      first_key  = key;
    end else if (!second_seen && key != first_key) begin
      second_seen = 1'b1;
      second_key = key;
      second_after_marker = marker_taken;
    end

    if (key == first_key) begin
      default_set++;
      if (!out_user.csi_default) begin
        default_errors++;
        $display("FAIL csi_default clear on car %0d of the first symbol after reset", out_user.car);
      end
    end else if (second_seen && key == second_key && first_measured && !second_after_marker) begin
      default_clear++;
      if (out_user.csi_default) begin
        default_errors++;
        $display("FAIL csi_default set on car %0d of the second symbol after reset", out_user.car);
      end
    end
  endtask

  initial begin
    logic signed [LlrW-1:0] llr_i;
    logic signed [LlrW-1:0] llr_q;
    out_ready = 1'b0;
    idle = 0;
    first_seen = 1'b0;
    first_measured = 1'b0;
    second_seen = 1'b0;
    marker_taken = 1'b0;
    second_after_marker = 1'b0;
    default_set = 0;
    default_clear = 0;
    default_errors = 0;
    forever begin
      @(negedge clk);
      out_ready = ($urandom % 100) < ready_pct;
      #1;
      if (out_valid && out_ready && rst_n) begin
        // print through plain signed copies, because a signed member of a
        // packed struct is printed as the whole struct word
        llr_i = out_data.llr_i;
        llr_q = out_data.llr_q;
        $fdisplay(out_fd, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", llr_i, llr_q,
                  out_user.csi, out_user.car, out_user.sym_idx, out_user.frame_idx, out_user.slot,
                  out_user.pair, out_user.cell_form, out_user.erased, out_user.aborted,
                  out_user.csi_default, out_last);
        check_csi_default();
      end
      if (err_valid && rst_n) begin
        if (first_seen && !second_seen && err.cells != 0 &&
            int'({err.frame_idx, err.sym_idx}) == first_key) begin
          first_measured = 1'b1;
        end
        $fdisplay(out_fd, "E %0d %0d %0d %0d %0d", err.err, err.sig, err.cells, err.sym_idx,
                  err.frame_idx);
      end
      if (out_valid && first_beat == 0) begin
        first_beat = clock_count;
      end
      idle = out_valid ? 0 : idle + 1;
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    cell_valid = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    $fdisplay(out_fd, "R");
    first_seen = 1'b0;
    first_measured = 1'b0;
    second_seen = 1'b0;
    marker_taken = 1'b0;
    rst_n = 1'b1;
  endtask

  initial begin
    int index;
    int restart;
    ready_pct = 100;
    seed = 1;
    change_line = -1;
    change_value = 0;
    accepted = 0;
    clock_count = 0;
    first_accept = 0;
    last_accept = 0;
    first_beat = 0;
    sym_first = 0;
    sym_cells = 0;
    worst_clocks = 0;
    worst_intervals = 0;
    rst_n = 1'b0;
    cell_valid = 1'b0;
    cell_beat = '0;
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "missing +dir=");
    end
    read_cfg({dir, "/cfg.txt"});
    read_cells({dir, "/cells.txt"});
    void'($urandom(seed));
    out_fd = $fopen({dir, "/out.txt"}, "w");

    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;

    // cells are presented from the first clock after reset
    index = 0;
    while (index < lines.size()) begin
      if (lines[index].reset == 2) begin
        restart = index;
        while (restart < lines.size() && lines[restart].reset != 1) begin
          restart++;
        end
        apply_reset();
        index = restart;
        continue;
      end
      cell_valid = 1'b0;
      if (index == change_line) begin
        // host write between symbols, after the noise update, stream idle
        repeat (ChangeClocks) @(negedge clk);
        cfg.noise_var = PowW'(change_value);
        repeat (ChangeClocks) @(negedge clk);
      end
      repeat (lines[index].gap) @(negedge clk);
      cell_valid = 1'b1;
      cell_beat  = to_beat(lines[index]);
      #1;
      while (!cell_ready) begin
        @(negedge clk);
        #1;
      end
      if (accepted == 0) begin
        first_accept = clock_count;
      end
      last_accept = clock_count;
      accepted++;
      if (lines[index].mark != int'(MARK_NONE)) begin
        marker_taken = 1'b1;
      end
      if (lines[index].mark == int'(MARK_NONE)) begin
        if (lines[index].sos != 0) begin
          sym_first = clock_count;
          sym_cells = 0;
        end
        sym_cells++;
        if ((lines[index].eos != 0) && (sym_cells > 1) &&
            (((clock_count - sym_first) * longint'(worst_intervals) >
              worst_clocks * (longint'(sym_cells) - 1)) || (worst_intervals == 0))) begin
          worst_clocks = clock_count - sym_first;
          worst_intervals = sym_cells - 1;
        end
      end
      @(negedge clk);
      index++;
    end
    cell_valid = 1'b0;

    wait (idle > IdleClocks);
    $fdisplay(out_fd, "S %0d %0d %0d", accepted, last_accept - first_accept + 1,
              first_beat - first_accept);
    $fdisplay(out_fd, "T %0d %0d", worst_clocks, worst_intervals);
    $fclose(out_fd);
    $display("tb_eq_demap: %0d cells driven", accepted);
    $display("tb_eq_demap: csi_default set on %0d first-symbol beats, clear on %0d next ones",
             default_set, default_clear);
    if (default_errors != 0) begin
      $fatal(1, "%0d beats with a wrong csi_default", default_errors);
    end
    $finish;
  end

endmodule
