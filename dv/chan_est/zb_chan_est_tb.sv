// =============================================================================
// zb_chan_est_tb.sv : channel estimator unit testbench
// =============================================================================

module zb_chan_est_tb;

  import zb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam longint MaxCycles = 4_000_000;

  string case_dir;
  int fd_pct = 80;
  int ready_pct = 60;
  int cpe_delay_max = 60;
  int errors = 0;
  longint cycle = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
  zb_cfg_t       cfg;
  logic          tbl_wr_valid;
  zb_tbl_wr_t    tbl_wr;
  logic          fd_valid;
  logic          fd_ready;
  zb_fd_beat_t   fd;
  logic          tag_valid;
  zb_car_tag_t   tag;
  logic          diff_valid;
  zb_diff_t      diff;
  logic          cpe_valid;
  zb_cpe_t       cpe;
  logic          cell_valid;
  logic          cell_ready;
  zb_cell_beat_t out_cell;
  logic          dp_valid;
  zb_dp_tap_t    dp;

  zb_chan_est u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .tbl_wr_valid_i(tbl_wr_valid),
      .tbl_wr_i      (tbl_wr),
      .fd_valid_i    (fd_valid),
      .fd_ready_o    (fd_ready),
      .fd_i          (fd),
      .tag_valid_o   (tag_valid),
      .tag_o         (tag),
      .diff_valid_o  (diff_valid),
      .diff_o        (diff),
      .cpe_valid_i   (cpe_valid),
      .cpe_i         (cpe),
      .cell_valid_o  (cell_valid),
      .cell_ready_i  (cell_ready),
      .cell_o        (out_cell),
      .dp_valid_o    (dp_valid),
      .dp_o          (dp)
  );

  // every symbol passes its whole grid to the delay profile tap, first value first
  int dp_count = 0;
  int dp_last = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_count = 0;
      dp_last  = -1;
    end else if (dp_valid) begin
      if (dp.first) begin
        if (dp_last >= 0 && dp_count != dp_last + 1) begin
          errors++;
          $display("ERROR dp tap: %0d grid values, expected %0d", dp_count, dp_last + 1);
        end
        dp_count = 0;
        dp_last  = int'(dp.grid_last);
      end else if (dp_last < 0) begin
        errors++;
        $display("ERROR dp tap: grid value before the first of a symbol");
      end
      dp_count++;
    end
  end

  // ===========================================================================
  // Case files
  // ===========================================================================
  typedef struct {
    int mark;
    int sos;
    int eos;
    int car;
    int re;
    int im;
    int h_re;
    int h_im;
    int phase;
    int seq;
    int h2_re;
    int h2_im;
  } cell_exp_t;

  typedef struct {
    int seq;
    longint re;
    longint im;
    longint norm;
    longint total;
  } diff_exp_t;

  zb_fd_beat_t beats[$];
  cell_exp_t cells_exp[$];
  diff_exp_t diffs_exp[$];
  int phase_of[int];
  zb_sym_desc_t desc_of[int];
  bit diff_expected[int];
  bit diff_seen[int];

  function automatic int open_case(string name);
    int handle;
    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s", case_dir, name);
    end
    return handle;
  endfunction

  task automatic load_case();
    int handle;
    int count;
    int mark, sos, eos, car, re, im, slot, sym_idx, frame_idx, size, ext, dx, dy, last;
    int bank, seq, miso, bank_valid, move, h_re, h_im, phase, boost_sp, boost_p2, ti_weight;
    longint diff_re, diff_im, diff_norm, diff_total;
    zb_fd_beat_t beat;
    cell_exp_t   cell_exp;

    handle = open_case("cfg.txt");
    cfg = '0;
    for (int b = 0; b < 2; b++) begin
      count = $fscanf(handle, "%d %d %d\n", boost_sp, boost_p2, ti_weight);
      cfg.bank[b].boost_sp = 16'(boost_sp);
      cfg.bank[b].boost_p2 = 16'(boost_p2);
      cfg.bank[b].ti_weight = 16'(ti_weight);
    end
    $fclose(handle);

    handle = open_case("beats.txt");
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        mark,
        sos,
        eos,
        car,
        re,
        im,
        slot,
        sym_idx,
        frame_idx,
        size,
        ext,
        dx,
        dy,
        last,
        bank,
        seq,
        miso,
        bank_valid,
        move
    ) == 19) begin
      beat = '0;
      beat.mark = zb_mark_e'(mark);
      beat.sos = sos[0];
      beat.eos = eos[0];
      beat.car = CarW'(car);
      beat.re = FdW'(re);
      beat.im = FdW'(im);
      beat.move = MoveW'(move);
      beat.desc.slot = zb_slot_e'(slot);
      beat.desc.sym_idx = SymW'(sym_idx);
      beat.desc.frame_idx = FrmW'(frame_idx);
      beat.desc.fft_size = zb_fft_size_e'(size);
      beat.desc.ext = ext[0];
      beat.desc.dx = zb_dx_e'(dx);
      beat.desc.dy = zb_dy_e'(dy);
      beat.desc.last = last[0];
      beat.desc.bank = bank[0];
      beat.desc.miso = miso[0];
      beat.desc.bank_valid = bank_valid[0];
      beat.desc.deliver = 1'b1;
      beat.desc.seq = SeqW'(seq);
      // a frame-cell index per symbol, so that the descriptor check sees it
      beat.desc.cell_base = CellW'(seq * 613 + 11);
      if (beat.sos && (beat.mark == MARK_NONE)) begin
        desc_of[seq] = beat.desc;
      end
      beats.push_back(beat);
    end
    $fclose(handle);

    handle = open_case("cpe.txt");
    while ($fscanf(
        handle, "%d %d\n", seq, phase
    ) == 2) begin
      phase_of[seq] = phase;
    end
    $fclose(handle);

    handle = open_case("diff.txt");
    while ($fscanf(
        handle, "%d %d %d %d %d\n", seq, diff_re, diff_im, diff_norm, diff_total
    ) == 5) begin
      diffs_exp.push_back('{seq: seq, re: diff_re, im: diff_im, norm: diff_norm, total: diff_total});
      diff_expected[seq] = 1'b1;
    end
    $fclose(handle);

    handle = open_case("cells.txt");
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d %d\n",
        cell_exp.mark,
        cell_exp.sos,
        cell_exp.eos,
        cell_exp.car,
        cell_exp.re,
        cell_exp.im,
        cell_exp.h_re,
        cell_exp.h_im,
        cell_exp.phase,
        cell_exp.seq,
        cell_exp.h2_re,
        cell_exp.h2_im
    ) == 12) begin
      cells_exp.push_back(cell_exp);
    end
    $fclose(handle);
    $display("case %s: %0d beats, %0d cells, %0d sums", case_dir, beats.size(), cells_exp.size(),
             diffs_exp.size());
  endtask

  // ===========================================================================
  // Table load
  // ===========================================================================
  logic [31:0] cp_words[2][int];
  logic [31:0] sym_words[2][int];
  bit cp_on[2][int];
  // With late_bank set, bank 1 is written while bank 0 carries traffic.
  zb_tbl_wr_t late_writes[$];
  bit late_bank = 1'b0;

  task automatic write_table(zb_tbl_wr_t word);
    @(negedge clk);
    tbl_wr_valid = 1'b1;
    tbl_wr = word;
    @(negedge clk);
    tbl_wr_valid = 1'b0;
  endtask

  task automatic load_tables();
    int handle;
    int tbl, bank, addr, data;
    zb_tbl_wr_t word;
    handle = open_case("tables.txt");
    while ($fscanf(
        handle, "%d %d %h %h\n", tbl, bank, addr, data
    ) == 4) begin
      word.tbl  = zb_tbl_e'(tbl);
      word.bank = bank[0];
      word.addr = TblAddrW'(addr);
      word.data = data;
      if (word.tbl == TBL_CP_POS) begin
        cp_words[bank[0]][addr] = data;
      end else if (word.tbl == TBL_SYM_REF) begin
        sym_words[bank[0]][addr] = data;
      end
      if (late_bank && word.bank) begin
        late_writes.push_back(word);
      end else begin
        write_table(word);
      end
    end
    $fclose(handle);

    // the list of a bank ends at its first word without the valid bit
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 1024; i++) begin
        if (!cp_words[b].exists(i) || !cp_words[b][i][31]) begin
          break;
        end
        cp_on[b][int'(cp_words[b][i][CarW-1:0])] = 1'b1;
      end
    end
  endtask

  task automatic load_late_tables();
    repeat (2000) @(negedge clk);
    foreach (late_writes[i]) begin
      write_table(late_writes[i]);
    end
  endtask

  // ===========================================================================
  // Carrier stream source
  // ===========================================================================
  int eos_seq[$];
  bit abort = 1'b0;
  int generation = 0;
  int reset_at = 0;

  // Inputs change on the falling edge with blocking assignments, and fd_ready
  // does not depend on fd_valid, so its value there decides the next rising
  // edge.
  task automatic drive_beats();
    foreach (beats[i]) begin
      while (!abort && (($urandom % 100) >= fd_pct)) begin
        fd_valid = 1'b0;
        @(negedge clk);
      end
      fd_valid = 1'b1;
      fd = beats[i];
      while (!abort && !fd_ready) begin
        @(negedge clk);
      end
      if (abort) begin
        fd_valid = 1'b0;
        return;
      end
      @(negedge clk);
      if (beats[i].eos && (beats[i].mark == MARK_NONE)) begin
        eos_seq.push_back(int'(beats[i].desc.seq));
      end
    end
    fd_valid = 1'b0;
  endtask

  // ===========================================================================
  // Common phase events
  // ===========================================================================
  // A phase is sent only after its symbol has passed and, for symbols that
  // need a differential sum, after that sum has been seen.
  task automatic send_phases();
    int seq;
    int issued_in;
    forever begin
      wait (eos_seq.size() != 0);
      seq = eos_seq.pop_front();
      issued_in = generation;
      if (diff_expected.exists(seq)) begin
        while (!diff_seen.exists(seq)) begin @(posedge clk);
            end
      end
      repeat ($urandom % cpe_delay_max + 1) @(negedge clk);
      if (issued_in != generation) begin
        continue;
      end
      cpe_valid = 1'b1;
      cpe.seq   = SeqW'(seq);
      cpe.phase = PhaseW'(phase_of[seq]);
      @(negedge clk);
      cpe_valid = 1'b0;
    end
  endtask

  // ===========================================================================
  // Differential sum monitor
  // ===========================================================================
  int diffs_checked = 0;

  always @(posedge clk) begin
    if (rst_n && diff_valid) begin
      diff_seen[int'(diff.seq)] = 1'b1;
      if (diffs_exp.size() == 0) begin
        $display("ERROR unexpected sum for seq %0d", diff.seq);
        errors++;
      end else begin
        if ((int'(diff.seq) != diffs_exp[0].seq) || (longint'(diff.re) != diffs_exp[0].re) ||
            (longint'(diff.im) != diffs_exp[0].im) || (longint'(diff.norm) != diffs_exp[0].norm) ||
            (longint'(diff.total) != diffs_exp[0].total)) begin
          $display("ERROR sum seq %0d re %0d im %0d norm %0d total %0d, expected seq %0d re %0d im %0d norm %0d total %0d",
                   diff.seq, diff.re, diff.im, diff.norm, diff.total, diffs_exp[0].seq,
                   diffs_exp[0].re, diffs_exp[0].im, diffs_exp[0].norm, diffs_exp[0].total);
          errors++;
        end
        void'(diffs_exp.pop_front());
        diffs_checked++;
      end
    end
  end

  // ===========================================================================
  // Carrier tag monitor
  // ===========================================================================
  // Each taken carrier beat gives one tag in the next clock, made here from
  // the loaded tables.
  int tags_checked = 0;
  bit tag_due = 1'b0;
  zb_car_tag_t tag_exp;
  zb_sym_desc_t tag_desc;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_due = 1'b0;
    end else begin
      if (tag_valid !== tag_due) begin
        $display("ERROR tag valid %0d, expected %0d", tag_valid, tag_due);
        errors++;
      end else if (tag_due && (tag !== tag_exp)) begin
        if (errors < 20) begin
          $display("ERROR tag cont %0d ref %0d, expected %0d %0d", tag.cont, tag.sym_ref,
                   tag_exp.cont, tag_exp.sym_ref);
        end
        errors++;
      end
      tags_checked += int'(tag_due);
      tag_due = fd_valid && fd_ready && (fd.mark == MARK_NONE);
      if (tag_due) begin
        if (fd.sos) begin
          tag_desc = fd.desc;
        end
        tag_exp.cont = (tag_desc.slot == SLOT_DATA) && cp_on[tag_desc.bank].exists(int'(fd.car));
        tag_exp.sym_ref = sym_words[tag_desc.bank][int'(tag_desc.sym_idx) / 32][
            int'(tag_desc.sym_idx) % 32];
      end
    end
  end

  // ===========================================================================
  // Cell sink
  // ===========================================================================
  int cells_checked = 0;
  int rate_max = 0;
  bit verbose = 1'b0;
  int worst_rate = 0;
  int interlock_waits = 0;
  longint sos_cycle = 0;
  int sym_cells = 0;
  int symbols_timed = 0;

  // clocks per data cell, in hundredths, of the slowest symbol
  always @(posedge clk) begin
    if (rst_n && cell_valid && cell_ready && (out_cell.mark == MARK_NONE)) begin
      if (out_cell.sos) begin
        sos_cycle = cycle;
        sym_cells = 0;
      end
      sym_cells++;
      if (out_cell.eos && (sym_cells > 1)) begin
        if (verbose) begin
          $display("seq %0d: %0d cells in %0d clocks", out_cell.desc.seq, sym_cells,
                   cycle - sos_cycle);
        end
        // The first symbol shares the read cycles with a writer running at
        // the full carrier rate, so the target applies from the second one.
        symbols_timed++;
        if ((symbols_timed > 1) &&
            (int'((cycle - sos_cycle) * 100 / (longint'(sym_cells) - 1)) > worst_rate)) begin
          worst_rate = int'((cycle - sos_cycle) * 100 / (longint'(sym_cells) - 1));
        end
      end
    end
    if (u_dut.u_cell_store.write_turn_q && u_dut.wr_req && !u_dut.wr_gnt) begin
      interlock_waits++;
    end
  end

  always @(posedge clk) begin
    cell_ready <= ($urandom % 100) < ready_pct;
  end

  function automatic bit cell_matches(cell_exp_t e);
    if (e.mark != 0) begin
      return (int'(out_cell.mark) == e.mark) && out_cell.sos && out_cell.eos;
    end
    return (out_cell.mark == MARK_NONE) && (int'(out_cell.sos) == e.sos) && (int'(out_cell.eos) == e.eos) &&
        (int'(out_cell.car) == e.car) && (int'(out_cell.re) == e.re) && (int'(out_cell.im) == e.im) &&
        (int'(out_cell.h1_re) == e.h_re) && (int'(out_cell.h1_im) == e.h_im) &&
        (int'(out_cell.phase) == e.phase) && (int'(out_cell.desc.seq) == e.seq) &&
        (out_cell.desc == desc_of[e.seq]) && (int'(out_cell.h2_re) == e.h2_re) &&
        (int'(out_cell.h2_im) == e.h2_im);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cell_valid && cell_ready) begin
      if (cells_exp.size() == 0) begin
        $display("ERROR unexpected cell car %0d", out_cell.car);
        errors++;
      end else begin
        if (!cell_matches(cells_exp[0])) begin
          if (errors < 20) begin
            $display(
                "ERROR cell %0d: got mark %0d sos %0d eos %0d car %0d y (%0d,%0d) h (%0d,%0d) (%0d,%0d) ph %0d seq %0d",
                cells_checked, int'(out_cell.mark), int'(out_cell.sos), int'(out_cell.eos),
                int'(out_cell.car), int'(out_cell.re), int'(out_cell.im), int'(out_cell.h1_re),
                int'(out_cell.h1_im), int'(out_cell.h2_re), int'(out_cell.h2_im),
                int'(out_cell.phase), int'(out_cell.desc.seq));
            $display(
                "      expected mark %0d sos %0d eos %0d car %0d y (%0d,%0d) h (%0d,%0d) (%0d,%0d) ph %0d seq %0d",
                cells_exp[0].mark, cells_exp[0].sos, cells_exp[0].eos, cells_exp[0].car,
                cells_exp[0].re, cells_exp[0].im, cells_exp[0].h_re, cells_exp[0].h_im,
                cells_exp[0].h2_re, cells_exp[0].h2_im, cells_exp[0].phase, cells_exp[0].seq);
          end
          errors++;
        end
        void'(cells_exp.pop_front());
        cells_checked++;
      end
    end
  end

  // ===========================================================================
  // Reset in traffic
  // ===========================================================================
  // The unit is reset while symbols are in flight, then the whole case is
  // sent again without reloading the tables, with its first beat offered in
  // the first cycle after the reset ends.
  task automatic reset_in_traffic();
    repeat (reset_at) @(negedge clk);
    $display("reset at cycle %0d after %0d cells", cycle, cells_checked);
    abort = 1'b1;
    rst_n = 1'b0;
    cpe_valid = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (fd_ready || cell_valid || diff_valid) begin
        $display("ERROR port active in reset");
        errors++;
      end
    end
    cells_exp.delete();
    diffs_exp.delete();
    diff_expected.delete();
    diff_seen.delete();
    eos_seq.delete();
    beats.delete();
    symbols_timed = 0;
    generation++;
    load_case();
    abort = 1'b0;
    rst_n = 1'b1;
    fork
      drive_beats();
    join_none
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "missing +case=<dir>");
    end
    void'($value$plusargs("fd_pct=%d", fd_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("rate_max=%d", rate_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("cpe_delay_max=%d", cpe_delay_max));
    late_bank = $test$plusargs("late_bank");
    verbose = $test$plusargs("verbose");
    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    fd_valid = 1'b0;
    fd = '0;
    cpe_valid = 1'b0;
    cpe = '0;
    load_case();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_tables();

    @(negedge clk);
    fork
      drive_beats();
      send_phases();
      load_late_tables();
    join_none

    if (reset_at != 0) begin
      reset_in_traffic();
    end

    while ((cells_exp.size() != 0) || (diffs_exp.size() != 0)) begin
      @(posedge clk);
      if (cycle > MaxCycles) begin
        $display("ERROR timeout with %0d cells and %0d sums outstanding", cells_exp.size(),
                 diffs_exp.size());
        errors++;
        break;
      end
    end
    repeat (200) @(posedge clk);

    $display("chan_est %s: %0d cells, %0d sums and %0d tags checked, %0d errors, %0d cycles",
             case_dir, cells_checked, diffs_checked, tags_checked, errors, cycle);
    $display("chan_est %s: slowest symbol %0d.%02d clocks per cell, %0d interlock waits", case_dir,
             worst_rate / 100, worst_rate % 100, interlock_waits);
    if ((rate_max != 0) && (worst_rate > rate_max)) begin
      $display("ERROR cell rate above %0d.%02d clocks per cell", rate_max / 100, rate_max % 100);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
