// =============================================================================
// zb_fft.sv : memory-based radix-4 FFT, collect, compute and unload
// =============================================================================

module zb_fft
  import zb_pkg::*;
  import zb_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        td_valid_i,
    input  zb_td_t      td_i,
    input  logic        win_valid_i,
    input  zb_win_cmd_t win_i,
    // compute of collected symbols waits while hold is set
    input  logic        hold_i,
    // discard collected symbols not yet computed
    input  logic        drop_i,
    // frame ended early, an end-of-frame marker follows the last symbol
    input  logic        eof_i,
    // carrier stream
    output logic        fd_valid_o,
    input  logic        fd_ready_i,
    output zb_fd_beat_t fd_o,
    // events
    output logic        overflow_o,
    output logic        sat_o
);

  `include "zb_assert.svh"

  localparam int JobPtrW = $clog2(JobDepth);
  localparam int JobCountW = $clog2(JobDepth + 1);
  localparam int BudgetW = 20;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  zb_fft_set_e set_state_q[Sets];
  logic [Log2W-1:0] set_log2n_q[Sets];
  logic [MagW-1:0] set_mag_q[Sets];
  logic [ExpW-1:0] set_exp_q[Sets];
  logic [Sets-1:0] set_free;

  logic claim;
  logic claim_set;
  logic signed [MoveW-1:0] claim_move;
  zb_sym_desc_t claim_desc;
  logic overflow;
  zb_sym_desc_t overflow_desc;
  logic col_set;
  logic col_wr_valid;
  logic [1:0] col_wr_bank;
  zb_fft_ram_req_t col_req;
  logic col_done;
  logic [MagW-1:0] col_mag;
  zb_sym_desc_t last_desc_q;

  logic [Sets-1:0] queue_q;
  logic [1:0] queue_count_q;
  logic cmp_start;
  logic cmp_set_q;
  logic cmp_busy;
  logic cmp_done;
  logic [ExpW-1:0] cmp_exp;
  zb_fft_ram_req_t cmp_req[Banks];
  logic [WordW-1:0] cmp_rdata[Banks];
  logic cmp_sat;

  zb_fft_job_t job_q[JobDepth];
  logic [JobDepth-1:0] killed_q;
  logic [JobPtrW-1:0] head_q;
  logic [JobPtrW-1:0] tail_q;
  logic [JobCountW-1:0] job_count_q;
  logic push_first;
  logic push_second;
  zb_fft_job_t first_job;
  zb_fft_job_t second_job;
  zb_fft_job_t head_job;
  logic head_valid;
  logic head_skip;
  logic head_ready;
  logic unl_pop;
  logic head_pop;
  logic unl_set_q;
  zb_fft_ram_req_t unl_req[Banks];
  logic [WordW-1:0] unl_rdata[Banks];
  logic unl_done;

  zb_fft_ram_req_t ram_req[Sets][Banks];
  logic [WordW-1:0] ram_rdata[Sets][Banks];

  // ===========================================================================
  // Collection
  // ===========================================================================
  for (genvar s = 0; s < Sets; s++) begin : g_free
    assign set_free[s] = (set_state_q[s] == SET_FREE);
  end

  zb_fft_collect u_collect (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .td_valid_i     (td_valid_i),
      .td_i           (td_i),
      .win_valid_i    (win_valid_i),
      .win_i          (win_i),
      .drop_i         (drop_i),
      .set_free_i     (set_free),
      .claim_o        (claim),
      .claim_set_o    (claim_set),
      .claim_move_o   (claim_move),
      .claim_desc_o   (claim_desc),
      .overflow_o     (overflow),
      .overflow_desc_o(overflow_desc),
      .col_set_o      (col_set),
      .wr_valid_o     (col_wr_valid),
      .wr_bank_o      (col_wr_bank),
      .wr_req_o       (col_req),
      .done_o         (col_done),
      .done_mag_o     (col_mag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_desc_q <= '0;
    end else if (claim) begin
      last_desc_q <= claim_desc;
    end
  end

  // ===========================================================================
  // Set states
  // ===========================================================================
  for (genvar s = 0; s < Sets; s++) begin : g_set
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_state_q[s] <= SET_FREE;
      end else begin
        case (set_state_q[s])
          SET_FREE: begin
            if (claim && claim_set == 1'(s)) begin
              set_state_q[s] <= SET_COLLECT;
            end
          end
          SET_COLLECT: begin
            if (drop_i) begin
              set_state_q[s] <= SET_FREE;
            end else if (col_done) begin
              set_state_q[s] <= SET_FULL;
            end
          end
          SET_FULL: begin
            if (drop_i) begin
              set_state_q[s] <= SET_FREE;
            end else if (cmp_start && queue_q[0] == 1'(s)) begin
              set_state_q[s] <= SET_COMPUTE;
            end
          end
          SET_COMPUTE: begin
            if (cmp_done) begin
              set_state_q[s] <= SET_DONE;
            end
          end
          SET_DONE: begin
            if (unl_pop && head_job.mark == MARK_NONE && head_job.set == 1'(s)) begin
              set_state_q[s] <= SET_UNLOAD;
            end
          end
          default: begin
            if (unl_done) begin
              set_state_q[s] <= SET_FREE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (claim && claim_set == 1'(s)) begin
        set_log2n_q[s] <= Log2W'(fft_log2(claim_desc.fft_size));
      end
      if (col_done && col_set == 1'(s)) begin
        set_mag_q[s] <= col_mag;
      end
      if (cmp_done && cmp_set_q == 1'(s)) begin
        set_exp_q[s] <= cmp_exp;
      end
    end
  end

  // ===========================================================================
  // Compute order
  // ===========================================================================
  assign cmp_start = (queue_count_q != '0) && !hold_i && !drop_i && !cmp_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
    end else if (drop_i) begin
      queue_count_q <= '0;
    end else begin
      if (cmp_start) begin
        queue_q[0] <= queue_q[1];
      end
      if (col_done) begin
        queue_q[1'(queue_count_q-2'(cmp_start))] <= col_set;
      end
      queue_count_q <= queue_count_q + 2'(col_done) - 2'(cmp_start);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_set_q <= 1'b0;
    end else if (cmp_start) begin
      cmp_set_q <= queue_q[0];
    end
  end

  zb_fft_compute u_compute (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (cmp_start),
      .log2n_i    (set_log2n_q[queue_q[0]]),
      .mag_i      (set_mag_q[queue_q[0]]),
      .busy_o     (cmp_busy),
      .done_o     (cmp_done),
      .exp_o      (cmp_exp),
      .ram_req_o  (cmp_req),
      .ram_rdata_i(cmp_rdata),
      .sat_o      (cmp_sat)
  );

  // ===========================================================================
  // Output order
  // ===========================================================================
  assign push_first  = claim || overflow;
  assign push_second = eof_i;

  always_comb begin
    first_job      = '0;
    first_job.mark = MARK_DROP;
    first_job.desc = overflow_desc;
    if (claim) begin
      first_job.mark = MARK_NONE;
      first_job.set  = claim_set;
      first_job.move = claim_move;
      first_job.desc = claim_desc;
    end
    second_job      = '0;
    second_job.mark = MARK_EOF;
    second_job.desc = claim ? claim_desc : last_desc_q;
  end

  assign head_job = job_q[head_q];
  assign head_valid = (job_count_q != '0);
  assign head_skip = head_valid && killed_q[head_q];
  assign head_ready = head_valid && !killed_q[head_q]
      && (head_job.mark != MARK_NONE || set_state_q[head_job.set] == SET_DONE);
  assign head_pop = head_skip || unl_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      job_count_q <= '0;
      killed_q    <= '0;
    end else begin
      if (drop_i) begin
        for (int e = 0; e < JobDepth; e++) begin
          if (job_q[e].mark == MARK_NONE
              && (set_state_q[job_q[e].set] == SET_COLLECT
                  || set_state_q[job_q[e].set] == SET_FULL)) begin
            killed_q[e] <= 1'b1;
          end
        end
      end
      if (push_first) begin
        killed_q[tail_q] <= 1'b0;
      end
      if (push_second) begin
        killed_q[tail_q+JobPtrW'(push_first)] <= 1'b0;
      end
      tail_q <= tail_q + JobPtrW'(push_first) + JobPtrW'(push_second);
      head_q <= head_q + JobPtrW'(head_pop);
      job_count_q <= job_count_q + JobCountW'(push_first) + JobCountW'(push_second)
          - JobCountW'(head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_first) begin
      job_q[tail_q] <= first_job;
    end
    if (push_second) begin
      job_q[tail_q+JobPtrW'(push_first)] <= second_job;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unl_set_q <= 1'b0;
    end else if (unl_pop) begin
      unl_set_q <= head_job.set;
    end
  end

  // ===========================================================================
  // Unload
  // ===========================================================================
  zb_fft_unload u_unload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(head_ready),
      .job_mark_i (head_job.mark),
      .job_move_i (head_job.move),
      .job_desc_i (head_job.desc),
      .job_exp_i  (set_exp_q[head_job.set]),
      .job_pop_o  (unl_pop),
      .ram_req_o  (unl_req),
      .ram_rdata_i(unl_rdata),
      .done_o     (unl_done),
      .fd_valid_o (fd_valid_o),
      .fd_ready_i (fd_ready_i),
      .fd_o       (fd_o),
      .sat_o      (sat_o)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================
  for (genvar s = 0; s < Sets; s++) begin : g_bank_set
    for (genvar k = 0; k < Banks; k++) begin : g_bank
      always_comb begin
        ram_req[s][k] = '0;
        case (set_state_q[s])
          SET_COLLECT: begin
            if (col_wr_valid && col_wr_bank == 2'(k)) begin
              ram_req[s][k] = col_req;
            end
          end
          SET_COMPUTE: ram_req[s][k] = cmp_req[k];
          SET_UNLOAD:  ram_req[s][k] = unl_req[k];
          default:     ram_req[s][k] = '0;
        endcase
      end

      zb_ram_sp #(
          .Depth(BankDepth),
          .Width(WordW)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (ram_req[s][k].en),
          .we_i   (ram_req[s][k].we),
          .addr_i (ram_req[s][k].addr),
          .wmask_i(ram_req[s][k].wmask),
          .wdata_i(ram_req[s][k].wdata),
          .rdata_o(ram_rdata[s][k])
      );
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_rdata
    assign cmp_rdata[k] = ram_rdata[cmp_set_q][k];
    assign unl_rdata[k] = ram_rdata[unl_set_q][k];
  end

  assign overflow_o = overflow;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [BudgetW-1:0] cmp_cycles_q;
  logic [BudgetW-1:0] cmp_budget;
  logic [Sets-1:0] in_collect;
  logic [Sets-1:0] in_compute;
  logic [Sets-1:0] in_unload;
  logic [Sets-1:0] in_done;

  for (genvar s = 0; s < Sets; s++) begin : g_owner
    assign in_collect[s] = (set_state_q[s] == SET_COLLECT);
    assign in_compute[s] = (set_state_q[s] == SET_COMPUTE);
    assign in_unload[s]  = (set_state_q[s] == SET_UNLOAD);
    assign in_done[s]    = (set_state_q[s] == SET_DONE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_cycles_q <= '0;
    end else if (cmp_start) begin
      cmp_cycles_q <= '0;
    end else if (cmp_busy) begin
      cmp_cycles_q <= cmp_cycles_q + BudgetW'(1);
    end
  end

  // passes * (N/4 + 8) + 1
  assign cmp_budget = ((BudgetW'(set_log2n_q[cmp_set_q]) + BudgetW'(1)) >> 1)
      * ((BudgetW'(1) << (set_log2n_q[cmp_set_q] - Log2W'(2))) + BudgetW'(8)) + BudgetW'(1);

  `ZB_ASSERT_HOLD(fft_fd_hold, fd_valid_o, fd_ready_i, fd_o)
  `ZB_ASSERT_KNOWN(fft_fd_valid_known, fd_valid_o)
  `ZB_ASSERT(fft_one_collect, $onehot0(in_collect))
  `ZB_ASSERT(fft_one_compute, $onehot0(in_compute))
  `ZB_ASSERT(fft_one_unload, $onehot0(in_unload))
  `ZB_ASSERT(fft_collect_owner, col_wr_valid && !drop_i |-> set_state_q[col_set] == SET_COLLECT)
  `ZB_ASSERT(fft_compute_owner, cmp_busy |-> set_state_q[cmp_set_q] == SET_COMPUTE)
  `ZB_ASSERT(fft_claim_free, claim |-> set_state_q[claim_set] == SET_FREE)
  `ZB_ASSERT(fft_start_full, cmp_start |-> set_state_q[queue_q[0]] == SET_FULL)
  `ZB_ASSERT(fft_job_room,
             job_count_q + JobCountW'(push_first) + JobCountW'(push_second) <= JobCountW'(JobDepth))
  `ZB_ASSERT(fft_queue_room, col_done |-> queue_count_q < 2'(Sets) || cmp_start)
  `ZB_ASSERT(fft_compute_budget, cmp_done |-> cmp_cycles_q <= cmp_budget)
  `ZB_ASSERT(fft_no_clip, !cmp_sat)
  `ZB_ASSERT(fft_log2_supported, claim |-> fft_log2(claim_desc.fft_size) <= FftLog2Max)

  // the compute set is never written by the collection or read by the unload
  logic unl_reading;
  assign unl_reading = unl_req[0].en || unl_req[1].en || unl_req[2].en || unl_req[3].en;

  `ZB_ASSERT(fft_compute_not_collected, cmp_busy && col_wr_valid && !drop_i |-> col_set != cmp_set_q)
  `ZB_ASSERT(fft_unload_owner, unl_reading |-> set_state_q[unl_set_q] == SET_UNLOAD)
  // a marker job carries no set, so its pop must not move a computed set to unload
  `ZB_ASSERT(fft_marker_keeps_set,
             unl_pop && head_job.mark != MARK_NONE |=> (in_unload & $past(in_done)) == '0)

endmodule
