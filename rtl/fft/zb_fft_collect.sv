// =============================================================================
// zb_fft_collect.sv : window commands, set claim and sample writes
// =============================================================================

module zb_fft_collect
  import zb_pkg::*;
  import zb_fft_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        td_valid_i,
    input  zb_td_t                      td_i,
    input  logic                        win_valid_i,
    input  zb_win_cmd_t                 win_i,
    input  logic                        drop_i,
    // free sets, claimed at the window start sample
    input  logic            [ Sets-1:0] set_free_i,
    output logic                        claim_o,
    output logic                        claim_set_o,
    output logic signed     [MoveW-1:0] claim_move_o,
    output zb_sym_desc_t                claim_desc_o,
    output logic                        overflow_o,
    output zb_sym_desc_t                overflow_desc_o,
    // speculative collection
    output logic                        claim_spec_o,
    output logic                        relabel_o,
    output logic                        relabel_set_o,
    output zb_sym_desc_t                relabel_desc_o,
    output logic signed     [MoveW-1:0] relabel_move_o,
    output logic                        spec_free_o,
    output logic                        col_spec_o,
    // sample write into the collecting set
    output logic                        col_set_o,
    output logic                        wr_valid_o,
    output logic            [      1:0] wr_bank_o,
    output zb_fft_ram_req_t             wr_req_o,
    // last sample written, with the block magnitude of the window
    output logic                        done_o,
    output logic                        done_spec_o,
    output logic            [ MagW-1:0] done_mag_o
);

  `include "zb_assert.svh"

  localparam int CountW = FftLog2Max + 1;

  logic armed_q;
  zb_win_cmd_t cmd_q;
  logic dropping_q;
  logic active_q;
  logic set_q;
  logic odd_log2_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] last_q;
  logic [MagW-1:0] mag_q;

  logic resume;
  logic accept_cmd;
  logic start;
  logic any_free;
  logic claim;
  logic overflow;
  logic sample;
  logic last_sample;
  logic [CountW-1:0] position;
  logic odd_log2;
  logic [WordAW-1:0] word;
  logic seen_q;
  logic [SidxW-1:0] last_idx_q;
  zb_fft_smp_t stored;

  logic wr_valid_q;
  logic wr_last_q;
  logic wr_spec_q;
  logic [1:0] wr_bank_q;
  logic [BankAW-1:0] wr_addr_q;
  logic wr_half_q;
  zb_fft_smp_t wr_smp_q;

  logic spec_q;
  logic [SidxW-1:0] col_start_q;
  logic cmd_spec;
  logic win_spec;
  logic spec_start;
  logic spec_claim;
  logic relabel_active;
  logic relabel_new;
  logic relabel;
  logic passed;
  logic lost;
  logic regular;
  logic spec_cancel;
  logic keep;
  logic drop_active;

  // ===========================================================================
  // Command intake and drop mode
  // ===========================================================================
  // A command with deliver = 0 is speculative: it is collected only into a
  // free set, never raises overflow, outlives a drop and is freed at its end
  // unless a command with the same start relabels it first.
  assign cmd_spec = !cmd_q.desc.deliver;
  assign win_spec = !win_i.desc.deliver;

  assign resume = (win_i.desc.sym_idx == '0) && (win_i.desc.slot == SLOT_P2);
  assign passed = $signed(win_i.start - last_idx_q) <= 0 || (td_valid_i && td_i.idx == win_i.start);

  // Sets are tested at the start sample rather than at the command, so a set
  // whose unload ends in between can still be claimed.
  assign start = armed_q && td_valid_i && (td_i.idx == cmd_q.start) && (!drop_i || cmd_spec);
  assign any_free = |set_free_i;
  assign spec_start = start && cmd_spec;

  // relabel of a speculative window that is collecting or starts now
  assign relabel_active = active_q && spec_q && (win_i.start == col_start_q);
  assign relabel_new = spec_start && any_free && (win_i.start == cmd_q.start);
  assign relabel = win_valid_i && !win_spec && (relabel_active || relabel_new);
  // a command whose start has passed without a speculative window is lost
  assign lost = win_valid_i && !win_spec && !relabel && passed;
  assign regular = win_valid_i && !win_spec && !relabel && !lost;
  // a regular command ends a speculative collection, whose window it may overlap
  assign spec_cancel = regular && active_q && spec_q;

  assign accept_cmd = (win_valid_i && win_spec) || (regular && (!dropping_q || resume));
  assign spec_claim = spec_start && any_free && !regular;
  assign claim = (start && !cmd_spec && any_free) || spec_claim;
  assign overflow = (start && !cmd_spec && !any_free) || lost;

  // a drop ends a regular collection only
  assign keep = spec_q && !relabel;
  assign drop_active = drop_i && !spec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_idx_q <= '0;
    end else if (td_valid_i) begin
      last_idx_q <= td_i.idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      dropping_q <= 1'b0;
    end else begin
      if (accept_cmd) begin
        armed_q <= 1'b1;
      end else if (start || (drop_i && !cmd_spec)) begin
        armed_q <= 1'b0;
      end

      if (lost) begin
        dropping_q <= 1'b1;
      end else if (win_valid_i && !win_spec && resume) begin
        dropping_q <= 1'b0;
      end else if (overflow) begin
        dropping_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_cmd) begin
      cmd_q <= win_i;
    end
  end

  // ===========================================================================
  // Window collection
  // ===========================================================================
  assign sample = td_valid_i && (claim || (active_q && !drop_active && !spec_cancel));
  assign last_sample = sample && !claim && (count_q == last_q);
  assign position = claim ? '0 : count_q;
  assign odd_log2 = claim ? cmd_q.desc.fft_size[0] : odd_log2_q;
  assign word = WordAW'(position >> 1);
  assign stored.re = SmpW'(td_i.re) <<< 2;
  assign stored.im = SmpW'(td_i.im) <<< 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      count_q  <= '0;
      spec_q   <= 1'b0;
    end else begin
      if (claim) begin
        active_q <= 1'b1;
        count_q  <= CountW'(1);
        spec_q   <= cmd_spec && !relabel;
      end else if (drop_active || spec_cancel || last_sample) begin
        active_q <= 1'b0;
        spec_q   <= 1'b0;
      end else begin
        if (sample) begin
          count_q <= count_q + CountW'(1);
        end
        if (relabel) begin
          spec_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q       <= 1'b0;
      odd_log2_q  <= 1'b0;
      last_q      <= '0;
      col_start_q <= '0;
    end else if (claim) begin
      set_q       <= set_free_i[0] ? 1'b0 : 1'b1;
      odd_log2_q  <= cmd_q.desc.fft_size[0];
      last_q      <= (CountW'(1) << fft_log2(cmd_q.desc.fft_size)) - CountW'(1);
      col_start_q <= cmd_q.start;
    end
  end

  // block magnitude of the window as stored
  always_ff @(posedge clk_i) begin
    if (claim) begin
      mag_q <= mag_bits(stored.re) | mag_bits(stored.im);
    end else if (sample) begin
      mag_q <= mag_q | mag_bits(stored.re) | mag_bits(stored.im);
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_spec_q  <= 1'b0;
    end else begin
      wr_valid_q <= sample;
      wr_last_q  <= last_sample;
      wr_spec_q  <= last_sample && keep;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample) begin
      wr_bank_q <= bank_of(word, odd_log2);
      wr_addr_q <= bank_addr(word);
      wr_half_q <= position[0];
      wr_smp_q  <= stored;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_bank_o = wr_bank_q;
  assign wr_req_o.en = wr_valid_q;
  assign wr_req_o.we = 1'b1;
  assign wr_req_o.addr = wr_addr_q;
  assign wr_req_o.wmask = wr_half_q ? {{(WordW / 2) {1'b1}}, {(WordW / 2) {1'b0}}}
                                    : {{(WordW / 2) {1'b0}}, {(WordW / 2) {1'b1}}};
  assign wr_req_o.wdata = {wr_smp_q, wr_smp_q};

  assign claim_o = claim;
  assign claim_set_o = set_free_i[0] ? 1'b0 : 1'b1;
  assign claim_move_o = cmd_q.move;
  assign claim_desc_o = cmd_q.desc;
  assign overflow_o = overflow;
  assign overflow_desc_o = lost ? win_i.desc : cmd_q.desc;
  assign claim_spec_o = spec_claim;
  assign relabel_o = relabel;
  assign relabel_set_o = relabel_new ? claim_set_o : set_q;
  assign relabel_desc_o = win_i.desc;
  assign relabel_move_o = win_i.move;
  assign col_spec_o = spec_q;
  assign spec_free_o = spec_cancel;
  assign col_set_o = set_q;
  assign done_o = wr_last_q;
  assign done_spec_o = wr_spec_q;
  assign done_mag_o = mag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (td_valid_i) begin
      seen_q <= 1'b1;
    end
  end

  `ZB_ASSERT(collect_start_ahead, accept_cmd && seen_q |-> $signed(win_i.start - last_idx_q) > 0)
  // a waiting command is replaced only by a relabel or a later regular command
  `ZB_ASSERT(collect_one_waiting,
             win_valid_i && armed_q && !start && !drop_i && !cmd_spec |-> dropping_q && !resume)
  `ZB_ASSERT(collect_no_overlap, start |-> !active_q || spec_cancel)
  `ZB_ASSERT(collect_cmd_ahead, accept_cmd && td_valid_i |-> td_i.idx != win_i.start)
  `ZB_ASSERT_NEVER(collect_relabel_in_drop, relabel && drop_i)
  `ZB_ASSERT_NEVER(collect_spec_not_at_end, spec_cancel && last_sample)

endmodule
