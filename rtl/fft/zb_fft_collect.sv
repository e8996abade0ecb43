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
    // sample write into the collecting set
    output logic                        col_set_o,
    output logic                        wr_valid_o,
    output logic            [      1:0] wr_bank_o,
    output zb_fft_ram_req_t             wr_req_o,
    // last sample written, with the block magnitude of the window
    output logic                        done_o,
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
  logic [1:0] wr_bank_q;
  logic [BankAW-1:0] wr_addr_q;
  logic wr_half_q;
  zb_fft_smp_t wr_smp_q;

  logic passed;
  logic lost;
  logic regular;

  // ===========================================================================
  // Command intake and drop mode
  // ===========================================================================
  assign resume = (win_i.desc.sym_idx == '0) && (win_i.desc.slot == SLOT_P2);
  assign passed = $signed(win_i.start - last_idx_q) <= 0 || (td_valid_i && td_i.idx == win_i.start);

  // Sets are tested at the start sample rather than at the command, so a set
  // whose unload ends in between can still be claimed.
  assign start = armed_q && td_valid_i && (td_i.idx == cmd_q.start) && !drop_i;
  assign any_free = |set_free_i;

  // a command whose start has passed is lost
  assign lost = win_valid_i && passed;
  assign regular = win_valid_i && !lost;

  assign accept_cmd = regular && (!dropping_q || resume);
  assign claim = start && any_free;
  assign overflow = (start && !any_free) || lost;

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
      end else if (start || drop_i) begin
        armed_q <= 1'b0;
      end

      if (lost) begin
        dropping_q <= 1'b1;
      end else if (win_valid_i && resume) begin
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
  assign sample = td_valid_i && (claim || (active_q && !drop_i));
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
    end else begin
      if (claim) begin
        active_q <= 1'b1;
        count_q  <= CountW'(1);
      end else if (drop_i || last_sample) begin
        active_q <= 1'b0;
      end else if (sample) begin
        count_q <= count_q + CountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q      <= 1'b0;
      odd_log2_q <= 1'b0;
      last_q     <= '0;
    end else if (claim) begin
      set_q      <= set_free_i[0] ? 1'b0 : 1'b1;
      odd_log2_q <= cmd_q.desc.fft_size[0];
      last_q     <= (CountW'(1) << fft_log2(cmd_q.desc.fft_size)) - CountW'(1);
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
    end else begin
      wr_valid_q <= sample;
      wr_last_q  <= last_sample;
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
  assign col_set_o = set_q;
  assign done_o = wr_last_q;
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

  `ZB_ASSERT(collect_delivered, win_valid_i |-> win_i.desc.deliver)
  `ZB_ASSERT(collect_start_ahead, accept_cmd && seen_q |-> $signed(win_i.start - last_idx_q) > 0)
  // a waiting command is replaced only in drop mode
  `ZB_ASSERT(collect_one_waiting,
             win_valid_i && armed_q && !start && !drop_i |-> dropping_q && !resume)
  `ZB_ASSERT(collect_no_overlap, start |-> !active_q)
  `ZB_ASSERT(collect_cmd_ahead, accept_cmd && td_valid_i |-> td_i.idx != win_i.start)

endmodule
