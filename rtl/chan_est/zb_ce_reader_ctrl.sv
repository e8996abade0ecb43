// =============================================================================
// zb_ce_reader_ctrl.sv : reader entry order, start rule and runs
// =============================================================================

module zb_ce_reader_ctrl
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  zb_cfg_t                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // ring
    input  zb_ce_entry_t     [Slots-1:0] entry_i,
    input  zb_ce_entry_idx_t             wr_count_i,
    output zb_ce_entry_idx_t             rd_entry_o,
    output logic                         rd_started_o,
    // symbol run
    output logic                         start_o,
    output zb_ce_sym_t                   sym_o,
    input  logic                         ti_done_i,
    input  logic                         walk_done_i,
    // tap copy for the symbol waiting to start
    output logic                         taps_prep_o,
    input  logic                         taps_ready_i,
    // markers
    output logic                         mark_req_o,
    output zb_mark_e                     mark_o,
    output zb_sym_desc_t                 mark_desc_o,
    input  logic                         mark_ack_i
);

  `include "zb_assert.svh"

  typedef enum logic [1:0] {
    RD_WAIT  = 2'd0,
    RD_RECIP = 2'd1,
    RD_RUN   = 2'd2,
    RD_MARK  = 2'd3
  } rd_state_e;

  typedef struct packed {
    logic [FrmW-1:0] frame_idx;
    logic            bank;
    zb_fft_size_e    fft_size;
    logic            ext;
    zb_dx_e          dx;
    zb_dy_e          dy;
  } run_key_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic run_key_t key_of(input zb_sym_desc_t desc);
    // verilator lint_on UNUSEDSIGNAL
    return
    '{
        frame_idx: desc.frame_idx,
        bank: desc.bank,
        fft_size: desc.fft_size,
        ext: desc.ext,
        dx: desc.dx,
        dy: desc.dy
    }
    ;
  endfunction

  rd_state_e state_q;
  zb_ce_entry_idx_t rd_entry_q;
  zb_ce_entry_idx_t avail;
  zb_ce_entry_t own;
  logic own_ready;
  zb_ce_future_t [3:0] future;

  assign avail = wr_count_i - rd_entry_q;
  assign own   = entry_i[rd_entry_q[1:0]];

  // ===========================================================================
  // Start rule and future occurrences
  // ===========================================================================
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    zb_ce_entry_t later;
    // verilator lint_on UNUSEDSIGNAL
    zb_ce_slot_t later_slot;
    zb_ce_future_t closing;
    logic alive;
    logic closing_found;

    own_ready = (avail != '0) && !own.marker && own.complete && own.phase_valid;
    future = '0;
    closing = '0;
    closing_found = 1'b0;
    alive = (own.desc.slot == SLOT_DATA) && (own.desc.dy != DY_16) && !own.desc.last;

    for (int j = 1; j < 4; j++) begin
      later_slot = 2'(rd_entry_q + EntryW'(j));
      later = entry_i[later_slot];
      if (j <= int'(dy_mask(own.desc.dy))) begin
        if (alive) begin
          if (EntryW'(j) >= avail) begin
            own_ready = 1'b0;
            alive = 1'b0;
          end else if (later.marker || (key_of(later.desc) != key_of(own.desc))) begin
            alive = 1'b0;
          end else if ((later.desc.slot == SLOT_DATA) &&
                       (later.desc.sym_idx == own.desc.sym_idx + SymW'(j))) begin
            if (!(later.complete && later.phase_valid)) begin
              own_ready = 1'b0;
            end
            future[j] = '{
                valid: 1'b1,
                slot: later_slot,
                sym: later.desc.sym_idx,
                phase: later.phase
            };
            if (later.desc.last) begin
              alive = 1'b0;
            end
          end else if (later.desc.slot == SLOT_FC) begin
            if (!(later.complete && later.phase_valid)) begin
              own_ready = 1'b0;
            end
            closing = '{
                valid: 1'b1,
                slot: later_slot,
                sym: later.desc.sym_idx,
                phase: later.phase
            };
            closing_found = 1'b1;
            future[j] = closing;
            alive = 1'b0;
          end else begin
            alive = 1'b0;
          end
        end else if (closing_found) begin
          future[j] = closing;
        end
      end
    end
  end

  // ===========================================================================
  // Reciprocal
  // ===========================================================================
  logic recip_start;
  logic recip_done;
  logic [RecipW-1:0] recip;
  logic [1:0] recip_exp;
  logic [15:0] amp;
  logic [15:0] amp_floor;
  // verilator lint_off UNUSEDSIGNAL
  zb_bank_t bank_cfg;
  logic [4:0] recip_exp_full;
  // verilator lint_on UNUSEDSIGNAL

  assign bank_cfg = cfg_i.bank[own.desc.bank];
  assign amp = (own.desc.slot == SLOT_P2) ? bank_cfg.boost_p2 : bank_cfg.boost_sp;
  assign amp_floor = (amp < AmpMin) ? AmpMin : amp;
  assign recip_start = (state_q == RD_WAIT) && own_ready;

  zb_recip u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recip_start),
      .in_value_i (32'(amp_floor)),
      .out_valid_o(recip_done),
      .out_mant_o (recip),
      .out_exp_o  (recip_exp_full)
  );

  // the floor keeps the exponent at 13, 14 or 15
  assign recip_exp = recip_exp_full[1:0];

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic started_q;
  logic new_run_q;
  logic seeded_q;
  logic [SymW-1:0] run_start_q;
  run_key_t key_q;
  zb_ce_sym_t sym_q;
  logic start_q;
  logic fresh_run;
  logic open_p2_q;
  logic carry_on;
  logic [GridW-1:0] p2_grid_last;
  logic [1:0] spacing_log2;
  logic [PhaseW-1:0] ramp_step;
  logic recip_ok_q;

  // The first data symbol of a commit in the parameters-needed state keeps
  // the seed of the P2 symbols before it, which carry Dx 3 and no bank.
  assign carry_on = open_p2_q && sym_q.desc.bank_valid && (sym_q.desc.slot == SLOT_DATA) &&
      !sym_q.desc.miso && (sym_q.desc.frame_idx == key_q.frame_idx) &&
      (sym_q.desc.bank == key_q.bank) && (sym_q.desc.fft_size == key_q.fft_size) &&
      (sym_q.desc.ext == key_q.ext);
  assign fresh_run = new_run_q || ((key_of(sym_q.desc) != key_q) && !carry_on);
  assign p2_grid_last = grid_last_p2(own.desc.fft_size, own.desc.ext);
  assign spacing_log2 = (own.desc.slot == SLOT_P2) ? 2'd0 : dx_log2(own.desc.dx);

  // The centring phase per carrier undoes the move, 2 pi D / N per carrier.
  // MISO frames keep their phase reference at the earliest path instead.
  assign ramp_step = (BuildLarge && own.desc.miso) ? '0 : $unsigned(
      own.move
  ) << (3'd6 - 3'(own.desc.fft_size));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RD_WAIT;
      rd_entry_q  <= '0;
      started_q   <= 1'b0;
      new_run_q   <= 1'b1;
      seeded_q    <= 1'b0;
      run_start_q <= '0;
      key_q       <= '0;
      open_p2_q   <= 1'b0;
      sym_q       <= '0;
      start_q     <= 1'b0;
      recip_ok_q  <= 1'b0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        RD_WAIT: begin
          if (avail != '0) begin
            if (own.marker) begin
              state_q <= RD_MARK;
            end else if (own_ready) begin
              sym_q.slot         <= rd_entry_q[1:0];
              sym_q.desc         <= own.desc;
              sym_q.phase        <= own.phase;
              sym_q.last_car     <= CarW'(fft_carriers(own.desc.fft_size, own.desc.ext) - 1'b1);
              sym_q.grid_last    <= p2_grid_last >> spacing_log2;
              sym_q.last_on_grid <= (p2_grid_last & ((GridW'(1) << spacing_log2) - 1'b1)) == '0;
              sym_q.spacing      <= 5'd3 << spacing_log2;
              sym_q.spacing_log2 <= spacing_log2;
              sym_q.dx_log2      <= dx_log2(own.desc.dx);
              sym_q.dy_mask      <= dy_mask(own.desc.dy);
              sym_q.recursive    <= own.desc.dy == DY_16;
              sym_q.ti_weight    <= bank_cfg.ti_weight;
              sym_q.ramp_step    <= ramp_step;
              sym_q.future       <= future;
              state_q            <= RD_RECIP;
            end
          end
        end
        RD_RECIP: begin
          if (recip_done) begin
            sym_q.recip     <= recip;
            sym_q.recip_exp <= recip_exp;
            recip_ok_q      <= 1'b1;
          end
          if ((recip_done || recip_ok_q) && taps_ready_i) begin
            recip_ok_q <= 1'b0;
            if (fresh_run) begin
              sym_q.seeded    <= 1'b0;
              sym_q.run_start <= sym_q.desc.sym_idx;
              seeded_q        <= 1'b0;
              run_start_q     <= sym_q.desc.sym_idx;
            end else begin
              sym_q.seeded    <= seeded_q;
              sym_q.run_start <= run_start_q;
            end
            key_q     <= key_of(sym_q.desc);
            open_p2_q <= (sym_q.desc.slot == SLOT_P2) && !sym_q.desc.bank_valid;
            new_run_q <= 1'b0;
            started_q <= 1'b1;
            start_q   <= 1'b1;
            state_q   <= RD_RUN;
          end
        end
        RD_RUN: begin
          if (ti_done_i && walk_done_i && !start_q) begin
            if (sym_q.desc.slot == SLOT_P2) begin
              seeded_q <= 1'b1;
            end
            started_q  <= 1'b0;
            rd_entry_q <= rd_entry_q + 1'b1;
            state_q    <= RD_WAIT;
          end
        end
        default: begin
          if (mark_ack_i) begin
            new_run_q  <= 1'b1;
            rd_entry_q <= rd_entry_q + 1'b1;
            state_q    <= RD_WAIT;
          end
        end
      endcase
    end
  end

  assign rd_entry_o = rd_entry_q;
  assign rd_started_o = started_q;
  assign start_o = start_q;
  assign taps_prep_o = (state_q == RD_RECIP);
  assign sym_o = sym_q;
  assign mark_req_o = (state_q == RD_MARK);
  assign mark_o = own.mark;
  assign mark_desc_o = own.desc;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(rd_not_past_writer, avail <= EntryW'(Slots + 1))
  `ZB_ASSERT(rd_started_running, started_q |-> state_q == RD_RUN)
  `ZB_ASSERT(rd_mark_is_marker, mark_req_o |-> own.marker)
  `ZB_ASSERT(rd_recip_exp_range,
             recip_done |-> (recip_exp_full >= 5'd13) && (recip_exp_full <= 5'd15))

endmodule
