// =============================================================================
// zb_fft_formal.sv : bank set ownership harness of zb_fft
// =============================================================================

module zb_fft_formal
  import zb_pkg::*;
  import zb_fft_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        td_valid_i,
    input zb_td_t      td_i,
    input logic        win_valid_i,
    input zb_win_cmd_t win_i,
    input logic        hold_i,
    input logic        drop_i,
    input logic        eof_i,
    input logic        fd_ready_i
);

  logic        fd_valid;
  zb_fd_beat_t fd;
  logic        overflow;
  logic        sat;

  zb_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .td_valid_i (td_valid_i),
      .td_i       (td_i),
      .win_valid_i(win_valid_i),
      .win_i      (win_i),
      .hold_i     (hold_i),
      .drop_i     (drop_i),
      .eof_i      (eof_i),
      .fd_valid_o (fd_valid),
      .fd_ready_i (fd_ready_i),
      .fd_o       (fd),
      .overflow_o (overflow),
      .sat_o      (sat)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Probes
  // ===========================================================================
  zb_fft_set_e state [Sets];
  logic        cmp_start;
  logic        cmp_busy;
  logic        cmp_done;
  logic        cmp_set;
  logic        cmp_bank_used;
  logic        unl_pop;
  logic        unl_done;
  logic        unl_set;
  logic        unl_bank_used;
  zb_mark_e    head_mark;
  logic        head_ready;
  logic        col_write;
  logic        col_set;

  assign state[0]   = u_fft.set_state_q[0];
  assign state[1]   = u_fft.set_state_q[1];
  assign cmp_start  = u_fft.cmp_start;
  assign cmp_busy   = u_fft.cmp_busy;
  assign cmp_done   = u_fft.cmp_done;
  assign cmp_set    = u_fft.cmp_set_q;
  assign unl_pop    = u_fft.unl_pop;
  assign unl_done   = u_fft.unl_done;
  assign unl_set    = u_fft.unl_set_q;
  assign head_mark  = u_fft.head_job.mark;
  assign head_ready = u_fft.head_ready;
  assign col_write  = u_fft.col_wr_valid;
  assign col_set    = u_fft.col_set;

  assign cmp_bank_used = u_fft.cmp_req[0].en || u_fft.cmp_req[1].en || u_fft.cmp_req[2].en ||
      u_fft.cmp_req[3].en;
  assign unl_bank_used = u_fft.unl_req[0].en || u_fft.unl_req[1].en || u_fft.unl_req[2].en ||
      u_fft.unl_req[3].en;

  // ===========================================================================
  // Compute and unload contracts
  // ===========================================================================
  // The compute and unload engines are left out. Their outputs are free,
  // within the rules below: the compute is busy from the clock after its
  // start and pulses done in the clock after busy falls, the unload takes a
  // job only while idle and ends a set with done, and neither touches a bank
  // outside those spans.
  logic busy_q;
  logic start_seen_q;
  logic unloading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      start_seen_q <= 1'b0;
      unloading_q  <= 1'b0;
    end else begin
      busy_q       <= cmp_busy;
      start_seen_q <= cmp_start;
      if (unl_pop && head_mark == MARK_NONE) begin
        unloading_q <= 1'b1;
      end else if (unl_done) begin
        unloading_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (cmp_busy == (start_seen_q || (busy_q && !cmp_done)));
      assume (!cmp_done || busy_q);
      assume (!cmp_bank_used || cmp_busy);
      assume (!unl_pop || (head_ready && !unloading_q));
      assume (!unl_done || unloading_q);
      assume (!unl_bank_used || unloading_q);
    end
  end

  // ===========================================================================
  // Window control
  // ===========================================================================
  // Window control numbers the samples one by one and sends each command
  // before its start sample, and a window starts only after the one in
  // collection ends. These are the input assertions of zb_fft_collect.
  logic             seen_q;
  logic [SidxW-1:0] last_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= 1'b0;
      last_idx_q <= '0;
    end else if (td_valid_i) begin
      seen_q     <= 1'b1;
      last_idx_q <= td_i.idx;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(td_valid_i && seen_q) || td_i.idx == last_idx_q + 1'b1);
      assume (!(u_fft.u_collect.accept_cmd && seen_q) || $signed(win_i.start - last_idx_q) > 0);
      assume (!(u_fft.u_collect.accept_cmd && td_valid_i) || td_i.idx != win_i.start);
      assume (!win_valid_i || win_i.desc.deliver);
      assume (!u_fft.u_collect.start || !u_fft.u_collect.active_q);
      assume (!(win_valid_i && u_fft.u_collect.armed_q && !u_fft.u_collect.start && !drop_i) ||
              (u_fft.u_collect.dropping_q && !u_fft.u_collect.resume));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_compute_owner :
  assert property (@(posedge clk_i) !rst_ni || !cmp_busy || state[cmp_set] == SET_COMPUTE);
  a_compute_not_collected :
  assert property (@(posedge clk_i) !rst_ni || !(cmp_busy && col_write && !drop_i) ||
                   col_set != cmp_set);
  a_compute_not_unloaded :
  assert property (@(posedge clk_i) !rst_ni || !(cmp_busy && unloading_q) || unl_set != cmp_set);
  a_unload_owner :
  assert property (@(posedge clk_i) !rst_ni || !unloading_q || state[unl_set] == SET_UNLOAD);
  a_collect_owner :
  assert property (@(posedge clk_i) !rst_ni || !(col_write && !drop_i) ||
                   state[col_set] == SET_COLLECT);
  a_one_compute :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(state[0] == SET_COMPUTE && state[1] == SET_COMPUTE));
  a_one_collect :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(state[0] == SET_COLLECT && state[1] == SET_COLLECT));

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================
  logic [1:0] queue_count;
  logic       queue_head;
  logic       queue_next;

  assign queue_count = u_fft.queue_count_q;
  assign queue_head  = u_fft.queue_q[0];
  assign queue_next  = u_fft.queue_q[1];

  a_queue_range :
  assert property (@(posedge clk_i) !rst_ni || queue_count <= 2'd2);
  a_queue_head_full :
  assert property (@(posedge clk_i) !rst_ni || queue_count == '0 || state[queue_head] == SET_FULL);
  a_queue_next_full :
  assert property (@(posedge clk_i) !rst_ni || queue_count != 2'd2 ||
                   (state[queue_next] == SET_FULL && queue_next != queue_head));
  a_collect_active :
  assert property (@(posedge clk_i) !rst_ni || !(u_fft.u_collect.active_q ||
                   u_fft.u_collect.wr_valid_q) || state[col_set] == SET_COLLECT);
  a_done_owner :
  assert property (@(posedge clk_i) !rst_ni || !cmp_done || state[cmp_set] == SET_COMPUTE);

  for (genvar s = 0; s < Sets; s++) begin : g_set
    a_full_queued :
    assert property (@(posedge clk_i) !rst_ni || state[s] != SET_FULL ||
                     (queue_count != '0 && queue_head == 1'(s)) ||
                     (queue_count == 2'd2 && queue_next == 1'(s)));
    a_compute_running :
    assert property (@(posedge clk_i) !rst_ni || state[s] != SET_COMPUTE ||
                     (cmp_set == 1'(s) && (cmp_busy || cmp_done)));
    a_collect_running :
    assert property (@(posedge clk_i) !rst_ni || state[s] != SET_COLLECT ||
                     (col_set == 1'(s) && (u_fft.u_collect.active_q ||
                                           u_fft.u_collect.wr_last_q)));
  end

  // ===========================================================================
  // Unload bookkeeping
  // ===========================================================================
  // A set in unload always has its unload running, so at most one set is in
  // unload. This is proved apart from the ownership above.
`ifdef ZB_FORMAL_UNLOAD_RUNNING
  for (genvar s = 0; s < Sets; s++) begin : g_unload
    a_unload_running :
    assert property (@(posedge clk_i) !rst_ni || state[s] != SET_UNLOAD ||
                     (unl_set == 1'(s) && unloading_q));
  end

  a_one_unload :
  assert property (@(posedge clk_i) !rst_ni || !(state[0] == SET_UNLOAD && state[1] == SET_UNLOAD));
  // a marker pop leaves every computed set waiting for its own job
  logic             marker_pop_q;
  logic [Sets-1:0]  done_q;

  always_ff @(posedge clk_i) begin
    marker_pop_q <= rst_ni && unl_pop && head_mark != MARK_NONE;
    for (int s = 0; s < Sets; s++) begin
      done_q[s] <= state[s] == SET_DONE;
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_marker
    a_marker_keeps_set :
    assert property (@(posedge clk_i) !rst_ni || !(marker_pop_q && done_q[s]) ||
                     state[s] != SET_UNLOAD);
  end
`endif

endmodule
