// =============================================================================
// tb_win_place.sv : delay profile jobs and window placement test
// =============================================================================

module tb_win_place;
  import zb_pkg::*;

  localparam int MaxValues = 10000;
  localparam int JobTimeout = 400000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                     clk_i;
  logic                     rst_ni;
  zb_cfg_t                  cfg;
  logic                     dp_valid;
  zb_dp_tap_t               dp;
  logic                     run;
  logic                     settled;
  zb_sym_desc_t             last;
  logic                     restart;
  logic                     keep;
  logic                     relatch;
  logic         [ SeqW-1:0] next_seq;
  logic                     ref_pending;
  logic                     prefix_valid;
  logic signed  [MoveW-1:0] prefix_mean;
  logic         [     13:0] advance;
  logic         [     13:0] zone_advance;
  zb_aux_req_t              aux_req;
  zb_aux_rsp_t              aux_rsp;
  logic                     res_valid;
  zb_dp_res_t               res;
  logic                     abort;
  logic signed  [MoveW-1:0] offset;
  logic signed  [MoveW-1:0] ref_offset;
  logic signed  [MoveW-1:0] ref_next;
  logic                     miso_sym = 1'b0;
  zb_slot_e                 sym_slot = SLOT_P2;
  logic                     relatch_miso;
  logic signed  [MoveW-1:0] move;
  logic                     placed;
  logic                     done;
  logic signed  [MoveW-1:0] path_first;
  logic signed  [MoveW-1:0] path_last;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  zb_delay_profile u_profile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .dp_valid_i    (dp_valid),
      .dp_i          (dp),
      .run_i         (run),
      .settled_i     (settled),
      .last_i        (last),
      .restart_i     (restart),
      .relatch_i     (relatch),
      .next_seq_i    (next_seq),
      .prefix_valid_i(prefix_valid),
      .prefix_mean_i (prefix_mean),
      .advance_i     (advance),
      .ref_offset_i  (ref_offset),
      .aux_o         (aux_req),
      .aux_i         (aux_rsp),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .abort_o       (abort)
  );

  zb_win_place u_place (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .keep_i        (keep),
      .relatch_i     (relatch),
      .advance_i     (advance),
      .zone_advance_i(zone_advance),
      .miso_i        (relatch_miso),
      .hold_i        (cfg.hold_window),
      .res_valid_i   (res_valid),
      .res_i         (res),
      .offset_o      (offset),
      .ref_offset_o  (ref_offset),
      .ref_next_o    (ref_next),
      .move_o        (move),
      .placed_o      (placed),
      .ref_pending_o (ref_pending),
      .done_o        (done),
      .path_first_o  (path_first),
      .path_last_o   (path_last)
  );

  // ===========================================================================
  // Aux transform lent as by the P1 detector
  // ===========================================================================
  logic               grant_en;
  logic               recall;
  logic               lent_q;
  logic               lend;
  logic               aux_done;
  logic               aux_busy;
  logic               aux_rd_valid;
  logic signed [15:0] aux_rd_re;
  logic signed [15:0] aux_rd_im;

  assign lend = aux_req.req && grant_en && !recall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_q <= 1'b0;
    end else begin
      lent_q <= lend;
    end
  end

  zb_p1_aux u_aux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (lend && aux_req.clr),
      .flush_i     ((lent_q && recall) || (lend && aux_req.flush)),
      .load_valid_i(lend && aux_req.load_valid),
      .load_pos_i  (aux_req.load_pos),
      .load_re_i   (aux_req.load_re),
      .load_im_i   (aux_req.load_im),
      .start_i     (lend && aux_req.start),
      .done_o      (aux_done),
      .busy_o      (aux_busy),
      .rd_valid_i  (lend && aux_req.rd_valid),
      .rd_bin_i    (aux_req.rd_bin),
      .rd_valid_o  (aux_rd_valid),
      .rd_re_o     (aux_rd_re),
      .rd_im_o     (aux_rd_im)
  );

  always_comb begin
    aux_rsp          = '0;
    aux_rsp.gnt      = lend;
    aux_rsp.recall   = lent_q && recall;
    aux_rsp.done     = aux_done && lent_q;
    aux_rsp.rd_valid = aux_rd_valid && lent_q;
    aux_rsp.rd_re    = aux_rd_re;
    aux_rsp.rd_im    = aux_rd_im;
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  int errors;
  int checks;
  int dones;
  int aborts;
  int requests;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t %s", $time, msg);
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && done) dones++;
    if (rst_ni && abort) aborts++;
    if (rst_ni && aux_req.req && !lent_q && lend) requests++;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic [15:0] values_re[MaxValues];
  logic [15:0] values_im[MaxValues];

  function automatic zb_sym_desc_t symbol(input int size, input int guard, input int seq,
                                          input int frame);
    zb_sym_desc_t d;
    d            = '0;
    d.slot       = sym_slot;
    d.fft_size   = zb_fft_size_e'(size);
    d.guard      = zb_guard_e'(guard);
    d.frame_idx  = FrmW'(frame);
    d.bank_valid = 1'b1;
    d.deliver    = 1'b1;
    d.seq        = SeqW'(seq);
    d.miso       = miso_sym;
    return d;
  endfunction

  task automatic pulse_restart(input int adv);
    @(negedge clk_i);
    restart <= 1'b1;
    advance <= 14'(adv);
    zone_advance <= 14'(adv >> 1);
    @(negedge clk_i);
    restart <= 1'b0;
  endtask

  // grid values of one symbol, with random gaps; recall_at aborts the job
  // that many values after its start when it is not negative
  task automatic send_symbol(input int size, input int guard, input int sl, input int grid_last,
                             input int seq, input int recall_at);
    for (int g = 0; g <= grid_last; g++) begin
      @(negedge clk_i);
      dp_valid        <= 1'b1;
      dp              <= '0;
      dp.re           <= values_re[g];
      dp.im           <= values_im[g];
      dp.first        <= (g == 0);
      dp.grid_last    <= CarW'(grid_last);
      dp.spacing_log2 <= 2'(sl);
      dp.desc         <= symbol(size, guard, seq, 0);
      recall          <= (g == recall_at);
      @(negedge clk_i);
      dp_valid <= 1'b0;
      recall   <= 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk_i);
    end
  endtask

  task automatic wait_idle();
    int count;
    count = 0;
    while ((aux_req.req || res_valid || u_place.delay_valid_q || u_place.conv_run_q ||
            u_place.prod_valid_q) && count < JobTimeout) begin
      @(negedge clk_i);
      count++;
    end
    repeat (8) @(negedge clk_i);
    if (count >= JobTimeout) fail("job did not end");
  endtask

  task automatic load_values(input string dir, input string name, input int grid_last);
    int fd;
    fd = $fopen({dir, "/", name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    for (int g = 0; g <= grid_last; g++) begin
      void'($fscanf(fd, "%h %h", values_re[g], values_im[g]));
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Vector cases against the generator
  // ===========================================================================
  int kept_offset;
  int kept_ref;
  int kept_mean;

  task automatic run_vectors(input string dir);
    int index;
    string name;
    int restart_flag, adv, size, guard, sl, grid_last, seq, threshold, exp_done;
    int exp_first, exp_last, exp_offset, miso, exp_ref, exp_mean, prefix;
    int dones_before;

    index = $fopen({dir, "/place_cases.txt"}, "r");
    if (index == 0) $fatal(1, "no place_cases.txt in %s", dir);
    while ($fscanf(
        index,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        name,
        restart_flag,
        adv,
        size,
        guard,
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
      load_values(dir, name, grid_last);
      prefix_mean  = MoveW'(exp_mean);
      prefix_valid = (prefix != 0);
      // 1 starts the timer, 2 moves the reference as a MISO frame start
      if (restart_flag == 1) pulse_restart(adv);
      if (restart_flag == 2) pulse_relatch(1'b1);
      cfg.dp_threshold = 16'(threshold);
      last = symbol(size, guard, seq, 0);
      miso_sym = (miso != 0);
      dones_before = dones;
      send_symbol(size, guard, sl, grid_last, seq, -1);
      miso_sym = 1'b0;
      wait_idle();
      checks++;
      if ((dones - dones_before) != exp_done) begin
        fail($sformatf("%s: %0d profiles done, expected %0d", name, dones - dones_before, exp_done
             ));
      end else if (exp_done != 0 && (path_first !== MoveW'(exp_first) ||
                                     path_last !== MoveW'(exp_last))) begin
        fail($sformatf(
             "%s: paths %0d..%0d, expected %0d..%0d",
             name,
             path_first,
             path_last,
             exp_first,
             exp_last
             ));
      end
      checks++;
      if (offset !== MoveW'(exp_offset)) begin
        fail($sformatf("%s: offset %0d, expected %0d", name, offset, exp_offset));
      end
      // the reference that a MISO frame start would take from this state
      @(negedge clk_i);
      relatch_miso <= 1'b1;
      @(negedge clk_i);
      checks++;
      if (ref_next !== MoveW'(exp_ref)) begin
        fail($sformatf("%s: MISO reference %0d, expected %0d", name, ref_next, exp_ref));
      end
      relatch_miso <= 1'b0;
      if (name == "q90_late") begin
        kept_offset = exp_offset;
        kept_ref = exp_ref;
        kept_mean = exp_mean;
      end
      $display("case %-14s paths %0d..%0d offset %0d reference %0d", name, path_first, path_last,
               offset, ref_next);
    end
    $fclose(index);
  endtask

  // ===========================================================================
  // Job start and abort rules, on the first vector symbol
  // ===========================================================================
  function automatic int expected_ref(input int first, input int adv, input int off);
    int target;
    int guard;
    guard  = int'(guard_len(zb_fft_size_e'(0), zb_guard_e'(6)));
    target = -(first + adv);
    if (target < off - guard) target = off - guard;
    if (target > off + guard) target = off + guard;
    return target;
  endfunction

  task automatic pulse_relatch(input logic miso);
    @(negedge clk_i);
    relatch      <= 1'b1;
    relatch_miso <= miso;
    @(negedge clk_i);
    relatch      <= 1'b0;
    relatch_miso <= 1'b0;
  endtask

  task automatic run_rules(input string dir);
    int dones_before;
    int aborts_before;
    int requests_before;
    int ref_exp;
    logic signed [MoveW-1:0] offset_before;

    load_values(dir, "q90_late", 284);
    prefix_mean = MoveW'(kept_mean);
    cfg.dp_threshold = 16'h0800;
    cfg.dp_interval = 8'd8;
    pulse_restart(128);

    // a P1 peak in mid-load, then in mid-transform
    last = symbol(0, 6, 0, 0);
    aborts_before = aborts;
    dones_before = dones;
    send_symbol(0, 6, 0, 284, 0, 100);
    wait_idle();
    checks++;
    if (aborts != aborts_before + 1 || dones != dones_before) begin
      fail($sformatf(
           "recall in load: %0d aborts, %0d profiles", aborts - aborts_before, dones - dones_before
           ));
    end
    fork
      send_symbol(0, 6, 0, 284, 1, -1);
      begin
        wait (aux_busy);
        repeat (200) @(negedge clk_i);
        recall <= 1'b1;
        @(negedge clk_i);
        recall <= 1'b0;
      end
    join
    wait_idle();
    checks++;
    if (aborts != aborts_before + 2 || dones != dones_before) begin
      fail($sformatf(
           "recall in transform: %0d aborts, %0d profiles",
           aborts - aborts_before,
           dones - dones_before
           ));
    end

    // an aborted job leaves the profile due, so the next symbol completes it
    send_symbol(0, 6, 0, 284, 2, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 1 || offset !== -16'sd58) begin
      fail($sformatf("after recall: %0d profiles, offset %0d", dones - dones_before, offset));
    end
    checks++;
    if (ref_pending || ref_offset !== '0) begin
      fail("a SISO placement left a reference move pending");
    end

    // not due before dp_interval symbols, due at it
    send_symbol(0, 6, 0, 284, 9, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 1) fail("profile before dp_interval symbols");
    send_symbol(0, 6, 0, 284, 10, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 2) fail("no profile at dp_interval symbols");

    // frame end too near, other frame, held window, no grant
    requests_before = requests;
    last = symbol(0, 6, 20, 0);
    last.sym_idx = SymW'(16 + 4 - 2);
    cfg.bank[0].l_data = 12'd4;
    send_symbol(0, 6, 0, 284, 30, -1);
    last = symbol(0, 6, 20, 1);
    send_symbol(0, 6, 0, 284, 40, -1);
    last = symbol(0, 6, 20, 0);
    cfg.hold_window = 1'b1;
    send_symbol(0, 6, 0, 284, 50, -1);
    cfg.hold_window = 1'b0;
    grant_en = 1'b0;
    offset_before = offset;
    send_symbol(0, 6, 0, 284, 60, -1);
    wait_idle();
    grant_en = 1'b1;
    checks++;
    if (dones != dones_before + 2 || requests != requests_before || offset !== offset_before) begin
      fail($sformatf(
           "job started outside its rules: %0d profiles, %0d grants",
           dones - dones_before,
           requests - requests_before
           ));
    end
    cfg.bank[0].l_data = 12'd100;

    // a frame start in mid-job ends it and takes the window as reference
    fork
      send_symbol(0, 6, 0, 284, 70, -1);
      begin
        wait (aux_req.rd_valid);
        pulse_relatch(1'b0);
      end
    join
    wait_idle();
    checks++;
    if (dones != dones_before + 2 || ref_offset !== offset || move !== '0) begin
      fail($sformatf(
           "relatch: %0d profiles, reference %0d, offset %0d",
           dones - dones_before,
           ref_offset,
           offset
           ));
    end
    checks++;
    if (ref_pending) fail("reference move still pending after a relatch");

    // no job on a symbol windowed before the reference moved
    next_seq = 8'd90;
    pulse_relatch(1'b0);
    send_symbol(0, 6, 0, 284, 89, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 2) fail("profile of a symbol before the reference moved");
    send_symbol(0, 6, 0, 284, 90, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 3) fail("no profile after the reference moved");

    // a MISO frame start puts the reference at the earliest path, and a
    // second one without a new profile keeps it
    ref_exp = expected_ref(int'(path_first), 128, int'(offset));
    for (int i = 0; i < 2; i++) begin
      pulse_relatch(1'b1);
      checks++;
      if (ref_offset !== MoveW'(ref_exp) || move !== offset - MoveW'(ref_exp)) begin
        fail($sformatf(
             "MISO relatch %0d: reference %0d, expected %0d, offset %0d",
             i,
             ref_offset,
             ref_exp,
             offset
             ));
      end
    end

    // a SISO frame start takes the window again
    pulse_relatch(1'b0);
    checks++;
    if (ref_offset !== offset || move !== '0) begin
      fail($sformatf("SISO relatch after MISO: reference %0d, offset %0d", ref_offset, offset));
    end

    // before a profile the MISO reference lies at the top of the quiet span
    pulse_restart(128);
    pulse_relatch(1'b1);
    checks++;
    if (ref_offset !== -16'sd64 || move !== 16'sd64) begin
      fail($sformatf("MISO relatch before a profile: reference %0d, move %0d", ref_offset, move));
    end

    // a held window keeps the reference at the window
    pulse_restart(128);
    cfg.hold_window = 1'b1;
    pulse_relatch(1'b1);
    cfg.hold_window = 1'b0;
    checks++;
    if (ref_offset !== '0 || move !== '0) begin
      fail($sformatf("MISO relatch with a held window: reference %0d", ref_offset));
    end
  endtask

  // ===========================================================================
  // Placement kept across a restart that continues the grid
  // ===========================================================================
  task automatic run_keep(input string dir);
    logic signed [MoveW-1:0] first_before;
    logic signed [MoveW-1:0] last_before;
    int dones_before;

    load_values(dir, "q90_late", 284);
    prefix_mean = MoveW'(kept_mean);
    cfg.dp_threshold = 16'h0800;
    cfg.dp_interval = 8'd8;
    next_seq = '0;
    last = symbol(0, 6, 0, 0);
    pulse_restart(128);
    send_symbol(0, 6, 0, 284, 0, -1);
    wait_idle();
    first_before = path_first;
    last_before  = path_last;

    // the stop and the start of a kept anchor
    for (int i = 0; i < 2; i++) begin
      @(negedge clk_i);
      restart <= 1'b1;
      keep    <= 1'b1;
      @(negedge clk_i);
      restart <= 1'b0;
      keep    <= 1'b0;
    end
    checks++;
    if (offset !== MoveW'(kept_offset) || !placed || ref_offset !== '0 ||
        path_first !== first_before || path_last !== last_before) begin
      fail($sformatf(
           "kept restart: offset %0d placed %0d reference %0d, expected %0d 1 0",
           offset,
           placed,
           ref_offset,
           kept_offset
           ));
    end
    pulse_relatch(1'b1);
    checks++;
    if (ref_offset !== MoveW'(kept_ref) || move !== MoveW'(kept_offset - kept_ref)) begin
      fail($sformatf("MISO reference after a kept restart %0d, expected %0d", ref_offset, kept_ref
           ));
    end

    // the first MISO job after a kept restart marks the reference for a move
    dones_before = dones;
    miso_sym = 1'b1;
    send_symbol(0, 6, 0, 284, 1, -1);
    miso_sym = 1'b0;
    wait_idle();
    checks++;
    if (dones != dones_before + 1 || !ref_pending || !placed) begin
      fail($sformatf(
           "MISO job after a kept restart: %0d profiles, pending %0d placed %0d",
           dones - dones_before,
           ref_pending,
           placed
           ));
    end
    pulse_relatch(1'b1);
    checks++;
    if (ref_pending) fail("reference move still pending after a kept restart and a relatch");

    // a plain restart clears what the kept one left
    pulse_restart(128);
    checks++;
    if (offset !== '0 || placed || ref_offset !== '0 || ref_pending) begin
      fail($sformatf(
           "restart after a kept one: offset %0d placed %0d reference %0d",
           offset,
           placed,
           ref_offset
           ));
    end
  endtask

  // ===========================================================================
  // Timer start and frame start during the conversion
  // ===========================================================================
  // The result leaves the profile a few clocks before the placement. A timer
  // start or a frame start in those clocks ends the job without a placement.
  task automatic run_conv_stop(input string dir);
    int dones_before;
    logic signed [MoveW-1:0] first_before;
    logic signed [MoveW-1:0] last_before;

    load_values(dir, "q90_late", 284);
    prefix_mean = MoveW'(kept_mean);
    cfg.dp_threshold = 16'h0800;
    cfg.dp_interval = 8'd8;
    next_seq = '0;
    last = symbol(0, 6, 0, 0);
    pulse_restart(128);
    first_before = path_first;
    last_before  = path_last;
    dones_before = dones;

    // frame start in the first clock of the conversion
    send_symbol(0, 6, 0, 284, 0, -1);
    wait (res_valid);
    @(negedge clk_i);
    pulse_relatch(1'b0);
    wait_idle();
    checks++;
    if (dones != dones_before || offset !== '0 || placed || ref_offset !== '0 ||
        path_first !== first_before || path_last !== last_before) begin
      fail($sformatf(
           "frame start in the conversion: %0d profiles, offset %0d placed %0d reference %0d",
           dones - dones_before,
           offset,
           placed,
           ref_offset
           ));
    end

    // timer start in the last clock of the conversion
    send_symbol(0, 6, 0, 284, 8, -1);
    wait (res_valid);
    repeat (5) @(negedge clk_i);
    pulse_restart(128);
    wait_idle();
    checks++;
    if (dones != dones_before || offset !== '0 || placed ||
        path_first !== first_before || path_last !== last_before) begin
      fail($sformatf(
           "timer start in the conversion: %0d profiles, offset %0d placed %0d",
           dones - dones_before,
           offset,
           placed
           ));
    end

    // the next job places as without the stops
    send_symbol(0, 6, 0, 284, 16, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 1 || offset !== MoveW'(kept_offset)) begin
      fail($sformatf(
           "job after the stopped conversions: %0d profiles, offset %0d, expected %0d",
           dones - dones_before,
           offset,
           kept_offset
           ));
    end
  endtask

  // ===========================================================================
  // Reference held for the prefix mean
  // ===========================================================================
  // Without sixteen published prefix windows the job keeps its bins and the aux
  // transform, and reads them once the prefix mean is valid.
  task automatic run_prefix_wait(input string dir);
    int dones_before;
    logic signed [MoveW-1:0] first_before;
    logic signed [MoveW-1:0] last_before;

    first_before = path_first;
    last_before  = path_last;
    load_values(dir, "q90_late", 284);
    prefix_mean = MoveW'(kept_mean);
    cfg.dp_threshold = 16'h0800;
    cfg.dp_interval = 8'd8;
    next_seq = '0;
    last = symbol(0, 6, 0, 0);
    pulse_restart(128);
    prefix_valid = 1'b0;
    dones_before = dones;
    send_symbol(0, 6, 0, 284, 0, -1);
    repeat (20000) @(negedge clk_i);
    checks++;
    if (dones != dones_before || !aux_req.req || !lent_q) begin
      fail($sformatf(
           "job without a prefix mean: %0d profiles, request %0d, lent %0d",
           dones - dones_before,
           aux_req.req,
           lent_q
           ));
    end
    prefix_valid = 1'b1;
    wait_idle();
    checks++;
    if (dones != dones_before + 1 || offset !== MoveW'(kept_offset)) begin
      fail($sformatf(
           "job after the prefix mean: %0d profiles, offset %0d, expected %0d",
           dones - dones_before,
           offset,
           kept_offset
           ));
    end
  endtask

  // ===========================================================================
  // Jobs on a time-interpolated grid
  // ===========================================================================
  task automatic run_settle(input string dir);
    int dones_before;
    int requests_before;

    load_values(dir, "q90_late", 284);
    prefix_mean = MoveW'(kept_mean);
    cfg.dp_interval = 8'd8;
    next_seq = '0;
    last = symbol(0, 6, 0, 0);
    dones_before = dones;
    requests_before = requests;

    // data symbols wait for the settled timing loop
    pulse_restart(128);
    settled  = 1'b0;
    sym_slot = SLOT_DATA;
    send_symbol(0, 6, 0, 284, 0, -1);
    wait_idle();
    checks++;
    if (dones != dones_before || requests != requests_before) begin
      fail("job on a data symbol before the timing loop settled");
    end
    settled = 1'b1;
    send_symbol(0, 6, 0, 284, 1, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 1) fail("no job on a data symbol with the timing loop settled");

    // a P2 symbol starts a job at any time, a later data symbol waits again
    pulse_restart(128);
    settled  = 1'b0;
    sym_slot = SLOT_P2;
    send_symbol(0, 6, 0, 284, 2, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 2) fail("no job on a P2 symbol before the timing loop settled");
    sym_slot = SLOT_DATA;
    send_symbol(0, 6, 0, 284, 10, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 2)
      fail("later job on a data symbol before the timing loop settled");
    settled = 1'b1;
    send_symbol(0, 6, 0, 284, 11, -1);
    wait_idle();
    checks++;
    if (dones != dones_before + 3)
      fail("no later job on a data symbol with the timing loop settled");
    sym_slot = SLOT_P2;
    settled  = 1'b1;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string dir;
    if (!$value$plusargs("vec=%s", dir)) dir = "build/window/place";
    errors = 0;
    checks = 0;
    dones = 0;
    aborts = 0;
    requests = 0;
    cfg = '0;
    cfg.dp_threshold = 16'h0800;
    cfg.bank[0].l_data = 12'd100;
    dp_valid = 1'b0;
    dp = '0;
    run = 1'b1;
    settled = 1'b1;
    last = '0;
    restart = 1'b0;
    keep = 1'b0;
    relatch = 1'b0;
    relatch_miso = 1'b0;
    next_seq = '0;
    advance = '0;
    zone_advance = '0;
    prefix_valid = 1'b1;
    prefix_mean = '0;
    grant_en = 1'b1;
    recall = 1'b0;
    rst_ni = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;

    run_vectors(dir);
    run_rules(dir);
    run_keep(dir);
    run_settle(dir);
    run_conv_stop(dir);
    run_prefix_wait(dir);

    $display("tb_win_place: %0d checks, %0d profiles, %0d aborts, %0d errors", checks, dones,
             aborts, errors);
    if (errors != 0) $fatal(1, "tb_win_place FAILED");
    $display("tb_win_place PASSED");
    $finish;
  end

endmodule
