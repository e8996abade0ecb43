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
  localparam int LoopCars = 853;
  localparam int LoopFftLog2 = 10;
  localparam int LoopNs = 1056;
  localparam int LoopSyms = 48;
  localparam int LoopAmp = 6000;
  localparam int SlopeTol = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  zb_cfg_t                     cfg;
  logic                        fd_valid;
  logic                        fd_ready;
  zb_fd_beat_t                 fd;
  logic                        tag_valid;
  zb_car_tag_t                 tag;
  logic                        diff_valid;
  zb_diff_t                    diff;
  logic                        cpe_valid;
  zb_cpe_t                     cpe;
  logic                        frac_valid;
  logic signed    [PhaseW-1:0] frac;
  logic                        frac_en;
  logic                        int_valid;
  logic signed    [       7:0] int_off;
  logic                        acq_start;
  logic                        tick_valid;
  zb_tick_t                    tick;
  logic           [RatioW-1:0] ratio;
  logic                        ratio_load;
  logic signed    [  NcoW-1:0] nco_freq;
  logic                        nco_load;
  zb_track_stat_t              stat;
  logic                        settled;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  zb_pilot_track u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .fd_valid_i      (fd_valid),
      .fd_ready_i      (fd_ready),
      .fd_i            (fd),
      .tag_valid_i     (tag_valid),
      .tag_i           (tag),
      .diff_valid_i    (diff_valid),
      .diff_i          (diff),
      .cpe_valid_o     (cpe_valid),
      .cpe_o           (cpe),
      .frac_valid_i    (frac_valid),
      .frac_i          (frac),
      .frac_en_i       (frac_en),
      .int_valid_i     (int_valid),
      .int_off_i       (int_off),
      .acq_start_i     (acq_start),
      .tick_valid_i    (tick_valid),
      .tick_i          (tick),
      .ratio_o         (ratio),
      .ratio_load_o    (ratio_load),
      .nco_freq_o      (nco_freq),
      .nco_load_o      (nco_load),
      .stat_o          (stat),
      .timing_settled_o(settled)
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
  int            beat_car      [MaxBeats];
  int            beat_re       [MaxBeats];
  int            beat_im       [MaxBeats];
  int            beat_sos      [MaxBeats];
  int            beat_eos      [MaxBeats];
  int            beat_seq      [MaxBeats];
  int            beat_slot     [MaxBeats];
  int            beat_bank     [MaxBeats];
  int            beat_sym      [MaxBeats];
  int            beat_mark     [MaxBeats];
  int            exp_seq       [ MaxSyms];
  int            exp_phase     [ MaxSyms];
  int            exp_truth     [ MaxSyms];
  int            exp_steps     [ MaxSyms];
  int            diff_seq      [ MaxSyms];
  logic   [31:0] diff_re       [ MaxSyms];
  logic   [31:0] diff_im       [ MaxSyms];
  longint        eos_time      [     256];
  longint        diff_time     [     256];
  int            cur_seq;
  int            cur_car;
  bit            loop_phase;
  bit            loop_gated;
  bit            fade_noise;
  bit            int_phase;
  int            slips_seen;
  int            slip_off_seen;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t %s", $time, msg);
  endtask

  // ===========================================================================
  // Common phase monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && cpe_valid && !loop_phase && !int_phase) begin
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
    end else if (!loop_phase) begin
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
  // Slope estimate and loop filters
  // ===========================================================================
  // Data symbols of 1K with guard 32 are made here. Every continual pilot
  // turns by the carrier residual and by the timing drift of the symbol, and
  // the residuals follow the words that the unit loads at each tick.
  int     loop_prev_re     [LoopCars];
  int     loop_prev_im     [LoopCars];
  int     loop_cur_re      [LoopCars];
  int     loop_cur_im      [LoopCars];
  real    loop_carrier;
  real    loop_delay;
  int     loop_seq;
  int     loop_sym;
  int     loop_frame;
  int     loop_prev_ref;
  bit     loop_prev_valid;
  int     loop_prev_seq;
  int     loop_prev_sym;
  int     loop_prev_frame;
  int     loop_prev_slot;
  bit     loop_adjacent;
  bit     loop_cp_kind;
  int     loop_nco_tick;
  int     loop_ratio_tick;
  longint m_carrier;
  longint m_timing;
  int     slope_seen;
  int     slope_last;
  int     delta_last;
  bit     slope_fresh;
  bit     delta_fresh;
  int     ref_slope;
  bit     ref_slope_valid;
  longint m_mark_carrier   [       2];
  longint m_mark_timing    [       2];
  bit     ref_coherent;
  int     coherent_gated;
  longint m_slip_word;
  bit     slip_unsettled;
  bit     slip_slopes_skip;
  int     tick_nco_log     [       $];
  int     tick_ratio_log   [       $];

  // Loop filter reference, from the steps the unit reports. Whether a symbol
  // may update the loops is decided here from the descriptors sent.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_carrier = 0;
      m_timing  = 0;
    end else if (loop_phase && !int_phase) begin
      if ((u_dut.delta_valid || u_dut.slope_valid) && !loop_adjacent) begin
        fail($sformatf("loop error after seq %0d, which is not adjacent", loop_prev_seq));
      end
      if (u_dut.delta_valid) begin
        int shift;
        longint step;
        shift = LoopFftLog2 - 9;
        step  = ((longint'(u_dut.delta) * 32) + (longint'(1) << (shift - 1))) >>> shift;
        if (!cfg.hold_loops && loop_adjacent && !loop_gated && ref_coherent) begin
          m_carrier = longint'(int'(m_carrier + step));
        end
        delta_last  = int'(u_dut.delta);
        delta_fresh = 1'b1;
      end
      if (u_dut.slope_valid) begin
        longint product, step, limit;
        int shift;
        shift = LoopFftLog2 + 3;
        product = longint'(u_dut.slope) * longint'(cfg.ratio[31:16]);
        step = (product + (longint'(1) << (shift - 1))) >>> shift;
        limit = longint'(cfg.ratio) >>> 11;
        if (!cfg.hold_loops && loop_adjacent && !loop_gated && ref_coherent) begin
          m_timing = m_timing - step;
          if (m_timing > limit) m_timing = limit;
          if (m_timing < -limit) m_timing = -limit;
        end
        slope_last  = int'(u_dut.slope) >>> (LoopFftLog2 - 9);
        slope_fresh = 1'b1;
        slope_seen++;
      end
    end
  end

  // settled status, from the slopes the unit reports (section 6.4)
  int m_settle;
  int m_mean;
  int settled_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_settle = 0;
      m_mean   = 0;
    end else if (u_dut.slope_valid && !slip_slopes_skip) begin
      if (m_settle == 0) m_mean = int'(u_dut.slope) * 8;
      else m_mean = m_mean + ((int'(u_dut.slope) * 8 - m_mean) >>> 3);
      if (m_settle < 8) m_settle++;
    end
  end

  // Checkpoints of the loop reference at each symbol record (section 6.5),
  // restored from the judgements that this test itself gives
  function automatic longint clamp_timing(input longint value);
    longint limit;
    limit = longint'(cfg.ratio) >>> 11;
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  task automatic ref_record(input bit moved);
    m_mark_carrier[1] = m_mark_carrier[0];
    m_mark_timing[1]  = m_mark_timing[0];
    m_mark_carrier[0] = m_carrier;
    m_mark_timing[0]  = m_timing;
    if (!cfg.hold_loops && moved) begin
      m_mark_carrier[0] = m_mark_carrier[1];
      m_mark_timing[0] = m_mark_timing[1];
      m_carrier = m_mark_carrier[1];
      m_timing = clamp_timing(m_mark_timing[1]);
    end
  endtask

  // unit normal sample, Box-Muller on the seeded generator
  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(0, 32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic int clip_sample(input real value);
    int rounded;
    rounded = $rtoi($floor(value + 0.5));
    return (rounded > 32767) ? 32767 : ((rounded < -32768) ? -32768 : rounded);
  endfunction

  function automatic longint amplitude(input longint re, input longint im);
    longint a_re, a_im;
    a_re = (re < 0) ? -re : re;
    a_im = (im < 0) ? -im : im;
    return (a_re >= a_im) ? a_re + (a_im >>> 1) : a_im + (a_re >>> 1);
  endfunction

  // a term counts at least 4 in the norm
  function automatic longint term_norm(input longint re, input longint im);
    longint a;
    a = amplitude(re, im);
    return (a < 4) ? 4 : a;
  endfunction

  // Band rule of a CP or differential sum (section 6.5), exact in integers
  localparam int GroupLog2 = 9;

  task automatic group_add(inout longint group_re[longint], inout longint group_im[longint],
                           input int k, input longint t_re, input longint t_im);
    longint g;
    g = longint'(k) >>> GroupLog2;
    if (!group_re.exists(g)) begin
      group_re[g] = 0;
      group_im[g] = 0;
    end
    group_re[g] += t_re;
    group_im[g] += t_im;
  endtask

  function automatic bit group_rule(input longint group_re[longint],
                                    input longint group_im[longint], input longint norm);
    longint total;
    total = 0;
    foreach (group_re[g]) total += amplitude(group_re[g], group_im[g]);
    return total >= norm - (norm >>> 3);
  endfunction

  function automatic int turn_units(input real turns);
    real wrapped;
    wrapped = turns - $floor(turns + 0.5);
    return int'($rtoi(wrapped * 65536.0 + (wrapped >= 0.0 ? 0.5 : -0.5)));
  endfunction

  function automatic int wrap16(input int value);
    int v;
    v = value & 32'hFFFF;
    return (v >= 32768) ? v - 65536 : v;
  endfunction

  // group sum scaled to 10 bits signed (section 5.4)
  function automatic longint group_scale(input longint value, input longint spread);
    int shift;
    shift = 0;
    for (int b = 9; b < 40; b++) begin
      if (spread[b]) shift = b - 8;
    end
    return value >>> shift;
  endfunction

  // turn over 512 carriers from the steps between adjacent groups (5.4), in
  // 2^-16 turn, and whether any step was formed
  function automatic bit step_reference(ref longint group_re[longint],
                                        ref longint group_im[longint], output int turn);
    longint step_re, step_im, below_re, below_im, below_g;
    bit below_valid;
    step_re = 0;
    step_im = 0;
    below_re = 0;
    below_im = 0;
    below_g = 0;
    below_valid = 1'b0;
    turn = 0;
    foreach (group_re[g]) begin
      longint n_re, n_im, spread;
      spread = (group_re[g] < 0 ? -group_re[g] : group_re[g]) |
               (group_im[g] < 0 ? -group_im[g] : group_im[g]);
      n_re = group_scale(group_re[g], spread);
      n_im = group_scale(group_im[g], spread);
      if (below_valid && g == below_g + 1) begin
        step_re += n_re * below_re + n_im * below_im;
        step_im += n_im * below_re - n_re * below_im;
      end
      below_valid = 1'b1;
      below_g = g;
      below_re = n_re;
      below_im = n_im;
    end
    if (step_re == 0 && step_im == 0) return 1'b0;
    turn = turn_units($atan2(real'(step_im), real'(step_re)) / (2.0 * 3.14159265358979));
    return 1'b1;
  endfunction

  // slope of the symbol just built, from the rule of the datasheet
  task automatic slope_reference(input int flip, input string where);
    longint norm;
    longint group_re[longint], group_im[longint];
    norm = 0;
    for (int k = 0; k < LoopCars; k++) begin
      if (cp_flag[0][k]) begin
        longint p_re, p_im, t_re, t_im;
        p_re = longint'(loop_cur_re[k]) * loop_prev_re[k] + longint'(loop_cur_im[k]) * loop_prev_im[k];
        p_im = longint'(loop_cur_im[k]) * loop_prev_re[k] - longint'(loop_cur_re[k]) * loop_prev_im[k];
        t_re = (p_re + 1024) >>> 11;
        t_im = (p_im + 1024) >>> 11;
        norm += term_norm(t_re, t_im);
        group_add(group_re, group_im, k, t_re, t_im);
      end
    end
    ref_slope_valid = step_reference(group_re, group_im, ref_slope);
    ref_coherent = group_rule(group_re, group_im, norm);
  endtask

  // sum of a symbol without continual pilots, pilot signs removed
  // Its norm is formed as the channel estimator does, at the scale of the sum.
  task automatic send_loop_diff(input int sign_product, input string where);
    longint sum_re, sum_im, norm, total;
    longint group_re[longint], group_im[longint];
    sum_re = 0;
    sum_im = 0;
    norm   = 0;
    for (int k = 0; k < LoopCars; k++) begin
      if (cp_flag[0][k]) begin
        longint t_re, t_im;
        t_re = (longint'(loop_cur_re[k]) * loop_prev_re[k] +
                longint'(loop_cur_im[k]) * loop_prev_im[k] + 1024) >>> 11;
        t_im = (longint'(loop_cur_im[k]) * loop_prev_re[k] -
                longint'(loop_cur_re[k]) * loop_prev_im[k] + 1024) >>> 11;
        sum_re += t_re;
        sum_im += t_im;
        norm += term_norm(t_re, t_im);
        group_add(group_re, group_im, k, t_re, t_im);
      end
    end
    total = 0;
    foreach (group_re[g]) total += amplitude(group_re[g], group_im[g]);
    ref_coherent = group_rule(group_re, group_im, norm);
    @(negedge clk);
    diff_valid <= 1'b1;
    diff.seq <= SeqW'(loop_seq);
    diff.re <= 32'(sum_re * sign_product);
    diff.im <= 32'(sum_im * sign_product);
    diff.norm <= 32'(norm);
    diff.total <= 32'(total);
    @(negedge clk);
    diff_valid <= 1'b0;
  endtask

  // The symbol lies the given number of symbol periods after the previous
  // one, with loop_seq, loop_sym and loop_frame set by the caller.
  // A residual of whole data carriers moves every pilot by that many places.
  // extra_turn and extra_delay turn the pilots of this symbol alone, and
  // moved tells the reference that the integer check reads a winner other
  // than 0 in it.
  task automatic send_loop_symbol(input real true_carrier, input real true_ratio,
                                  input string where, input zb_slot_e slot = SLOT_DATA,
                                  input int periods = 1, input real extra_turn = 0.0,
                                  input real extra_delay = 0.0, input bit moved = 1'b0,
                                  input real noise_rms = 0.0, input bit noise_everywhere = 1'b0);
    zb_fd_beat_t beat;
    real residual_word;
    real drift;
    int sign_now;
    int shift;
    bit words_frozen;

    // one tick at the boundary, then the symbol sees the loaded words
    @(negedge clk);
    tick_valid <= 1'b1;
    tick.desc.seq <= SeqW'(loop_seq);
    @(negedge clk);
    tick_valid <= 1'b0;
    repeat (3) @(negedge clk);
    check_words(where);
    words_frozen = loop_prev_valid && !loop_adjacent && !cfg.hold_loops;
    if (words_frozen) begin
      checks++;
      if (int'(nco_freq) != loop_nco_tick || int'(ratio) != loop_ratio_tick) begin
        fail($sformatf(
             "%s: word %h ratio %h moved from %h %h after a symbol that is not adjacent",
             where,
             nco_freq,
             ratio,
             loop_nco_tick,
             loop_ratio_tick
             ));
      end
    end
    loop_nco_tick   = int'(nco_freq);
    loop_ratio_tick = int'(ratio);
    tick_nco_log.push_back(loop_nco_tick);
    tick_ratio_log.push_back(loop_ratio_tick);

    // adjacency and kind from the descriptors this test sends
    loop_adjacent = loop_prev_valid && ((loop_seq - loop_prev_seq) % 256 == 1) &&
        (loop_frame == loop_prev_frame) && (loop_sym == loop_prev_sym + 1);
    loop_cp_kind = loop_prev_valid && ((loop_seq - loop_prev_seq) % 256 == 1) &&
        (slot == SLOT_DATA) && (loop_prev_slot == int'(SLOT_DATA));

    residual_word = true_carrier - real'(nco_freq - cfg.nco_freq);
    drift = real'(LoopNs) * (true_ratio - real'(ratio)) / true_ratio;
    loop_carrier += residual_word * real'(LoopNs) * real'(periods) / 4294967296.0;
    loop_delay += drift * real'(periods);
    sign_now = sym_words[0][loop_sym/32][loop_sym%32] ? -1 : 1;
    shift = $rtoi($floor(residual_word / 4194304.0 + 0.5));

    for (int k = 0; k < LoopCars; k++) begin
      loop_prev_re[k] = loop_cur_re[k];
      loop_prev_im[k] = loop_cur_im[k];
      loop_cur_re[k]  = 0;
      loop_cur_im[k]  = 0;
    end
    for (int k = 0; k < LoopCars; k++) begin
      real turns;
      turns = loop_carrier + extra_turn - (real'(k) - real'(LoopCars - 1) / 2.0) *
          (loop_delay + extra_delay) / real'(1 << LoopFftLog2);
      if (noise_rms > 0.0 && (cp_flag[0][k] || noise_everywhere)) begin
        loop_cur_re[k] = clip_sample(noise_rms * gauss());
        loop_cur_im[k] = clip_sample(noise_rms * gauss());
      end else if (cp_flag[0][k] && k + shift >= 0 && k + shift < LoopCars) begin
        loop_cur_re[k+shift] = sign_now *
            $rtoi($floor(LoopAmp * $cos(2.0 * 3.14159265358979 * turns) + 0.5));
        loop_cur_im[k+shift] = sign_now *
            $rtoi($floor(LoopAmp * $sin(2.0 * 3.14159265358979 * turns) + 0.5));
      end
    end
    ref_slope_valid = 1'b0;
    ref_coherent = 1'b1;
    if (loop_cp_kind) begin
      slope_reference((sign_now != loop_prev_ref) ? 1 : 0, where);
    end

    for (int k = 0; k < LoopCars; k++) begin
      beat = '0;
      beat.re = FdW'(loop_cur_re[k]);
      beat.im = FdW'(loop_cur_im[k]);
      beat.car = CarW'(k);
      beat.sos = (k == 0);
      beat.eos = (k == LoopCars - 1);
      beat.mark = MARK_NONE;
      if (k == 0) begin
        beat.desc.seq = SeqW'(loop_seq);
        beat.desc.slot = slot;
        beat.desc.bank = 1'b0;
        beat.desc.sym_idx = SymW'(loop_sym);
        beat.desc.frame_idx = FrmW'(loop_frame);
      end
      offer_beat(beat);
    end
    @(negedge clk);
    fd_valid <= 1'b0;
    ref_record(moved);
    if (loop_prev_valid && ((loop_seq - loop_prev_seq) % 256 == 1) && !loop_cp_kind) begin
      send_loop_diff(sign_now * loop_prev_ref, where);
    end
    if (loop_adjacent && !ref_coherent) coherent_gated++;
    loop_prev_ref   = sign_now;
    loop_prev_valid = 1'b1;
    loop_prev_seq   = loop_seq;
    loop_prev_sym   = loop_sym;
    loop_prev_frame = loop_frame;
    loop_prev_slot  = int'(slot);
    loop_seq++;
    loop_sym++;

    // the errors of this symbol reach the filters before the next tick
    slope_fresh = 1'b0;
    delta_fresh = 1'b0;
    repeat (60) @(negedge clk);
  endtask

  task automatic check_words(input string where);
    checks++;
    if (nco_freq !== NcoW'(cfg.nco_freq + NcoW'(m_carrier) + NcoW'(m_slip_word))) begin
      fail($sformatf(
           "%s: NCO word %h, filter reference %h",
           where,
           nco_freq,
           cfg.nco_freq + NcoW'(m_carrier) + NcoW'(m_slip_word)
           ));
    end
    if (settled !== (m_settle == 8 && m_mean >= -20480 && m_mean <= 20480 && !slip_unsettled)) begin
      fail($sformatf(
           "%s: timing settled %0d after %0d slopes, mean %0d/8", where, settled, m_settle, m_mean
           ));
    end
    if (settled) settled_seen++;
    if (ratio !== RatioW'(longint'(cfg.ratio) + m_timing)) begin
      fail(
          $sformatf(
          "%s: ratio %h, filter reference %h", where, ratio, RatioW'(longint'(cfg.ratio) + m_timing)
          ));
    end
  endtask

  // A symbol after a gap in sym_idx, after a frame change or after a gap
  // in seq makes no loop update, while adjacent symbols still do.
  task automatic loop_gap_symbol(input real true_carrier, input real true_ratio, input string where,
                                 input zb_slot_e slot, input int periods, input bit expect_update);
    send_loop_symbol(true_carrier, true_ratio, where, slot, periods);
    checks++;
    if (loop_adjacent != expect_update) begin
      fail($sformatf("%s: test rule gives adjacent %0d", where, loop_adjacent));
    end
    if (delta_fresh != expect_update) begin
      fail($sformatf("%s: carrier loop error %0d, expected %0d", where, delta_fresh, expect_update
           ));
    end
    if (slope_fresh != (expect_update && loop_cp_kind)) begin
      fail($sformatf(
           "%s: slope %0d, expected %0d", where, slope_fresh, expect_update && loop_cp_kind));
    end else if (slope_fresh && ref_slope_valid && (wrap16(
            slope_last - ref_slope
        ) > SlopeTol || wrap16(
            ref_slope - slope_last
        ) > SlopeTol)) begin
      fail($sformatf("%s: slope %0d, rule gives %0d", where, slope_last, ref_slope));
    end
    $display("%s: seq %0d frame %0d sym %0d, delta %0d (%0d), slope %0d (%0d)", where,
             loop_prev_seq, loop_prev_frame, loop_prev_sym, delta_last, delta_fresh, slope_last,
             slope_fresh);
  endtask

  task automatic run_gaps();
    real true_carrier, true_ratio;

    // new offsets keep both loops pulling through the gaps
    true_carrier = 30000.0;
    true_ratio   = real'(cfg.ratio) * (1.0 + 200.0e-6);
    loop_gap_symbol(true_carrier, true_ratio, "adjacent", SLOT_DATA, 1, 1'b1);
    loop_gap_symbol(true_carrier, true_ratio, "adjacent", SLOT_DATA, 1, 1'b1);

    loop_sym += 4;
    loop_gap_symbol(true_carrier, true_ratio, "symbol gap", SLOT_DATA, 5, 1'b0);
    loop_gap_symbol(true_carrier, true_ratio, "after symbol gap", SLOT_DATA, 1, 1'b1);

    // the next symbol index, but in the next frame
    loop_frame++;
    loop_gap_symbol(true_carrier, true_ratio, "frame change", SLOT_DATA, 3, 1'b0);
    loop_gap_symbol(true_carrier, true_ratio, "after frame change", SLOT_DATA, 1, 1'b1);

    loop_seq++;
    loop_gap_symbol(true_carrier, true_ratio, "seq gap", SLOT_DATA, 2, 1'b0);
    loop_gap_symbol(true_carrier, true_ratio, "after seq gap", SLOT_DATA, 1, 1'b1);

    // P2 of one frame chained to P2 of the next, as in the parameters-needed state
    loop_gap_symbol(true_carrier, true_ratio, "P2", SLOT_P2, 1, 1'b1);
    loop_frame++;
    loop_sym = 0;
    loop_gap_symbol(true_carrier, true_ratio, "P2 of next frame", SLOT_P2, 14, 1'b0);
    loop_gap_symbol(true_carrier, true_ratio, "second P2", SLOT_P2, 1, 1'b1);
    loop_gap_symbol(true_carrier, true_ratio, "data after P2", SLOT_DATA, 1, 1'b1);
    loop_gap_symbol(true_carrier, true_ratio, "data", SLOT_DATA, 1, 1'b1);
  endtask

  // Symbols of noise alone, far below the pilots and far above them, make
  // no update, and neither does the symbol after each run of them, whose sum
  // pairs it with noise. The words at the tick after the last gated symbol
  // equal those at the tick before the first noise symbol.
  task automatic run_fade(input real noise_rms, input int first, input int last, input string where,
                          input bit noise_everywhere = 1'b0);
    real true_carrier, true_ratio;
    int first_tick, gated_before;
    true_carrier = 45000.0 + real'(m_slip_word);
    true_ratio   = real'(cfg.ratio) * (1.0 - 150.0e-6);
    gated_before = coherent_gated;
    for (int n = 0; n < last + 4; n++) begin
      fade_noise = (n >= first && n <= last);
      send_loop_symbol(true_carrier, true_ratio, where, SLOT_DATA, 1, 0.0, 0.0, 1'b0,
                       fade_noise ? noise_rms : 0.0, noise_everywhere);
      if (n == first) first_tick = tick_nco_log.size() - 1;
      checks++;
      if (ref_coherent == (n >= first && n <= last + 1)) begin
        fail($sformatf("%s: symbol %0d reads coherent %0d in the reference", where, n, ref_coherent
             ));
      end
      $display("%s: symbol %0d, noise %0d, coherent %0d, delta %0d (%0d)", where, n, fade_noise,
               ref_coherent, delta_last, delta_fresh);
    end
    checks++;
    // the tick of symbol last + 2 follows the last gated symbol
    if (tick_nco_log[first_tick+last+2-first] != tick_nco_log[first_tick] ||
        tick_ratio_log[first_tick+last+2-first] != tick_ratio_log[first_tick]) begin
      fail($sformatf(
           "%s: words %h %h after the fade, %h %h before it",
           where,
           tick_nco_log[first_tick+last+2-first],
           tick_ratio_log[first_tick+last+2-first],
           tick_nco_log[first_tick],
           tick_ratio_log[first_tick]
           ));
    end
    if (coherent_gated - gated_before != last - first + 2) begin
      fail($sformatf(
           "%s: %0d symbols gated, expected %0d",
           where,
           coherent_gated - gated_before,
           last - first + 2
           ));
    end
    $display("%s: words %h %h kept over %0d gated symbols", where, tick_nco_log[first_tick],
             tick_ratio_log[first_tick], coherent_gated - gated_before);
    fade_noise = 1'b0;
  endtask

  // A P2 symbol of noise between P2 symbols, judged on its differential sum
  task automatic run_p2_noise();
    real true_carrier, true_ratio;
    int last;
    true_carrier = 41000.0;
    true_ratio   = real'(cfg.ratio) * (1.0 + 80.0e-6);
    loop_frame++;
    loop_sym = 0;
    loop_gap_symbol(true_carrier, true_ratio, "P2 after frame change", SLOT_P2, 20, 1'b0);
    loop_gap_symbol(true_carrier, true_ratio, "P2", SLOT_P2, 1, 1'b1);
    for (int n = 0; n < 3; n++) begin
      send_loop_symbol(true_carrier, true_ratio, "P2 noise", SLOT_P2, 1, 0.0, 0.0, 1'b0,
                       (n == 0) ? 300.0 : 0.0);
      checks++;
      if (ref_coherent != (n == 2)) begin
        fail($sformatf("P2 noise: symbol %0d reads coherent %0d in the reference", n, ref_coherent
             ));
      end
    end
    checks++;
    last = tick_nco_log.size() - 1;
    if (tick_nco_log[last] != tick_nco_log[last-2] || tick_ratio_log[last] != tick_ratio_log[last-2])
    begin
      fail($sformatf(
           "P2 noise: words %h %h after it, %h %h before it",
           tick_nco_log[last],
           tick_ratio_log[last],
           tick_nco_log[last-2],
           tick_ratio_log[last-2]
           ));
    end
    $display("P2 noise: words %h %h kept", tick_nco_log[last], tick_ratio_log[last]);
    loop_gap_symbol(true_carrier, true_ratio, "data after P2", SLOT_DATA, 1, 1'b1);
  endtask

  // A carrier step of one data carrier inside a symbol leaves its pilots on
  // their positions but turns them, so the integer check reads winner 0 and
  // the symbol updates both loops. The next symbol reads +1, which removes
  // that update, and the one after declares the slip.
  task automatic run_slip();
    real true_carrier, true_ratio;
    int nco_before, ratio_before, slips_before;
    true_carrier = 45000.0;
    true_ratio   = real'(cfg.ratio) * (1.0 - 150.0e-6);
    for (int n = 0; n < 6; n++) begin
      send_loop_symbol(true_carrier, true_ratio, "before slip");
    end
    slips_before = slips_seen;

    send_loop_symbol(true_carrier, true_ratio, "part-slipped", SLOT_DATA, 1, 0.2, 0.3);
    nco_before   = loop_nco_tick;
    ratio_before = loop_ratio_tick;
    checks++;
    if (!delta_fresh || !slope_fresh) begin
      fail("part-slipped symbol gave no loop error");
    end

    // slopes of the slipped symbols and the first corrected one stay out of
    // the settled mean (section 6.4)
    loop_gated = 1'b1;
    slip_slopes_skip = 1'b1;
    send_loop_symbol(true_carrier + 4194304.0, true_ratio, "first slipped", SLOT_DATA, 1, 0.0, 0.0,
                     1'b1);
    checks++;
    if (loop_nco_tick == nco_before || loop_ratio_tick == ratio_before) begin
      fail("part-slipped symbol moved neither word");
    end
    $display("part-slipped update: words %h %h to %h %h", nco_before, ratio_before, loop_nco_tick,
             loop_ratio_tick);

    slip_unsettled = 1'b1;
    send_loop_symbol(true_carrier + 4194304.0, true_ratio, "second slipped", SLOT_DATA, 1, 0.0, 0.0,
                     1'b1);
    checks++;
    if (loop_nco_tick != nco_before || loop_ratio_tick != ratio_before) begin
      fail($sformatf(
           "words %h %h after the first slipped symbol, %h %h before the part-slipped one",
           loop_nco_tick,
           loop_ratio_tick,
           nco_before,
           ratio_before
           ));
    end

    // the tick before the next symbol applies the step of +1
    m_slip_word = 64'sd4194304;
    send_loop_symbol(true_carrier + 4194304.0, true_ratio, "corrected");
    checks++;
    if (slips_seen != slips_before + 1 || slip_off_seen != 1) begin
      fail($sformatf(
           "%0d slips of %0d, expected one of +1", slips_seen - slips_before, slip_off_seen));
    end
    if (loop_nco_tick != nco_before + 4194304 || loop_ratio_tick != ratio_before) begin
      fail($sformatf(
           "words %h %h after the step, expected %h %h",
           loop_nco_tick,
           loop_ratio_tick,
           nco_before + 4194304,
           ratio_before
           ));
    end
    slip_slopes_skip = 1'b0;
    send_loop_symbol(true_carrier + 4194304.0, true_ratio, "after slip");
    loop_gated = 1'b0;
    slip_unsettled = 1'b0;
    send_loop_symbol(true_carrier + 4194304.0, true_ratio, "after slip");
    for (int n = 0; n < 6; n++) begin
      send_loop_symbol(true_carrier + 4194304.0, true_ratio, "after slip");
      $display("after slip: carrier residual %0d, delta %0d",
               $rtoi(true_carrier + 4194304.0 - real'(nco_freq - cfg.nco_freq)), delta_last);
    end
  endtask

  task automatic run_loops();
    real true_carrier, true_ratio, ppm, est_ppm, distance, lo_sum, hi_sum;
    int lo_count, hi_count, phys, first_err, last_err, first_tim, last_tim;

    // centre of the CPs of each of the two groups at 1K
    lo_sum   = 0.0;
    hi_sum   = 0.0;
    lo_count = 0;
    hi_count = 0;
    for (int k = 0; k < LoopCars; k++) begin
      if (cp_flag[0][k]) begin
        if (k >= (1 << GroupLog2)) begin
          hi_sum += k;
          hi_count++;
        end else begin
          lo_sum += k;
          lo_count++;
        end
      end
    end
    distance   = hi_sum / hi_count - lo_sum / lo_count;

    loop_phase = 1'b1;
    frac_valid <= 1'b0;
    int_valid  <= 1'b0;
    tick_valid <= 1'b0;
    cfg.run = 1'b1;
    cfg.hold_loops = 1'b1;
    cfg.nco_freq = 32'h0000_1000;
    cfg.ratio = 32'h1010_0000;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    loop_seq = 0;
    loop_sym = 2;
    loop_frame = 0;
    loop_prev_valid = 1'b0;
    loop_adjacent = 1'b0;
    loop_carrier = 0.0;
    loop_delay = 0.0;
    loop_prev_ref = 1;
    slope_seen = 0;
    m_slip_word = 0;
    slip_unsettled = 1'b0;
    slip_slopes_skip = 1'b0;
    for (int k = 0; k < 2; k++) begin
      m_mark_carrier[k] = 0;
      m_mark_timing[k]  = 0;
    end
    coherent_gated = 0;
    for (int k = 0; k < LoopCars; k++) begin
      loop_cur_re[k] = 0;
      loop_cur_im[k] = 0;
    end

    // held loops: the slope against a known sampling offset
    ppm = 150.0;
    true_ratio = real'(cfg.ratio) * (1.0 + ppm * 1.0e-6);
    true_carrier = 20000.0;
    for (int n = 0; n < 8; n++) begin
      send_loop_symbol(true_carrier, true_ratio, "held");
      if (n > 0) begin
        phys = turn_units(
            -(real'(LoopNs) * (true_ratio - real'(cfg.ratio)) / true_ratio) * distance / 1024.0);
        checks++;
        if (!slope_fresh || !ref_slope_valid) begin
          fail($sformatf("symbol %0d gave no slope", n));
        end else begin
          est_ppm = -real'(slope_last) / 65536.0 * 1024.0 / (distance * real'(LoopNs)) * 1.0e6;
          $display("slope %0d (rule %0d, offset %0d), %0.1f ppm for %0.1f ppm", slope_last,
                   ref_slope, phys, est_ppm, ppm);
          if (wrap16(
                  slope_last - ref_slope
              ) > SlopeTol || wrap16(
                  ref_slope - slope_last
              ) > SlopeTol) begin
            fail($sformatf("slope %0d, rule gives %0d", slope_last, ref_slope));
          end
          if ((est_ppm - ppm) > 0.03 * ppm || (ppm - est_ppm) > 0.03 * ppm) begin
            fail($sformatf("slope gives %0.1f ppm for %0.1f ppm", est_ppm, ppm));
          end
        end
      end
    end

    // released loops: carrier and sampling offset steps
    cfg.hold_loops = 1'b0;
    true_carrier = 60000.0;
    ppm = -300.0;
    true_ratio = real'(cfg.ratio) * (1.0 + ppm * 1.0e-6);
    first_err = 0;
    first_tim = 0;
    for (int n = 0; n < LoopSyms; n++) begin
      int carrier_err, timing_err;
      send_loop_symbol(true_carrier, true_ratio, "loop");
      carrier_err = $rtoi(true_carrier - real'(nco_freq - cfg.nco_freq));
      timing_err  = $rtoi(true_ratio - real'(ratio));
      if (n == 0) begin
        first_err = carrier_err;
        first_tim = timing_err;
      end
      last_err = carrier_err;
      last_tim = timing_err;
      $display("loop symbol %0d: carrier residual %0d, ratio residual %0d, delta %0d, slope %0d",
               n, carrier_err, timing_err, delta_last, slope_last);
    end
    checks++;
    if ((last_err > first_err / 50 + 50) || (-last_err > first_err / 50 + 50)) begin
      fail($sformatf("carrier residual %0d of %0d after %0d symbols", last_err, first_err, LoopSyms
           ));
    end
    if ((last_tim > (first_tim / 50 < 0 ? -first_tim / 50 : first_tim / 50) + 200) ||
        (-last_tim > (first_tim / 50 < 0 ? -first_tim / 50 : first_tim / 50) + 200)) begin
      fail($sformatf("ratio residual %0d of %0d after %0d symbols", last_tim, first_tim, LoopSyms));
    end
    checks++;
    if (!settled) fail("timing loop not reported settled after the released loops");
    $display("timing settled at %0d checks", settled_seen);

    run_gaps();
    run_fade(25.0, 2, 5, "deep fade");
    run_fade(12000.0, 3, 3, "noise burst");
    // noise on every carrier gives the integer check random sums to compare
    run_fade(25.0, 2, 9, "fade on every carrier", 1'b1);
    run_p2_noise();
    run_slip();
    // noise so faint that nearly every term rounds to 0, so that only the
    // floor of the norm keeps a group with one nonzero term from reading 1
    run_fade(15.0, 2, 5, "faint fade");

    // held again: nothing moves
    cfg.hold_loops = 1'b1;
    true_carrier   = 90000.0 + real'(m_slip_word);
    for (int n = 0; n < 4; n++) begin
      int nco_before, ratio_before;
      nco_before   = int'(nco_freq);
      ratio_before = int'(ratio);
      send_loop_symbol(true_carrier, true_ratio, "held again");
      checks++;
      if (n > 1 && (int'(nco_freq) != nco_before || int'(ratio) != ratio_before)) begin
        fail("a held loop moved");
      end
    end
    loop_phase = 1'b0;
  endtask

  // ===========================================================================
  // Integer carrier check
  // ===========================================================================
  // Runs of data symbols from the generator, each with its own FFT size, CP
  // list, channel and sampling drift, some with every carrier moved by one
  // or two places. The winner and slip of every symbol come from its NumPy
  // model, and the NCO integer term must move by the applied steps only.
  int int_moved;

  always @(posedge clk) begin
    if (rst_n && stat.int_slip) begin
      slips_seen++;
      slip_off_seen = int'(stat.int_off);
    end
    if (rst_n && int_phase && u_dut.slip_moved) begin
      int_moved++;
    end
  end

  task automatic run_int_check(input string dir);
    int fd_in;
    int num_syms, step_total, car, num_cp;
    int seq, sym, hold, tick_seq, moved, w, slip, log2n, cars, re, im;
    zb_fft_size_e size;
    int slips_before;
    int moved_before;
    int slips_total;
    logic [NcoW-1:0] int_start;
    zb_fd_beat_t beat;

    fd_in = $fopen({dir, "/../int_vec/int_check.txt"}, "r");
    if (fd_in == 0) begin
      $fatal(1, "no integer check vectors next to %s", dir);
    end
    void'($fscanf(fd_in, "%d %d", num_syms, step_total));

    loop_phase  = 1'b1;
    int_phase   = 1'b1;
    slips_total = 0;
    int_moved   = 0;
    int_start   = u_dut.u_loop_steer.int_acc_q;
    for (int s = 0; s < num_syms; s++) begin
      void'($fscanf(fd_in, "%d %d %d %d %d %d %d %d %d %d", seq, sym, hold, tick_seq, num_cp,
                    moved, w, slip, log2n, cars));
      size = zb_fft_size_e'(log2n - 10);
      cfg.hold_loops = hold[0];
      if (num_cp > 0) begin
        for (int k = 0; k < (1 << CarW); k++) begin
          cp_flag[1][k] = 1'b0;
        end
        for (int j = 0; j < num_cp; j++) begin
          void'($fscanf(fd_in, "%d", car));
          cp_flag[1][car] = 1'b1;
        end
      end

      // the tick of the slot whose window is tick_seq
      @(negedge clk);
      tick_valid <= 1'b1;
      tick.desc.seq <= SeqW'(tick_seq);
      @(negedge clk);
      tick_valid <= 1'b0;
      repeat (3) @(negedge clk);

      slips_before = slips_seen;
      moved_before = int_moved;
      for (int k = 0; k < cars; k++) begin
        void'($fscanf(fd_in, "%d %d", re, im));
        beat = '0;
        beat.re = FdW'(re);
        beat.im = FdW'(im);
        beat.car = CarW'(k);
        beat.sos = (k == 0);
        beat.eos = (k == cars - 1);
        beat.mark = MARK_NONE;
        beat.desc.seq = SeqW'(seq);
        beat.desc.slot = SLOT_DATA;
        beat.desc.bank = 1'b1;
        beat.desc.sym_idx = SymW'(sym);
        beat.desc.fft_size = size;
        offer_beat(beat);
      end
      @(negedge clk);
      fd_valid <= 1'b0;
      repeat (40) @(negedge clk);

      checks++;
      if (int_moved - moved_before != moved) begin
        fail($sformatf("int symbol %0d: winner other than 0 %0d, model %0d (winner %0d)", seq,
                       int_moved - moved_before, moved, w));
      end
      checks++;
      if (slips_seen - slips_before != slip) begin
        fail($sformatf("int symbol %0d: %0d slips, model %0d", seq, slips_seen - slips_before, slip
             ));
      end else if (slip != 0 && slip_off_seen != w) begin
        fail($sformatf("int symbol %0d: slip of %0d carriers, model %0d", seq, slip_off_seen, w));
      end
      slips_total += slip;
      if (slip != 0 || moved != 0) begin
        $display("int symbol %0d: winner %0d, slip %0d (%0d)", seq, w, slips_seen - slips_before,
                 slip);
      end
    end
    $fclose(fd_in);

    // a last tick takes any step still pending
    @(negedge clk);
    tick_valid <= 1'b1;
    @(negedge clk);
    tick_valid <= 1'b0;
    repeat (3) @(negedge clk);
    checks++;
    if (u_dut.u_loop_steer.int_acc_q - int_start != NcoW'(step_total)) begin
      fail($sformatf(
           "integer term moved by %h, model %h",
           u_dut.u_loop_steer.int_acc_q - int_start,
           NcoW'(step_total)
           ));
    end
    $display("integer check: %0d symbols, %0d slips, integer term moved by %h", num_syms,
             slips_total, u_dut.u_loop_steer.int_acc_q - int_start);
    int_phase = 1'b0;
    loop_phase = 1'b0;
    cfg.hold_loops = 1'b1;
  endtask

  // ===========================================================================
  // Sampling drift at 16K and 32K
  // ===========================================================================
  // Data symbols of guard 1/4 with about one CP in 66 carriers, whose pilots
  // turn by the drift of a sampling offset across the band. The test judges
  // every sum by the group rule in integers, and the unit must decide the
  // same. A sum of two signal symbols must be coherent, and a sum with a
  // symbol of noise in it must not.
  localparam int DriftMaxCars = 27265;
  localparam int DriftStratum = 66;
  localparam int DriftAmp = 6000;
  // the rounding of 14 CORDIC steps in each of the two angles
  localparam int DriftSlopeTol = 8;

  int    drift_prev_re    [DriftMaxCars];
  int    drift_prev_im    [DriftMaxCars];
  int    drift_cur_re     [DriftMaxCars];
  int    drift_cur_im     [DriftMaxCars];
  bit    drift_phase;
  int    drift_updates;
  bit    drift_coherent;
  bit    drift_gate;
  int    drift_slope;
  int    drift_slopes;

  always @(posedge clk) begin
    if (rst_n && drift_phase && u_dut.delta_valid) begin
      drift_updates++;
      drift_coherent = u_dut.coherent;
      drift_gate = u_dut.loop_gate;
    end
    if (rst_n && drift_phase && u_dut.slope_valid) begin
      drift_slope = int'(u_dut.slope) >>> (fft_log2(u_dut.size) - 9);
      drift_slopes++;
    end
  end

  // Symbols 6 and 7 hold noise 48 dB below the pilots and symbol 10 noise
  // 6 dB above them, where with_noise is set.
  task automatic run_drift(input zb_fft_size_e size, input int log2n, input int cars,
                           input real ppm, input bit hold, input int symbols, input bit with_noise,
                           input int guard_shift, input string where);
    real true_ratio, true_carrier, delay, carrier_turn, first_residual, residual;
    int ns, sign_now, updates_before, slopes_before, opened;
    bit noise_now, noise_prev, expect_coherent, ref_coh;
    zb_fd_beat_t beat;

    ns = (1 << log2n) + (1 << (log2n - guard_shift));
    cfg.hold_loops = hold;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int k = 0; k < (1 << CarW); k++) begin
      cp_flag[1][k] = 1'b0;
    end
    for (int low = 1; low + DriftStratum < cars; low += DriftStratum) begin
      int k;
      do begin
        k = low + $urandom_range(0, DriftStratum - 1);
      end while (k % 3 == 0);
      cp_flag[1][k] = 1'b1;
    end
    for (int w = 0; w < 128; w++) begin
      sym_words[1][w] = $urandom;
    end

    true_ratio = real'(cfg.ratio) * (1.0 + ppm * 1.0e-6);
    true_carrier = 20000.0;
    first_residual = true_ratio - real'(cfg.ratio);
    delay = 0.0;
    carrier_turn = 0.0;
    noise_prev = 1'b0;
    opened = 0;
    for (int k = 0; k < cars; k++) begin
      drift_cur_re[k] = 0;
      drift_cur_im[k] = 0;
    end

    for (int n = 0; n < symbols; n++) begin
      real noise_rms;
      longint norm;
      longint group_re[longint], group_im[longint];
      int ref_drift_slope;

      noise_rms = 0.0;
      if (with_noise && (n == 6 || n == 7)) noise_rms = 25.0;
      if (with_noise && n == 10) noise_rms = 12000.0;
      noise_now = noise_rms > 0.0;

      // one tick at the boundary, then the symbol sees the loaded words
      @(negedge clk);
      tick_valid <= 1'b1;
      tick.desc.seq <= SeqW'(n);
      @(negedge clk);
      tick_valid <= 1'b0;
      repeat (3) @(negedge clk);

      delay += real'(ns) * (true_ratio - real'(ratio)) / true_ratio;
      carrier_turn += (true_carrier - real'(nco_freq - cfg.nco_freq)) * real'(ns) / 4294967296.0;
      sign_now = sym_words[1][n/32][n%32] ? -1 : 1;
      for (int k = 0; k < cars; k++) begin
        drift_prev_re[k] = drift_cur_re[k];
        drift_prev_im[k] = drift_cur_im[k];
        drift_cur_re[k]  = 0;
        drift_cur_im[k]  = 0;
        if (cp_flag[1][k]) begin
          real turns;
          turns = carrier_turn - (real'(k) - real'(cars - 1) / 2.0) * delay / real'(1 << log2n);
          if (noise_now) begin
            drift_cur_re[k] = clip_sample(noise_rms * gauss());
            drift_cur_im[k] = clip_sample(noise_rms * gauss());
          end else begin
            drift_cur_re[k] = sign_now *
                $rtoi($floor(DriftAmp * $cos(2.0 * 3.14159265358979 * turns) + 0.5));
            drift_cur_im[k] = sign_now *
                $rtoi($floor(DriftAmp * $sin(2.0 * 3.14159265358979 * turns) + 0.5));
          end
        end
      end

      // judgement and slope of the sum in the test
      norm  = 0;
      for (int k = 0; k < cars; k++) begin
        if (cp_flag[1][k]) begin
          longint t_re, t_im;
          t_re = (longint'(drift_cur_re[k]) * drift_prev_re[k] +
                  longint'(drift_cur_im[k]) * drift_prev_im[k] + 1024) >>> 11;
          t_im = (longint'(drift_cur_im[k]) * drift_prev_re[k] -
                  longint'(drift_cur_re[k]) * drift_prev_im[k] + 1024) >>> 11;
          norm += term_norm(t_re, t_im);
          group_add(group_re, group_im, k, t_re, t_im);
        end
      end
      ref_coh = group_rule(group_re, group_im, norm);
      void'(step_reference(group_re, group_im, ref_drift_slope));
      expect_coherent = !noise_now && !noise_prev;

      updates_before = drift_updates;
      slopes_before = drift_slopes;
      for (int k = 0; k < cars; k++) begin
        beat = '0;
        beat.re = FdW'(drift_cur_re[k]);
        beat.im = FdW'(drift_cur_im[k]);
        beat.car = CarW'(k);
        beat.sos = (k == 0);
        beat.eos = (k == cars - 1);
        beat.mark = MARK_NONE;
        if (k == 0) begin
          beat.desc.seq = SeqW'(n);
          beat.desc.slot = SLOT_DATA;
          beat.desc.bank = 1'b1;
          beat.desc.sym_idx = SymW'(n);
          beat.desc.fft_size = size;
        end
        offer_beat(beat);
      end
      @(negedge clk);
      fd_valid <= 1'b0;
      repeat (80) @(negedge clk);

      if (n > 0) begin
        checks++;
        if (ref_coh != expect_coherent) begin
          fail($sformatf("%s: symbol %0d reads coherent %0d in the reference", where, n, ref_coh));
        end
        if (drift_updates != updates_before + 1 || drift_slopes != slopes_before + 1) begin
          fail($sformatf("%s: symbol %0d gave %0d phase steps and %0d slopes", where, n,
                         drift_updates - updates_before, drift_slopes - slopes_before));
        end else begin
          if (drift_coherent != ref_coh) begin
            fail($sformatf("%s: symbol %0d coherent %0d, rule gives %0d", where, n,
                           drift_coherent, ref_coh));
          end
          if (drift_gate != !expect_coherent) begin
            fail($sformatf("%s: symbol %0d gate %0d", where, n, drift_gate));
          end
          if (expect_coherent && (wrap16(drift_slope - ref_drift_slope) > DriftSlopeTol ||
                                  wrap16(ref_drift_slope - drift_slope) > DriftSlopeTol)) begin
            fail($sformatf("%s: symbol %0d slope %0d, rule gives %0d", where, n, drift_slope,
                           ref_drift_slope));
          end
        end
        if (!drift_gate) opened++;
      end
      residual = true_ratio - real'(ratio);
      $display("%s: symbol %0d, noise %0d, coherent %0d (rule %0d), gate %0d, slope %0d, ratio residual %0.0f",
               where, n, noise_now, drift_coherent, ref_coh, drift_gate, drift_slope, residual);
      noise_prev = noise_now;
    end

    // released loops pull the ratio in
    if (!hold) begin
      checks++;
      if ((residual < 0.0 ? -residual : residual) >
          0.05 * (first_residual < 0.0 ? -first_residual : first_residual)) begin
        fail($sformatf("%s: ratio residual %0.0f of %0.0f after %0d symbols", where, residual,
                       first_residual, symbols));
      end
    end
    $display("%s: gate open on %0d of %0d sums", where, opened, symbols - 1);
    cfg.hold_loops = 1'b1;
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
    loop_phase = 1'b0;
    int_phase = 1'b0;
    slips_seen = 0;
    slip_off_seen = 0;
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
    acq_start = 1'b0;
    loop_gated = 1'b0;
    drift_phase = 1'b0;
    drift_updates = 0;
    drift_slopes = 0;
    tick = '0;
    cfg = '0;
    // the loops are held until their own part of the test
    cfg.hold_loops = 1'b1;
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

    run_loops();
    checks++;
    if (slips_seen != 1) begin
      fail($sformatf("%0d integer slips before the integer part, expected 1", slips_seen));
    end
    run_int_check(dir);

    loop_phase  = 1'b1;
    int_phase   = 1'b1;
    drift_phase = 1'b1;
    run_drift(FFT_16K, 14, 13633, 50.0, 1'b1, 14, 1'b1, 2, "16K +50 ppm");
    run_drift(FFT_16K, 14, 13633, -50.0, 1'b1, 14, 1'b1, 2, "16K -50 ppm");
    run_drift(FFT_32K, 15, 27265, 50.0, 1'b1, 14, 1'b1, 2, "32K +50 ppm");
    run_drift(FFT_32K, 15, 27265, -50.0, 1'b1, 14, 1'b1, 2, "32K -50 ppm");
    run_drift(FFT_16K, 14, 13633, 50.0, 1'b0, 40, 1'b0, 2, "16K +50 ppm released");
    run_drift(FFT_32K, 15, 27265, 50.0, 1'b0, 40, 1'b0, 2, "32K guard 1/4 +50 ppm released");
    run_drift(FFT_32K, 15, 27265, -50.0, 1'b0, 40, 1'b0, 7, "32K guard 1/128 -50 ppm released");
    // beyond twice the old wrap of the halves, which settled on a false slope
    run_drift(FFT_32K, 15, 27265, 150.0, 1'b0, 40, 1'b0, 2, "32K guard 1/4 +150 ppm released");
    run_drift(FFT_1K, 10, 853, -400.0, 1'b0, 40, 1'b0, 2, "1K guard 1/4 -400 ppm released");
    run_drift(FFT_32K, 15, 27265, 400.0, 1'b0, 40, 1'b0, 7, "32K guard 1/128 +400 ppm released");
    drift_phase = 1'b0;
    int_phase   = 1'b0;
    loop_phase  = 1'b0;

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
