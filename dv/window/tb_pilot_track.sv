// =============================================================================
// tb_pilot_track.sv : common phase and NCO steering test
// =============================================================================

module tb_pilot_track;
  import zb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int MaxBeats = 20000;
  localparam int MaxSyms = 64;
  localparam int SteerCycles = 30000;
  localparam int PhaseTolStep = 10;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                     clk;
  logic                     rst_n;
  zb_cfg_t                  cfg;
  logic                     fd_valid;
  logic                     fd_ready;
  zb_fd_beat_t              fd;
  logic                     tag_valid;
  zb_car_tag_t              tag;
  logic                     diff_valid;
  zb_diff_t                 diff;
  logic                     cpe_valid;
  zb_cpe_t                  cpe;
  logic                     frac_valid;
  logic signed [PhaseW-1:0] frac;
  logic                     frac_en;
  logic                     int_valid;
  logic signed [       7:0] int_off;
  logic                     tick_valid;
  zb_tick_t                 tick;
  logic        [RatioW-1:0] ratio;
  logic                     ratio_load;
  logic signed [  NcoW-1:0] nco_freq;
  logic                     nco_load;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  zb_pilot_track u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .fd_valid_i  (fd_valid),
      .fd_ready_i  (fd_ready),
      .fd_i        (fd),
      .tag_valid_i (tag_valid),
      .tag_i       (tag),
      .diff_valid_i(diff_valid),
      .diff_i      (diff),
      .cpe_valid_o (cpe_valid),
      .cpe_o       (cpe),
      .frac_valid_i(frac_valid),
      .frac_i      (frac),
      .frac_en_i   (frac_en),
      .int_valid_i (int_valid),
      .int_off_i   (int_off),
      .tick_valid_i(tick_valid),
      .tick_i      (tick),
      .ratio_o     (ratio),
      .ratio_load_o(ratio_load),
      .nco_freq_o  (nco_freq),
      .nco_load_o  (nco_load)
  );

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  int            errors;
  int            checks;
  int            num_beats;
  int            num_expect;
  int            num_diffs;
  int            cpe_seen;
  int            beat_car   [MaxBeats];
  int            beat_re    [MaxBeats];
  int            beat_im    [MaxBeats];
  int            beat_sos   [MaxBeats];
  int            beat_eos   [MaxBeats];
  int            beat_seq   [MaxBeats];
  int            beat_slot  [MaxBeats];
  int            beat_bank  [MaxBeats];
  int            beat_sym   [MaxBeats];
  int            beat_mark  [MaxBeats];
  int            exp_seq    [ MaxSyms];
  int            exp_phase  [ MaxSyms];
  int            exp_truth  [ MaxSyms];
  int            exp_steps  [ MaxSyms];
  int            diff_seq   [ MaxSyms];
  logic   [31:0] diff_re    [ MaxSyms];
  logic   [31:0] diff_im    [ MaxSyms];
  longint        eos_time   [     256];
  longint        diff_time  [     256];
  int            cur_seq;
  int            cur_car;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t %s", $time, msg);
  endtask

  // ===========================================================================
  // Common phase monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && cpe_valid) begin
      checks++;
      if (cpe_seen >= num_expect) begin
        fail("unexpected common phase");
      end else begin
        int err;
        if (int'(cpe.seq) != exp_seq[cpe_seen] || int'(cpe.phase) != exp_phase[cpe_seen]) begin
          fail($sformatf(
               "cpe seq %0d phase %0d, model seq %0d phase %0d",
               cpe.seq,
               cpe.phase,
               exp_seq[cpe_seen],
               exp_phase[cpe_seen]
               ));
        end
        err = (int'(cpe.phase) - exp_truth[cpe_seen]) & 32'h0000_FFFF;
        if (err >= 32768) begin
          err = 65536 - err;
        end
        if (exp_truth[cpe_seen] >= 0 && err > PhaseTolStep * (exp_steps[cpe_seen] + 1)) begin
          fail($sformatf(
               "cpe seq %0d phase %0d is %0d from the applied rotation", cpe.seq, cpe.phase, err));
        end
        $display("cpe seq %0d phase %0d (rotation %0d), %0d clocks after eos, %0d after diff",
                 cpe.seq, cpe.phase, exp_truth[cpe_seen], ($time - eos_time[cpe.seq]) / 10,
                 ($time - diff_time[cpe.seq]) / 10);
      end
      cpe_seen++;
    end
  end

  // ===========================================================================
  // Carrier class tag
  // ===========================================================================
  // The channel estimator classifies the taken beats. Here the tag is made
  // from the tables that the test loads, one clock after each beat.
  logic        cp_flag  [2] [1 << CarW];
  logic [31:0] sym_words[2] [      128];
  logic        cp_open  [2];
  int          tag_slot;
  int          tag_bank;
  int          tag_sym;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag <= '0;
    end else if (fd_valid && fd_ready && fd.mark == MARK_NONE) begin
      if (fd.sos) begin
        tag_slot = int'(fd.desc.slot);
        tag_bank = int'(fd.desc.bank);
        tag_sym  = int'(fd.desc.sym_idx);
      end
      tag_valid <= 1'b1;
      tag.cont <= (tag_slot == int'(SLOT_DATA)) && cp_flag[tag_bank][fd.car];
      tag.sym_ref <= sym_words[tag_bank][tag_sym/32][tag_sym%32];
    end else begin
      tag_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Carrier stream source
  // ===========================================================================
  always @(negedge clk) begin
    fd_ready <= ($urandom_range(0, 99) < 70);
  end

  task automatic offer_beat(input zb_fd_beat_t beat);
    @(negedge clk);
    fd_valid <= 1'b1;
    fd <= beat;
    do begin
      @(posedge clk);
    end while (!fd_ready);
    if (beat.mark == MARK_NONE) begin
      cur_car = int'(beat.car);
    end
    if (beat.eos && beat.mark == MARK_NONE) begin
      eos_time[cur_seq] = $time;
    end
  endtask

  task automatic send_beats();
    zb_fd_beat_t beat;
    for (int i = 0; i < num_beats; i++) begin
      if (beat_mark[i] != 0) begin
        beat = '0;
        beat.mark = MARK_EOF;
        beat.sos = 1'b1;
        beat.eos = 1'b1;
        offer_beat(beat);
      end
      beat = '0;
      beat.re = FdW'(beat_re[i]);
      beat.im = FdW'(beat_im[i]);
      beat.car = CarW'(beat_car[i]);
      beat.sos = beat_sos[i] != 0;
      beat.eos = beat_eos[i] != 0;
      beat.mark = MARK_NONE;
      beat.desc.seq = SeqW'(beat_seq[i]);
      beat.desc.slot = zb_slot_e'(beat_slot[i]);
      beat.desc.bank = beat_bank[i] != 0;
      beat.desc.sym_idx = SymW'(beat_sym[i]);
      cur_seq = beat_seq[i];
      // descriptor fields ride only on the first beat
      if (!beat.sos) begin
        beat.desc = '0;
      end
      offer_beat(beat);
      if ($urandom_range(0, 3) == 0 && !beat.eos) begin
        @(negedge clk);
        fd_valid <= 1'b0;
      end
    end
    @(negedge clk);
    fd_valid <= 1'b0;
  endtask

  // differential sums follow their symbol, the first one arrives before it ends
  task automatic send_diffs();
    for (int d = 0; d < num_diffs; d++) begin
      if (d == 0) begin
        while (!(eos_time[diff_seq[d]] != 0 || (cur_car > 800 && cur_seq == diff_seq[d]))) begin
          @(negedge clk);
        end
      end else begin
        while (eos_time[diff_seq[d]] == 0) begin
          @(negedge clk);
        end
        repeat ($urandom_range(0, 300)) @(negedge clk);
      end
      @(negedge clk);
      diff_time[diff_seq[d]] = $time + 5;
      diff_valid <= 1'b1;
      diff.seq <= SeqW'(diff_seq[d]);
      diff.re <= diff_re[d];
      diff.im <= diff_im[d];
      @(negedge clk);
      diff_valid <= 1'b0;
    end
  endtask

  // ===========================================================================
  // NCO and ratio reference
  // ===========================================================================
  logic               m_init;
  logic signed [31:0] m_frac;
  logic signed [31:0] m_int;
  logic               m_pend;
  logic signed [ 7:0] m_pend_val;
  logic signed [31:0] m_cfg_used;
  logic               m_nco_load;
  logic signed [31:0] m_nco;
  logic               m_ratio_load;
  logic        [31:0] m_ratio;
  logic               m_run;
  int                 nco_loads;
  int                 run_loads;
  int                 steer_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_init = 1'b1;
      m_frac = '0;
      m_int = '0;
      m_pend = 1'b0;
      m_pend_val = '0;
      m_cfg_used = '0;
      m_nco_load = 1'b0;
      m_ratio_load = 1'b0;
      m_ratio = '0;
      m_nco = '0;
      m_run = 1'b0;
    end else begin
      logic frac_ev, int_ev, cfg_ev, ratio_ev, run_ev;
      steer_checks++;
      if (nco_load !== m_nco_load || (m_nco_load && nco_freq !== m_nco)) begin
        fail($sformatf(
             "nco load %0d word %h, reference %0d %h", nco_load, nco_freq, m_nco_load, m_nco));
      end
      if (ratio_load !== m_ratio_load || (m_ratio_load && ratio !== m_ratio)) begin
        fail($sformatf(
             "ratio load %0d %h, reference %0d %h", ratio_load, ratio, m_ratio_load, m_ratio));
      end
      if (nco_load) begin
        nco_loads++;
      end
      // a P1 fraction counts only while the frame controller allows it
      frac_ev  = frac_valid && frac_en;
      int_ev   = tick_valid && m_pend;
      // the host words also load when the receiver starts
      run_ev   = cfg.run && !m_run;
      cfg_ev   = run_ev || (tick_valid && (cfg.nco_freq != m_cfg_used));
      ratio_ev = m_init || run_ev || (tick_valid && cfg.ratio != m_ratio);
      m_run    = cfg.run;
      if (run_ev) run_loads++;
      if (frac_ev) begin
        m_frac = m_frac + 32'(frac) * 64;
      end
      if (int_ev) begin
        m_int  = m_int + 32'(m_pend_val) * 32'h0040_0000;
        m_pend = 1'b0;
      end
      if (int_valid) begin
        m_pend = 1'b1;
        m_pend_val = int_off;
      end
      m_nco_load = m_init || frac_ev || int_ev || cfg_ev;
      if (m_nco_load) begin
        m_nco = cfg.nco_freq + m_frac + m_int;
        m_cfg_used = cfg.nco_freq;
      end
      m_ratio_load = ratio_ev;
      if (ratio_ev) begin
        m_ratio = cfg.ratio;
      end
      m_init = 1'b0;
    end
  end

  task automatic drive_steering();
    for (int c = 0; c < SteerCycles; c++) begin
      @(negedge clk);
      frac_valid <= ($urandom_range(0, 49) == 0);
      frac <= PhaseW'($urandom);
      if ($urandom_range(0, 99) == 0) begin
        frac_en <= !frac_en;
      end
      int_valid <= ($urandom_range(0, 79) == 0);
      int_off <= 8'($urandom_range(0, 64) - 32);
      tick_valid <= ($urandom_range(0, 19) == 0);
      if ($urandom_range(0, 199) == 0) begin
        cfg.nco_freq <= NcoW'($urandom);
      end
      if ($urandom_range(0, 199) == 0) begin
        cfg.ratio <= 32'h1004_0000 + 32'($urandom_range(0, 65535));
      end
      if ($urandom_range(0, 149) == 0) begin
        cfg.run <= !cfg.run;
      end
    end
    @(negedge clk);
    frac_valid <= 1'b0;
    int_valid  <= 1'b0;
    tick_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Stimulus files
  // ===========================================================================
  task automatic load_files(input string dir);
    int fd_in;
    int tbl, bank, addr;
    logic [31:0] data;
    int code;

    fd_in = $fopen({dir, "/cpe_tables.txt"}, "r");
    if (fd_in == 0) begin
      $fatal(1, "no tables in %s", dir);
    end
    while ($fscanf(
        fd_in, "%d %d %d %h", tbl, bank, addr, data
    ) == 4) begin
      if (tbl == int'(TBL_CP_POS)) begin
        if (addr == 0) begin
          cp_open[bank] = 1'b1;
        end
        if (!data[31] || addr >= 1024) begin
          cp_open[bank] = 1'b0;
        end else if (cp_open[bank]) begin
          cp_flag[bank][data[CarW-1:0]] = 1'b1;
        end
      end
      if (tbl == int'(TBL_SYM_REF) && addr < 128) begin
        sym_words[bank][addr] = data;
      end
    end
    $fclose(fd_in);

    fd_in = $fopen({dir, "/cpe_beats.txt"}, "r");
    num_beats = 0;
    while ($fscanf(
        fd_in,
        "%d %d %d %d %d %d %d %d %d %d",
        beat_car[num_beats],
        beat_re[num_beats],
        beat_im[num_beats],
        beat_sos[num_beats],
        beat_eos[num_beats],
        beat_seq[num_beats],
        beat_slot[num_beats],
        beat_bank[num_beats],
        beat_sym[num_beats],
        beat_mark[num_beats]
    ) == 10) begin
      num_beats++;
    end
    $fclose(fd_in);

    fd_in = $fopen({dir, "/cpe_diffs.txt"}, "r");
    num_diffs = 0;
    while ($fscanf(
        fd_in, "%d %h %h", diff_seq[num_diffs], diff_re[num_diffs], diff_im[num_diffs]
    ) == 3) begin
      num_diffs++;
    end
    $fclose(fd_in);

    fd_in = $fopen({dir, "/cpe_expect.txt"}, "r");
    num_expect = 0;
    code = 0;
    while ($fscanf(
        fd_in, "%d %d %d", exp_seq[num_expect], exp_phase[num_expect], exp_truth[num_expect]
    ) == 3) begin
      if (exp_truth[num_expect] == 0) begin
        code = 0;
      end
      exp_steps[num_expect] = code;
      code++;
      num_expect++;
    end
    $fclose(fd_in);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string dir;
    if (!$value$plusargs("vec=%s", dir)) begin
      dir = "build/window/vec";
    end
    errors = 0;
    checks = 0;
    cpe_seen = 0;
    nco_loads = 0;
    run_loads = 0;
    steer_checks = 0;
    cur_seq = -1;
    cur_car = 0;
    for (int s = 0; s < 256; s++) begin
      eos_time[s]  = 0;
      diff_time[s] = 0;
    end
    for (int b = 0; b < 2; b++) begin
      cp_open[b] = 1'b0;
      for (int k = 0; k < (1 << CarW); k++) begin
        cp_flag[b][k] = 1'b0;
      end
      for (int w = 0; w < 128; w++) begin
        sym_words[b][w] = '0;
      end
    end
    tag_slot = 0;
    tag_bank = 0;
    tag_sym = 0;
    fd_valid = 1'b0;
    fd = '0;
    diff_valid = 1'b0;
    diff = '0;
    frac_valid = 1'b0;
    frac = '0;
    frac_en = 1'b1;
    int_valid = 1'b0;
    int_off = '0;
    tick_valid = 1'b0;
    tick = '0;
    cfg = '0;
    cfg.nco_freq = 32'h0123_4567;
    cfg.ratio = 32'h1004_1893;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    load_files(dir);
    fork
      send_beats();
      send_diffs();
      drive_steering();
    join
    repeat (400) @(negedge clk);

    // words written while stopped are loaded when run rises, with no tick
    cfg.run = 1'b0;
    repeat (3) @(negedge clk);
    cfg.nco_freq = 32'h7654_3210;
    cfg.ratio = 32'h2000_0001;
    repeat (3) @(negedge clk);
    cfg.run = 1'b1;
    repeat (3) @(negedge clk);
    checks++;
    if (ratio !== 32'h2000_0001 || nco_freq !== 32'h7654_3210 + m_frac + m_int) begin
      fail("host words not loaded when run rose");
    end
    if (run_loads < 2) begin
      fail($sformatf("only %0d run edges seen", run_loads));
    end

    checks++;
    if (cpe_seen != num_expect) begin
      fail($sformatf("%0d common phases, expected %0d", cpe_seen, num_expect));
    end

    // reset in mid-operation, then a load in the first clock after it
    @(negedge clk);
    frac_valid <= 1'b1;
    frac <= 16'sd100;
    rst_n = 1'b0;
    @(negedge clk);
    checks++;
    if (nco_load || ratio_load || cpe_valid) begin
      fail("strobes in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
    frac_valid <= 1'b0;
    repeat (20) @(negedge clk);

    $display(
        "tb_pilot_track: %0d checks, %0d steering checks, %0d phases, %0d NCO loads, %0d errors",
        checks, steer_checks, cpe_seen, nco_loads, errors);
    if (errors != 0) begin
      $fatal(1, "tb_pilot_track FAILED");
    end
    $display("tb_pilot_track PASSED");
    $finish;
  end

endmodule
