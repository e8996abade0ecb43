// =============================================================================
// tb_window_ctrl.sv : guard search, symbol timer and plan handshake test
// =============================================================================

module tb_window_ctrl;
  import zb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int MaxSamples = 524288;
  localparam int StartIdx = 32'hFFFF_8AD0;
  localparam int FefLen0 = 3001;
  localparam int FefLen1 = 777;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                 clk;
  logic                 rst_n;
  zb_cfg_t              cfg;
  logic                 td_valid;
  zb_td_t               td;
  logic                 acq_start;
  zb_p1_res_t           acq_p1;
  logic                 timer_stop;
  logic                 anchor_valid;
  logic          [31:0] anchor_end;
  zb_fft_size_e         anchor_fft;
  zb_guard_e            anchor_guard;
  logic                 anchor_keep;
  logic                 guard_valid;
  zb_guard_res_t        guard;
  logic                 plan_valid;
  logic                 plan_ready;
  zb_sym_desc_t         plan;
  logic                 tick_valid;
  zb_tick_t             tick;
  logic                 win_valid;
  zb_win_cmd_t          win;
  zb_aux_req_t          aux_req;
  zb_aux_rsp_t          aux_rsp;
  logic                 dp_valid;
  zb_dp_tap_t           dp;
  zb_win_stat_t         stat;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic   fft_td_valid;
  zb_td_t fft_td;

  zb_window_ctrl u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .td_valid_i    (td_valid),
      .td_i          (td),
      .acq_start_i   (acq_start),
      .acq_p1_i      (acq_p1),
      .timer_stop_i  (timer_stop),
      .anchor_valid_i(anchor_valid),
      .anchor_end_i  (anchor_end),
      .anchor_fft_i  (anchor_fft),
      .anchor_guard_i(anchor_guard),
      .anchor_keep_i (anchor_keep),
      .guard_valid_o (guard_valid),
      .guard_o       (guard),
      .plan_valid_i  (plan_valid),
      .plan_ready_o  (plan_ready),
      .plan_i        (plan),
      .tick_valid_o  (tick_valid),
      .tick_o        (tick),
      .win_valid_o   (win_valid),
      .win_o         (win),
      .fft_td_valid_o(fft_td_valid),
      .fft_td_o      (fft_td),
      .dp_valid_i    (dp_valid),
      .dp_i          (dp),
      .aux_o         (aux_req),
      .aux_i         (aux_rsp),
      .settled_i     (1'b1),
      .stat_o        (stat)
  );

  // ===========================================================================
  // Aux transform lent as by the P1 detector
  // ===========================================================================
  logic               lent_q;
  logic               aux_done;
  logic               aux_busy;
  logic               aux_rd_valid;
  logic signed [15:0] aux_rd_re;
  logic signed [15:0] aux_rd_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lent_q <= 1'b0;
    end else begin
      lent_q <= aux_req.req;
    end
  end

  zb_p1_aux u_aux (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clr_i       (aux_req.req && aux_req.clr),
      .flush_i     (aux_req.req && aux_req.flush),
      .load_valid_i(aux_req.req && aux_req.load_valid),
      .load_pos_i  (aux_req.load_pos),
      .load_re_i   (aux_req.load_re),
      .load_im_i   (aux_req.load_im),
      .start_i     (aux_req.req && aux_req.start),
      .done_o      (aux_done),
      .busy_o      (aux_busy),
      .rd_valid_i  (aux_req.req && aux_req.rd_valid),
      .rd_bin_i    (aux_req.rd_bin),
      .rd_valid_o  (aux_rd_valid),
      .rd_re_o     (aux_rd_re),
      .rd_im_o     (aux_rd_im)
  );

  always_comb begin
    aux_rsp          = '0;
    aux_rsp.gnt      = aux_req.req;
    aux_rsp.done     = aux_done && lent_q;
    aux_rsp.rd_valid = aux_rd_valid && lent_q;
    aux_rsp.rd_re    = aux_rd_re;
    aux_rsp.rd_im    = aux_rd_im;
  end

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  int                   errors;
  int                   checks;
  int                   case_count;
  logic          [ 7:0] advances       [         3] = '{8'd0, 8'd4, 8'd255};
  int                   ticks_seen;
  int                   wins_seen;
  logic          [31:0] next_idx;
  logic          [31:0] last_sent;
  logic          [31:0] exp_bound;
  logic          [ 7:0] exp_seq;
  logic                 timer_armed;
  logic                 anchor_take;
  logic                 grid_anchored;
  // window lead A + Dt and move of a grid with a placement, -1 without one
  int                   placed_lead;
  int                   placed_move;
  int                   profiles;
  zb_win_cmd_t          win_last;
  logic                 guard_seen;
  int                   guards_seen;
  zb_guard_res_t        guard_seen_res;
  zb_sym_desc_t         plan_q         [         $];
  zb_tick_t             exp_ticks      [         $];
  zb_win_cmd_t          exp_wins       [         $];
  logic          [27:0] samples        [MaxSamples];

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t %s", $time, msg);
  endtask

  function automatic logic [31:0] slot_len(zb_sym_desc_t d);
    case (d.slot)
      SLOT_P1:  return 32'(P1Len);
      SLOT_FEF: return d.bank ? 32'(FefLen1) : 32'(FefLen0);
      default:  return (32'd1 << fft_log2(d.fft_size)) + 32'(guard_len(d.fft_size, d.guard));
    endcase
  endfunction

  // placed advance of a searched grid and the first boundary that carries a
  // window, against the P1 end
  int          place_adv;
  int          place_zone;
  int          place_ready;
  logic [31:0] place_end;

  // samples by which the FFT stream follows the TD stream
  localparam int FftDelay = 256;

  // window start after the slot boundary: the guard less the advance, which
  // is limited to half of the guard and to 128 on an anchored grid
  function automatic int window_offset(zb_sym_desc_t d, logic anchored);
    int g;
    int adv;
    g   = int'(guard_len(d.fft_size, d.guard));
    adv = int'(cfg.win_advance);
    if (adv > g / 2) adv = g / 2;
    if (adv > 128) adv = 128;
    return g - (anchored ? adv : place_adv);
  endfunction

  // every sample since the reset leaves once, in order, FftDelay samples late
  zb_td_t td_sent[$];

  // ===========================================================================
  // Plan source
  // ===========================================================================
  logic plan_taken;

  always @(negedge clk) begin
    if (!rst_n || timer_stop || acq_start) begin
      plan_valid <= 1'b0;
    end else if (plan_taken) begin
      plan_valid <= 1'b0;
    end else if (!plan_valid && plan_q.size() > 0 && ($urandom_range(0, 1) == 1)) begin
      plan_valid <= 1'b1;
      plan       <= plan_q[0];
    end
    plan_taken = 1'b0;
  end

  // ===========================================================================
  // Zone advance of a searched grid
  // ===========================================================================
  int zone_checks;

  int rtl_adv;

  always @(posedge clk) begin
    if (rst_n && u_dut.place_valid && !u_dut.anchor_done) begin
      rtl_adv = int'(u_dut.place_advance);
      zone_checks++;
      if (int'(u_dut.place_zone_advance) != place_zone) begin
        fail($sformatf("zone advance %0d, expected %0d", u_dut.place_zone_advance, place_zone));
      end
    end
  end

  // ===========================================================================
  // Expected ticks, windows and FFT samples
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      td_sent.delete();
    end else begin
      if (td_valid) begin
        td_sent.push_back(td);
      end
      if (fft_td_valid) begin
        checks++;
        if (td_sent.size() <= FftDelay || fft_td !== td_sent[0]) begin
          fail($sformatf(
               "FFT sample %0d after %0d strobes, expected %0d",
               fft_td.idx,
               td_sent.size(),
               td_sent[0].idx
               ));
        end
        void'(td_sent.pop_front());
      end
    end
    if (rst_n && plan_valid && plan_ready) begin
      zb_tick_t    t;
      zb_win_cmd_t w;
      checks++;
      if (!timer_armed) begin
        fail("descriptor taken before the timer was armed");
      end
      // the first slot of an anchored grid can begin before the anchor
      if (last_sent != exp_bound && !(anchor_take && $signed(last_sent - exp_bound) > 0)) begin
        fail($sformatf("boundary at sample %0d, expected %0d", last_sent, exp_bound));
      end
      t.start = exp_bound;
      t.desc = plan_q[0];
      t.desc.seq = exp_seq;
      exp_ticks.push_back(t);
      // a searched grid is windowed from the boundary where its placement is known
      if (t.desc.deliver && t.desc.slot inside {SLOT_P2, SLOT_DATA, SLOT_FC} &&
          (grid_anchored || $signed(
              exp_bound - place_end
          ) >= place_ready)) begin
        w.start = exp_bound + 32'(grid_anchored ? window_offset(t.desc, 1'b1) :
                                  int'(guard_len(t.desc.fft_size, t.desc.guard)) - place_adv);
        // without a profile a MISO run takes its reference at its first
        // window, 4 samples into the guard
        w.move = t.desc.miso ? MoveW'(int'(guard_len(t.desc.fft_size, t.desc.guard)) -
                                      window_offset(t.desc, grid_anchored) - 4) : '0;
        if (placed_lead >= 0) begin
          w.start = exp_bound + 32'(int'(guard_len(t.desc.fft_size, t.desc.guard)) - placed_lead);
          w.move  = MoveW'(placed_move);
        end
        w.desc = t.desc;
        exp_wins.push_back(w);
        exp_seq++;
      end
      anchor_take = 1'b0;
      exp_bound += slot_len(plan_q[0]);
      void'(plan_q.pop_front());
      plan_taken = 1'b1;
    end
    if (rst_n && tick_valid) begin
      ticks_seen++;
      checks++;
      if (exp_ticks.size() == 0) begin
        fail("unexpected tick");
      end else begin
        zb_tick_t t;
        t = exp_ticks.pop_front();
        if (tick !== t) begin
          fail($sformatf(
               "tick start %0d slot %0d seq %0d, expected start %0d slot %0d seq %0d",
               tick.start,
               tick.desc.slot,
               tick.desc.seq,
               t.start,
               t.desc.slot,
               t.desc.seq
               ));
        end
      end
    end
    if (rst_n && win_valid) begin
      win_last = win;
      wins_seen++;
      checks++;
      if (exp_wins.size() == 0) begin
        fail("unexpected window");
      end else begin
        zb_win_cmd_t w;
        w = exp_wins.pop_front();
        if (win !== w) begin
          fail($sformatf(
               "window start %0d seq %0d move %0d, expected start %0d seq %0d move %0d",
               win.start,
               win.desc.seq,
               win.move,
               w.start,
               w.desc.seq,
               w.move
               ));
        end
      end
    end
    if (rst_n && stat.profile_done) begin
      profiles++;
    end
    if (rst_n && guard_valid) begin
      guard_seen = 1'b1;
      guard_seen_res = guard;
      guards_seen++;
    end
  end

  // ===========================================================================
  // Sample source
  // ===========================================================================
  task automatic send_sample(input logic [27:0] value);
    repeat (4 + $urandom_range(0, 2)) @(negedge clk);
    td_valid <= 1'b1;
    td.re    <= value[13:0];
    td.im    <= value[27:14];
    td.idx   <= next_idx;
    last_sent = next_idx;
    next_idx  = next_idx + 1;
    @(negedge clk);
    td_valid <= 1'b0;
  endtask

  task automatic pulse_stop();
    @(negedge clk);
    timer_stop <= 1'b1;
    plan_q.delete();
    @(negedge clk);
    timer_stop <= 1'b0;
    timer_armed = 1'b0;
  endtask

  // ===========================================================================
  // One guard case
  // ===========================================================================
  task automatic run_case(input string dir, input string name, input int count, input int end_off,
                          input int mode, input int log2n, input int true_guard, input int delay,
                          input int model_found, input int model_guard, input int model_first,
                          input int echo, input int model_adv, input int model_ready,
                          input int model_zone, input logic handover = 1'b0);
    int fd;
    int n;
    int slots;
    logic [31:0] base;
    logic [31:0] end_idx;
    logic [13:0] re;
    logic [13:0] im;
    zb_sym_desc_t d;
    zb_slot_e pattern[10];
    logic abort_mid;
    int guards_before_abort;
    zb_guard_res_t case_res;
    zb_sym_desc_t case_plan[$];

    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    if (count > MaxSamples) begin
      fail({name, ": too many samples"});
      count = MaxSamples;
    end
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h %h", re, im));
      samples[i] = {im, re};
    end
    $fclose(fd);

    n = 1 << log2n;
    base = next_idx;
    grid_anchored = 1'b0;
    // no advance, the default, and one past half of every guard in turn
    cfg.win_advance = advances[case_count%3];
    case_count++;
    end_idx = base + 32'(end_off);
    place_adv = model_adv;
    place_zone = model_zone;
    place_ready = model_ready;
    place_end = end_idx;
    guard_seen = 1'b0;
    guards_seen = 0;
    abort_mid = (log2n == 10) && (true_guard % 2 == 1) && (delay < n);

    // plan for the slots after the guard
    pattern = '{
        SLOT_DATA,
        SLOT_DATA,
        SLOT_DATA,
        SLOT_FC,
        SLOT_P1,
        SLOT_FEF,
        SLOT_P2,
        SLOT_DATA,
        SLOT_P1,
        SLOT_FEF
    };
    slots = (log2n == 10) ? 10 : 3;
    for (int k = 0; k < slots; k++) begin
      d = '0;
      d.slot = (log2n == 10) ? pattern[k] : (k == 1 ? SLOT_P1 : SLOT_DATA);
      d.sym_idx = SymW'(k + model_first);
      d.frame_idx = FrmW'(k);
      d.fft_size = zb_fft_size_e'(log2n - 10);
      d.guard = zb_guard_e'(true_guard);
      d.deliver = (k != 2);
      d.bank = (k == 5);
      d.seq = 8'hA5;
      case_plan.push_back(d);
    end
    // with a handover the running grid keeps its plan up to the acquisition
    if (!handover) begin
      plan_q = case_plan;
      placed_lead = -1;
    end

    for (int i = 0; i < count; i++) begin
      send_sample(samples[i]);
      if (i == end_off + delay) begin
        acq_start      <= 1'b1;
        acq_p1         <= '0;
        acq_p1.end_idx <= end_idx;
        acq_p1.s2      <= {3'(mode), 1'b0};
        acq_p1.ok      <= 1'b1;
        if (handover) begin
          plan_q = case_plan;
          timer_armed = 1'b0;
          placed_lead = -1;
        end
        @(negedge clk);
        acq_start <= 1'b0;
      end
      if (guard_seen && !timer_armed && guard_seen_res.found) begin
        timer_armed = 1'b1;
        exp_bound = end_idx + 32'(model_first) *
            (32'(n) + 32'(guard_len(zb_fft_size_e'(log2n - 10), guard_seen_res.guard)));
      end
      // the plan must not run dry while the timer is armed
      if (timer_armed && plan_q.size() <= (abort_mid ? 4 : 0)) begin
        break;
      end
    end

    // run the timer through the planned slots on an idle stream
    while (plan_q.size() > (abort_mid ? 4 : 0) && guard_seen && guard_seen_res.found) begin
      send_sample('0);
      if (!timer_armed) begin
        timer_armed = 1'b1;
        exp_bound = end_idx + 32'(model_first) *
            (32'(n) + 32'(guard_len(zb_fft_size_e'(log2n - 10), guard_seen_res.guard)));
      end
    end
    repeat (10) @(negedge clk);
    guards_before_abort = guards_seen;

    // a new acquisition in mid-frame stops the timer, and its late P1 ends the search
    if (abort_mid) begin
      @(negedge clk);
      acq_start      <= 1'b1;
      acq_p1         <= '0;
      acq_p1.end_idx <= next_idx - 32'd3000;
      acq_p1.s2      <= {3'(mode), 1'b0};
      plan_q.delete();
      @(negedge clk);
      acq_start <= 1'b0;
      timer_armed = 1'b0;
      repeat (4) @(negedge clk);
      exp_ticks.delete();
      exp_wins.delete();
    end

    // guard result against the model and the transmitted guard
    case_res = guard_seen_res;
    checks++;
    if (!guard_seen) begin
      fail($sformatf("%s: no guard result", name));
    end else begin
      if (guard_seen_res.found !== 1'(model_found) ||
          guard_seen_res.guard !== zb_guard_e'(model_guard)) begin
        fail($sformatf(
             "%s: found %0d guard %0d, model found %0d guard %0d",
             name,
             guard_seen_res.found,
             guard_seen_res.guard,
             model_found,
             model_guard
             ));
      end
      if (delay < n && true_guard < 7 && guard_seen_res.guard !== zb_guard_e'(true_guard)) begin
        fail($sformatf("%s: guard %0d, transmitted %0d", name, guard_seen_res.guard, true_guard));
      end
      if (guard_seen_res.grid_start !== end_idx) begin
        fail($sformatf("%s: grid start %0d, expected %0d", name, guard_seen_res.grid_start, end_idx
             ));
      end
      if (guard_seen_res.first_sym !== SymW'(model_first)) begin
        fail($sformatf(
             "%s: first symbol %0d, model %0d", name, guard_seen_res.first_sym, model_first));
      end
    end
    if (exp_ticks.size() != 0 || exp_wins.size() != 0) begin
      fail($sformatf(
           "%s: %0d ticks and %0d windows missing", name, exp_ticks.size(), exp_wins.size()));
    end

    // stop the timer before the plan runs dry, then check that it stays quiet
    if (!abort_mid) begin
      pulse_stop();
    end
    begin
      int quiet_ticks;
      quiet_ticks = ticks_seen;
      for (int i = 0; i < 3000; i++) begin
        send_sample('0);
      end
      checks++;
      if (ticks_seen != quiet_ticks) begin
        fail($sformatf("%s: ticks after stop", name));
      end
    end
    checks++;
    if (guards_before_abort != 1 || guards_seen != (abort_mid ? 2 : 1)) begin
      fail($sformatf(
           "%s: %0d guard results before the abort and %0d in all",
           name,
           guards_before_abort,
           guards_seen
           ));
    end
    if (abort_mid && guard_seen_res.found) begin
      fail($sformatf("%s: late search reported a guard", name));
    end
    if (abort_mid) begin
      pulse_stop();
    end
    $display("case %s: mode %0d N %0d echo %0d sent guard %0d found %0d guard %0d", name, mode, n,
             echo, true_guard, case_res.found, case_res.guard);
  endtask

  // ===========================================================================
  // Anchor from a P1 peak
  // ===========================================================================
  // The anchor arrives lag samples after the P1 end while the timer runs an
  // old grid. The first symbol is windowed when its window starts more than
  // four samples after the last sample that the FFT has seen, otherwise the
  // grid starts one symbol later.
  task automatic run_anchor(input int log2n, input zb_guard_e gi, input int lag,
                            input logic [7:0] advance, input logic miso = 1'b0,
                            input int want_first = -1);
    zb_fft_size_e size;
    logic [31:0] p1_end;
    logic [31:0] first_window;
    logic [31:0] symbol;
    int first;
    zb_sym_desc_t d;
    int guards_before;

    size = zb_fft_size_e'(log2n - 10);
    cfg.win_advance = advance;
    placed_lead = -1;
    symbol = (32'd1 << log2n) + 32'(guard_len(size, gi));

    p1_end = next_idx + 32'd300;
    while (last_sent != p1_end + 32'(lag)) begin
      send_sample(28'(last_sent));
    end
    d = '0;
    d.fft_size = size;
    d.guard = gi;
    first_window = p1_end + 32'(window_offset(d, 1'b1));
    grid_anchored = 1'b1;
    first = ($signed(first_window - (last_sent - 32'(FftDelay))) > 4) ? 0 : 1;
    if (want_first >= 0 && first != want_first) begin
      fail($sformatf(
           "anchor %0d samples late at guard %0d windows symbol %0d first",
           lag,
           guard_len(
               size, gi
           ),
           first
           ));
    end

    // a grid left running by the last anchor is stopped by this one
    guards_before = guards_seen;
    @(negedge clk);
    plan_q.delete();
    exp_ticks.delete();
    exp_wins.delete();
    timer_stop   <= 1'b1;
    anchor_valid <= 1'b1;
    anchor_end   <= p1_end;
    anchor_fft   <= size;
    anchor_guard <= gi;
    @(negedge clk);
    timer_stop   <= 1'b0;
    anchor_valid <= 1'b0;
    // new frame from its first windowed symbol, then an open-ended grid
    for (int k = 0; k < 3; k++) begin
      d = '0;
      d.slot = SLOT_P2;
      d.sym_idx = SymW'(first + k);
      d.fft_size = size;
      d.guard = gi;
      d.deliver = 1'b1;
      d.miso = miso;
      plan_q.push_back(d);
    end
    for (int k = 0; k < 4; k++) begin
      d = '0;
      d.slot = SLOT_DATA;
      d.sym_idx = SymW'(first + 3 + k);
      d.fft_size = size;
      d.guard = gi;
      d.miso = miso;
      plan_q.push_back(d);
    end
    repeat (3) @(negedge clk);

    checks++;
    if (guards_seen != guards_before + 1) begin
      fail($sformatf(
           "anchor N %0d lag %0d: %0d guard results", 1 << log2n, lag, guards_seen - guards_before
           ));
    end else if (!guard_seen_res.found || guard_seen_res.guard !== gi ||
                 guard_seen_res.grid_start !== p1_end ||
                 guard_seen_res.first_sym !== SymW'(first)) begin
      fail($sformatf(
           "anchor N %0d lag %0d: found %0d guard %0d grid %0d first %0d, expected %0d %0d %0d",
           1 << log2n,
           lag,
           guard_seen_res.found,
           guard_seen_res.guard,
           guard_seen_res.grid_start,
           guard_seen_res.first_sym,
           gi,
           p1_end,
           first
           ));
    end
    timer_armed = 1'b1;
    anchor_take = 1'b1;
    exp_bound   = p1_end + 32'(first) * symbol;
    while (plan_q.size() > 4) begin
      send_sample(28'(last_sent));
    end
    repeat (10) @(negedge clk);
    checks++;
    if (exp_ticks.size() != 0 || exp_wins.size() != 0) begin
      fail($sformatf(
           "anchor N %0d lag %0d: %0d ticks and %0d windows missing",
           1 << log2n,
           lag,
           exp_ticks.size(),
           exp_wins.size()
           ));
    end
    $display("anchor N %0d guard %0d lag %0d advance %0d: first symbol %0d", 1 << log2n, gi, lag,
             advance, first);
  endtask

  // ===========================================================================
  // Placement across anchors
  // ===========================================================================
  localparam int MaxGrid = 2048;
  localparam int ProfileTimeout = 400000;
  localparam int StreamLen = 10240;

  logic [15:0] grid_re[MaxGrid];
  logic [15:0] grid_im[MaxGrid];

  // The anchored grids carry the profiled channel in their prefixes, one
  // period of symbols from the P1 end on, for the prefix mean of the reading.
  logic [13:0] stream_re[StreamLen];
  logic [13:0] stream_im[StreamLen];
  logic [31:0] stream_base;

  function automatic logic [27:0] stream_value();
    int pos;
    pos = int'(next_idx - stream_base) % StreamLen;
    if (pos < 0) pos += StreamLen;
    return {stream_im[pos], stream_re[pos]};
  endfunction

  // A 1K guard 1/4 grid anchored lag samples after its P1 end, with P2
  // symbols 0 to 2 windowed and quiet P2 slots after them. lead is A + Dt.
  task automatic anchor_grid(input logic keep, input logic miso, input int lead, input int move,
                             input int quiet, input int lag);
    logic [31:0] p1_end;
    zb_sym_desc_t d;
    int guards_before;

    p1_end = next_idx + 32'd300;
    stream_base = p1_end;
    while (last_sent != p1_end + 32'(lag)) begin
      send_sample(stream_value());
    end
    guards_before = guards_seen;
    @(negedge clk);
    plan_q.delete();
    exp_ticks.delete();
    exp_wins.delete();
    timer_stop   <= 1'b1;
    anchor_valid <= 1'b1;
    anchor_keep  <= keep;
    anchor_end   <= p1_end;
    anchor_fft   <= FFT_1K;
    anchor_guard <= GI_1_4;
    @(negedge clk);
    timer_stop   <= 1'b0;
    anchor_valid <= 1'b0;
    anchor_keep  <= 1'b0;
    for (int k = 0; k < 3 + quiet; k++) begin
      d = '0;
      d.slot = SLOT_P2;
      d.sym_idx = SymW'(k);
      d.fft_size = FFT_1K;
      d.guard = GI_1_4;
      d.deliver = (k < 3);
      d.miso = miso;
      plan_q.push_back(d);
    end
    repeat (3) @(negedge clk);
    checks++;
    if (guards_seen != guards_before + 1 || guard_seen_res.grid_start !== p1_end ||
        guard_seen_res.first_sym !== '0) begin
      fail($sformatf(
           "anchor keep %0d: %0d results, first symbol %0d",
           keep,
           guards_seen - guards_before,
           guard_seen_res.first_sym
           ));
    end
    grid_anchored = 1'b1;
    placed_lead   = lead;
    placed_move   = move;
    timer_armed   = 1'b1;
    anchor_take   = 1'b1;
    exp_bound     = p1_end;
    while (plan_q.size() > quiet) begin
      send_sample(stream_value());
    end
    repeat (10) @(negedge clk);
    checks++;
    if (exp_ticks.size() != 0 || exp_wins.size() != 0) begin
      fail($sformatf(
           "anchor keep %0d miso %0d: %0d ticks and %0d windows missing",
           keep,
           miso,
           exp_ticks.size(),
           exp_wins.size()
           ));
    end
    $display("anchor keep %0d miso %0d: window lead %0d move %0d", keep, miso, lead, move);
  endtask

  // grid values of the last windowed symbol, then the end of its job, with
  // the quiet slots running for the prefix windows that the job waits for
  task automatic feed_profile(input int sl, input int grid_last);
    zb_sym_desc_t desc;
    int profiles_before;
    int count;

    desc = win_last.desc;
    profiles_before = profiles;
    for (int g = 0; g <= grid_last; g++) begin
      @(negedge clk);
      dp_valid        <= 1'b1;
      dp              <= '0;
      dp.re           <= grid_re[g];
      dp.im           <= grid_im[g];
      dp.first        <= (g == 0);
      dp.grid_last    <= CarW'(grid_last);
      dp.spacing_log2 <= 2'(sl);
      dp.desc         <= desc;
      @(negedge clk);
      dp_valid <= 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    count = 0;
    while (profiles == profiles_before && count < ProfileTimeout) begin
      send_sample(stream_value());
      count += 6;
    end
    repeat (20) @(negedge clk);
    checks++;
    if (profiles != profiles_before + 1) begin
      fail("no profile of the anchored grid");
    end
    $display("anchored profile: paths %0d..%0d, offset %0d, prefix mean %0d", int'($signed
             (stat.path_first)), int'($signed(stat.path_last)), int'($signed
             (u_dut.u_win_place.offset_q)), int'($signed(u_dut.prefix_mean)));
  endtask

  // The profile of the generator's q90_late case places the window of an
  // anchored grid. An anchor that keeps the grid keeps A and Dt, and a MISO
  // frame after it takes the reference on the earliest path. A kept anchor
  // too late for the kept window, a trial anchor and, through the handover to
  // the next guard case, an acquisition clear the placement.
  task automatic run_keep(input string dir);
    int fd;
    string name;
    int restart_flag, adv, size, guard_code, sl, grid_last, seq, threshold, exp_done;
    int exp_first, exp_last, exp_offset, miso, exp_ref, exp_mean, prefix;
    int   late_lag;
    logic found;

    found = 1'b0;
    fd = $fopen({dir, "/place_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "no place_cases.txt in %s", dir);
    while (!found && $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        name,
        restart_flag,
        adv,
        size,
        guard_code,
        sl,
        grid_last,
        seq,
        threshold,
        exp_done,
        exp_first,
        exp_last,
        exp_offset,
        miso,
        exp_ref,
        exp_mean,
        prefix
    ) == 17) begin
      found = (name == "q90_late");
    end
    $fclose(fd);
    if (!found || size != 0 || guard_code != int'(GI_1_4) || adv != 128 || exp_done != 1) begin
      $fatal(1, "no usable q90_late case in %s", dir);
    end
    fd = $fopen({dir, "/q90_late.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open q90_late.txt");
    for (int g = 0; g <= grid_last; g++) begin
      void'($fscanf(fd, "%h %h", grid_re[g], grid_im[g]));
    end
    $fclose(fd);
    fd = $fopen({dir, "/q90_late_td.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open q90_late_td.txt");
    for (int k = 0; k < StreamLen; k++) begin
      void'($fscanf(fd, "%h %h", stream_re[k], stream_im[k]));
    end
    $fclose(fd);

    // the anchored advance is 128, half of the guard
    cfg.win_advance  = 8'd255;
    cfg.dp_threshold = 16'(threshold);
    cfg.dp_interval  = 8'd8;

    anchor_grid(1'b0, 1'b0, adv, 0, 24, 70);
    feed_profile(sl, grid_last);
    anchor_grid(1'b1, 1'b0, adv + exp_offset, 0, 2, 70);
    anchor_grid(1'b1, 1'b1, adv + exp_offset, exp_offset - exp_ref, 2, 70);

    // A kept anchor so late that the kept window of P2 symbol 0 has passed
    // the FFT, while the plain window with no advance has not, starts as a
    // plain anchor at P2 symbol 0.
    late_lag = 2 * 256 - (adv + exp_offset) + 20;
    if (adv + exp_offset < 40) $fatal(1, "q90_late leaves no room for a late kept anchor");
    cfg.win_advance = 8'd0;
    anchor_grid(1'b1, 1'b0, 0, 0, 2, late_lag);
    cfg.win_advance = 8'd255;

    anchor_grid(1'b1, 1'b0, 0, 0, 2, 70);
    anchor_grid(1'b0, 1'b0, adv, 0, 2, 70);
    anchor_grid(1'b0, 1'b0, adv, 0, 24, 70);
    feed_profile(sl, grid_last);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string dir;
    int index;
    string name;
    int count, end_off, mode, log2n, true_guard, delay, model_found, model_guard, model_first;
    int echo, model_adv, model_ready, model_zone;
    int band_low, band_high;
    string index_names[2];
    string place_dir;
    logic  handover;

    if (!$value$plusargs("vec=%s", dir)) begin
      dir = "build/window/vec";
    end
    if (!$value$plusargs("place=%s", place_dir)) begin
      place_dir = "build/window/place";
    end
    errors = 0;
    checks = 0;
    zone_checks = 0;
    case_count = 0;
    ticks_seen = 0;
    wins_seen = 0;
    next_idx = StartIdx;
    last_sent = '0;
    exp_seq = '0;
    exp_bound = '0;
    timer_armed = 1'b0;
    anchor_take = 1'b0;
    grid_anchored = 1'b0;
    td_valid = 1'b0;
    td = '0;
    acq_start = 1'b0;
    acq_p1 = '0;
    timer_stop = 1'b0;
    anchor_valid = 1'b0;
    anchor_end = '0;
    anchor_fft = FFT_1K;
    anchor_guard = GI_1_128;
    anchor_keep = 1'b0;
    dp_valid = 1'b0;
    dp = '0;
    placed_lead = -1;
    placed_move = 0;
    profiles = 0;
    win_last = '0;
    plan_taken = 1'b0;
    plan = '0;
    cfg = '0;
    cfg.bank[0].fef_len = 24'(FefLen0);
    cfg.bank[1].fef_len = 24'(FefLen1);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // the first guard case starts while the placed grid still runs
    run_keep(place_dir);
    handover = 1'b1;

    index_names = '{"guard_cases.txt", "echo_cases.txt"};
    foreach (index_names[i]) begin
      index = $fopen({dir, "/", index_names[i]}, "r");
      if (index == 0) begin
        $fatal(1, "no case index %s in %s", index_names[i], dir);
      end
      while ($fscanf(
          index,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
          name,
          count,
          end_off,
          mode,
          log2n,
          true_guard,
          delay,
          model_found,
          model_guard,
          model_first,
          echo,
          model_adv,
          model_ready,
          model_zone
      ) == 14) begin
        run_case(dir, name, count, end_off, mode, log2n, true_guard, delay, model_found,
                 model_guard, model_first, echo, model_adv, model_ready, model_zone, handover);
        handover = 1'b0;
      end
      $fclose(index);
    end

    // placed advance against the middle half of the zone of the channel
    index = $fopen({dir, "/zone_cases.txt"}, "r");
    if (index == 0) begin
      $fatal(1, "no case index zone_cases.txt in %s", dir);
    end
    while ($fscanf(
        index,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        name,
        count,
        end_off,
        mode,
        log2n,
        true_guard,
        delay,
        model_found,
        model_guard,
        model_first,
        echo,
        model_adv,
        model_ready,
        model_zone,
        band_low,
        band_high
    ) == 16) begin
      rtl_adv = -1;
      run_case(dir, name, count, end_off, mode, log2n, true_guard, delay, model_found, model_guard,
               model_first, echo, model_adv, model_ready, model_zone);
      checks++;
      $display("zone case %s: advance %0d, middle half of the zone %0d to %0d", name, rtl_adv,
               band_low, band_high);
      if (rtl_adv < band_low || rtl_adv > band_high) begin
        fail($sformatf(
             "%s: advance %0d outside the middle half of the zone, %0d to %0d",
             name,
             rtl_adv,
             band_low,
             band_high
             ));
      end
    end
    $fclose(index);

    // anchors on both sides of the late limit
    run_anchor(10, GI_1_8, 70, 8'd0);
    run_anchor(10, GI_1_128, 70, 8'd0);
    run_anchor(11, GI_1_32, 315, 8'd0);
    run_anchor(11, GI_1_32, 316, 8'd0, 1'b1);
    run_anchor(11, GI_1_32, 311, 8'd4, 1'b1);
    run_anchor(11, GI_1_32, 312, 8'd4, 1'b1);
    run_anchor(12, GI_1_4, 90, 8'd255, 1'b1);
    // a trial snapped G + 19 samples behind its P1 end, at the reset advance
    run_anchor(13, GI_1_16, 531, 8'd255, 1'b0, 0);
    pulse_stop();

    // reset in mid-traffic, then a full case from the first clock after it
    plan_q.delete();
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          send_sample(28'(i));
        end
      end
      begin
        repeat (700) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        checks++;
        if (plan_ready || tick_valid || win_valid || guard_valid || aux_req.req) begin
          fail("outputs active in reset");
        end
        rst_n   = 1'b1;
        exp_seq = '0;
      end
    join
    index = $fopen({dir, "/guard_cases.txt"}, "r");
    void'($fscanf(
        index,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
        name,
        count,
        end_off,
        mode,
        log2n,
        true_guard,
        delay,
        model_found,
        model_guard,
        model_first,
        echo,
        model_adv,
        model_ready,
        model_zone
    ));
    $fclose(index);
    run_case(dir, name, count, end_off, mode, log2n, true_guard, delay, model_found, model_guard,
             model_first, echo, model_adv, model_ready, model_zone);

    $display("tb_window_ctrl: %0d checks, %0d zone checks, %0d ticks, %0d windows, %0d errors",
             checks, zone_checks, ticks_seen, wins_seen, errors);
    $display("tb_window_ctrl: %0d profiles", profiles);
    if (errors != 0) begin
      $fatal(1, "tb_window_ctrl FAILED");
    end
    $display("tb_window_ctrl PASSED");
    $finish;
  end

endmodule
