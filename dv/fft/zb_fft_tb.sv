// =============================================================================
// zb_fft_tb.sv : unit testbench of the FFT
// =============================================================================

module zb_fft_tb;

  import zb_pkg::*;

  localparam int ClkHalf = 5;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic        clk_i;
  logic        rst_ni = 1'b1;
  logic        td_valid;
  zb_td_t      td;
  logic        win_valid;
  zb_win_cmd_t win;
  logic        hold;
  logic        drop;
  logic        eof;
  logic        fd_valid;
  logic        fd_ready;
  zb_fd_beat_t fd;
  logic        overflow;
  logic        sat;

  initial begin
    clk_i = 1'b0;
  end

  always #(ClkHalf) clk_i = ~clk_i;

  zb_fft u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .td_valid_i (td_valid),
      .td_i       (td),
      .win_valid_i(win_valid),
      .win_i      (win),
      .hold_i     (hold),
      .drop_i     (drop),
      .eof_i      (eof),
      .fd_valid_o (fd_valid),
      .fd_ready_i (fd_ready),
      .fd_o       (fd),
      .overflow_o (overflow),
      .sat_o      (sat)
  );

  `include "zb_assert.svh"

  `ZB_ASSERT_HOLD(tb_fd_hold, fd_valid, fd_ready, fd)

  // ===========================================================================
  // Case settings
  // ===========================================================================
  string case_dir;
  int spacing = 5;
  int ready_pct = 100;
  int seed = 1;
  int tail_cycles = 200000;
  longint cycle;
  int overflow_count;
  int sat_count;
  int beat_count;
  int out_fd;
  longint compute_start;

  initial begin
    cycle = 0;
    overflow_count = 0;
    sat_count = 0;
    beat_count = 0;
    compute_start = 0;
  end

  task automatic read_config();
    int fd_cfg;
    string key;
    int value;
    fd_cfg = $fopen({case_dir, "/config.txt"}, "r");
    if (fd_cfg == 0) begin
      $fatal(1, "cannot open %s/config.txt", case_dir);
    end
    while ($fscanf(
        fd_cfg, "%s %d", key, value
    ) == 2) begin
      case (key)
        "spacing": spacing = value;
        "ready": ready_pct = value;
        "seed": seed = value;
        "tail": tail_cycles = value;
        default: $fatal(1, "unknown config key %s", key);
      endcase
    end
    $fclose(fd_cfg);
  endtask

  // ===========================================================================
  // Sink with random backpressure
  // ===========================================================================
  int beat_re;
  int beat_im;

  assign beat_re = int'(fd.re);
  assign beat_im = int'(fd.im);

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    fd_ready <= ($urandom_range(99) < ready_pct);
    if (rst_ni && fd_valid && fd_ready) begin
      $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", fd.mark, fd.car, fd.sos, fd.eos,
              beat_re, beat_im, fd.desc.frame_idx, fd.desc.sym_idx, fd.desc.seq, cycle);
      beat_count <= beat_count + 1;
    end
    if (rst_ni && overflow) begin
      overflow_count <= overflow_count + 1;
    end
    if (rst_ni && sat) begin
      sat_count <= sat_count + 1;
    end
  end

  // ===========================================================================
  // Compute time per transform
  // ===========================================================================
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.cmp_start) begin
      compute_start <= cycle;
    end
    if (rst_ni && u_dut.cmp_done) begin
      $display("COMPUTE log2n=%0d cycles=%0d", u_dut.u_compute.log2n_q, cycle - compute_start);
    end
  end

  // ===========================================================================
  // Source of samples, commands and control events
  // ===========================================================================
  // inputs change one time unit after the edge, clear of the DUT sampling
  task automatic tick();
    @(posedge clk_i);
    #1;
  endtask

  task automatic apply_event(int fd_evt, string kind);
    int start;
    int size;
    int sym_idx;
    int slot;
    int frame;
    int move;
    int ext;
    int seq;
    int level;
    case (kind)
      "W": begin
        void'($fscanf(
            fd_evt, "%d %d %d %d %d %d %d %d", start, size, sym_idx, slot, frame, move, ext, seq
        ));
        if (size < 0 || size > 5 || sym_idx < 0 || sym_idx >= (1 << SymW) || slot < 0 || slot > 4
            || frame < 0 || frame >= (1 << FrmW) || move < -(1 << (MoveW - 1))
            || move >= (1 << (MoveW - 1)) || ext < 0 || ext > 1 || seq < 0 || seq >= (1 << SeqW))
        begin
          $fatal(1, "window command field out of range at sample %0d", start);
        end
        win = '0;
        win.start = SidxW'(start);
        win.move = MoveW'(move);
        win.desc.fft_size = zb_fft_size_e'(size);
        win.desc.sym_idx = SymW'(sym_idx);
        win.desc.slot = zb_slot_e'(slot);
        win.desc.frame_idx = FrmW'(frame);
        win.desc.ext = ext[0];
        win.desc.seq = SeqW'(seq);
        win.desc.deliver = 1'b1;
        win_valid = 1'b1;
        tick();
        win_valid = 1'b0;
      end
      "H": begin
        void'($fscanf(fd_evt, "%d", level));
        hold = level[0];
        tick();
      end
      "D": begin
        drop = 1'b1;
        tick();
        drop = 1'b0;
      end
      "E": begin
        eof = 1'b1;
        tick();
        eof = 1'b0;
      end
      "X": begin
        void'($fscanf(fd_evt, "%d", level));
        rst_ni = 1'b0;
        repeat (level) tick();
        rst_ni = 1'b1;
      end
      "R": begin
        void'($fscanf(fd_evt, "%d", level));
        ready_pct = level;
        tick();
      end
      default: $fatal(1, "unknown event %s", kind);
    endcase
  endtask

  initial begin
    int fd_td;
    int fd_evt;
    int sample_re;
    int sample_im;
    int index;
    int event_at;
    string kind;
    int gap;
    bit have_event;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "missing +case=<directory>");
    end
    read_config();
    void'($urandom(seed));
    out_fd = $fopen({case_dir, "/out.txt"}, "w");
    fd_td  = $fopen({case_dir, "/td.txt"}, "r");
    fd_evt = $fopen({case_dir, "/events.txt"}, "r");
    if (out_fd == 0 || fd_td == 0 || fd_evt == 0) begin
      $fatal(1, "cannot open the case files in %s", case_dir);
    end

    td_valid = 1'b0;
    td = '0;
    win_valid = 1'b0;
    win = '0;
    hold = 1'b0;
    drop = 1'b0;
    eof = 1'b0;
    #1 rst_ni = 1'b0;
    repeat (4) tick();
    rst_ni = 1'b1;
    tick();

    index = 0;
    have_event = ($fscanf(fd_evt, "%d %s", event_at, kind) == 2);
    while ($fscanf(
        fd_td, "%d %d", sample_re, sample_im
    ) == 2) begin
      // events for this sample go out in the gap before it
      gap = 0;
      while (have_event && event_at <= index) begin
        apply_event(fd_evt, kind);
        gap++;
        have_event = ($fscanf(fd_evt, "%d %s", event_at, kind) == 2);
      end
      repeat (spacing - 1 - gap) tick();
      if (sample_re < -(1 << (TdW - 1)) || sample_re >= (1 << (TdW - 1))
          || sample_im < -(1 << (TdW - 1)) || sample_im >= (1 << (TdW - 1))) begin
        $fatal(1, "sample %0d out of the 14-bit range", index);
      end
      td_valid = 1'b1;
      td.re = TdW'(sample_re);
      td.im = TdW'(sample_im);
      td.idx = SidxW'(index);
      tick();
      td_valid = 1'b0;
      index++;
    end
    while (have_event) begin
      apply_event(fd_evt, kind);
      have_event = ($fscanf(fd_evt, "%d %s", event_at, kind) == 2);
    end

    repeat (tail_cycles) tick();
    $fclose(out_fd);
    $display("SUMMARY samples=%0d beats=%0d overflow=%0d sat=%0d cycles=%0d", index, beat_count,
             overflow_count, sat_count, cycle);
    $finish;
  end

endmodule
