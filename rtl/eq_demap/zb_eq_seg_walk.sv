// =============================================================================
// zb_eq_seg_walk.sv : frame cell index and segment table walk
// =============================================================================

module zb_eq_seg_walk
  import zb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Only the segment fields of the configuration and the descriptor are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_cfg_t              cfg_i,
    // presented cell and its acceptance
    input  logic                 cell_valid_i,
    input  zb_cell_beat_t        cell_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 accept_i,
    // segment of the presented cell
    output logic                 settled_o,
    output zb_const_e            cons_o,
    output logic                 form_o,
    output logic                 rotated_o,
    // FEC block context of the presented cell
    output logic          [15:0] fec_cells_o,
    output logic          [15:0] block_pos_o,
    output logic                 seg_last_o,
    output logic                 follows_o
);

  `include "zb_assert.svh"

  localparam int SegIdxW = $clog2(SegMax);
  localparam int SegCountW = $clog2(SegMax + 1);
  localparam int FecW = 16;
  localparam int RemCntW = $clog2(CellW + 1);

  typedef struct packed {
    logic [FrmW-1:0] frame_idx;
    logic            bank;
    logic            bank_valid;
  } walk_key_t;

  logic                      marker;
  logic      [    CellW-1:0] index;
  logic      [    CellW-1:0] next_index_q;
  walk_key_t                 key;
  walk_key_t                 key_q;
  logic                      walk_valid_q;
  logic                      moved_q;
  logic      [  SegIdxW-1:0] seg_q;
  logic      [  SegIdxW-1:0] current;
  logic      [SegCountW-1:0] seg_count;
  // only the start of the next entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  zb_seg_t                   seg_current;
  zb_seg_t                   seg_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      has_next;
  logic                      advance;
  logic                      restart;
  zb_const_e                 seg_cons;
  zb_const_e                 cons;
  logic      [    CellW-1:0] offset;
  logic                      far;
  logic                      need_rem;
  logic                      rem_busy_q;
  logic                      rem_done_q;
  logic      [  RemCntW-1:0] rem_count_q;
  logic      [    CellW-1:0] rem_dividend_q;
  logic      [       FecW:0] rem_q;
  logic      [       FecW:0] rem_shifted;
  logic                      candidate;
  logic                      steady_q;
  logic                      need_rem_q;

  assign marker = cell_i.mark != MARK_NONE;
  assign index = cell_i.sos ? cell_i.desc.cell_base : next_index_q;

  assign key.frame_idx = cell_i.desc.frame_idx;
  assign key.bank = cell_i.desc.bank;
  assign key.bank_valid = cell_i.desc.bank_valid;

  // ===========================================================================
  // Walk
  // ===========================================================================
  // a count above the table size is taken as a full table
  assign seg_count = (cfg_i.bank[cell_i.desc.bank].n_seg > 5'(SegMax)) ?
      SegCountW'(SegMax) : cfg_i.bank[cell_i.desc.bank].n_seg;
  assign restart = !walk_valid_q || (key != key_q)
                 || (index < cfg_i.bank[cell_i.desc.bank].seg[seg_q].start);
  assign current = restart ? '0 : seg_q;
  assign seg_current = cfg_i.bank[cell_i.desc.bank].seg[current];
  assign seg_next = cfg_i.bank[cell_i.desc.bank].seg[current+1'b1];
  assign has_next = (SegCountW'(current) + 1'b1) < seg_count;

  // one entry per clock, so a zero-length segment costs one idle clock
  assign advance = cell_valid_i && !marker && cell_i.desc.bank_valid && has_next
                 && (index >= seg_next.start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      moved_q      <= 1'b0;
      seg_q        <= '0;
      key_q        <= '0;
      next_index_q <= '0;
    end else if (accept_i && marker) begin
      walk_valid_q <= 1'b0;
    end else if (advance) begin
      walk_valid_q <= 1'b1;
      moved_q      <= 1'b1;
      seg_q        <= current + 1'b1;
      key_q        <= key;
    end else if (accept_i) begin
      walk_valid_q <= 1'b1;
      moved_q      <= 1'b0;
      seg_q        <= current;
      key_q        <= key;
      next_index_q <= index + 1'b1;
    end
  end

  // ===========================================================================
  // Segment rules
  // ===========================================================================
  assign seg_cons = (seg_current.cons > CONST_CELL) ? CONST_CELL : seg_current.cons;

  always_comb begin
    if (!cell_i.desc.bank_valid) begin
      if (cell_i.desc.slot == SLOT_P2 && index < CellW'(cfg_i.l1pre_cells)) begin
        cons = CONST_BPSK;
      end else begin
        cons = CONST_CELL;
      end
    end else if (seg_count == '0 || index < seg_current.start) begin
      cons = CONST_CELL;
    end else begin
      cons = seg_cons;
    end
  end

  // Only the first cell of a symbol can open a walk inside an entry, so an
  // sos cell waits until its remainder decision, taken from a register, is
  // known. The subtract and compare of the offset then stay out of the ready
  // path. That register is current only once the pointer has rested on the
  // cell's entry for a clock, so a move clears steady_q. An sos cell is taken
  // no sooner than 26 clocks after the previous symbol closed, while the
  // noise update runs, so the wait costs nothing while symbols follow each
  // other.
  assign candidate = cell_valid_i && !marker && cell_i.sos;
  assign settled_o = !advance && (!candidate || (steady_q && !(need_rem_q && !rem_done_q)));
  assign cons_o    = cons;
  assign form_o    = cfg_i.cell_form || (cons == CONST_CELL);
  assign rotated_o = cell_i.desc.bank_valid && seg_current.rotated && (cons != CONST_CELL);

  // ===========================================================================
  // FEC block context
  // ===========================================================================
  // A block continues only with the next index of the same entry, so a
  // restart, an entry change or a jump in the index opens a new one.
  assign fec_cells_o = seg_current.fec_cells;
  assign block_pos_o = far ? rem_q[FecW-1:0] : offset[FecW-1:0];
  assign seg_last_o  = has_next && ((index + 1'b1) >= seg_next.start);
  assign follows_o   = walk_valid_q && !restart && !moved_q && (index == next_index_q);

  // ===========================================================================
  // Block position of a cell that starts a walk
  // ===========================================================================
  // Blocks lie at multiples of fec_cells from the entry's start, so a rotated
  // cell that does not follow the previous one takes its position from its
  // offset in the entry. An offset of a block or more is reduced by a
  // bit-serial remainder, one dividend bit per clock, while the cell waits.
  // That happens only where a frame is joined inside a segment.
  assign offset = index - seg_current.start;
  assign far = (seg_current.fec_cells != '0) && (offset >= CellW'(seg_current.fec_cells));
  assign need_rem = cell_valid_i && !marker && rotated_o && !follows_o && !advance && far;
  assign rem_shifted = {rem_q[FecW-1:0], rem_dividend_q[CellW-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_busy_q     <= 1'b0;
      rem_done_q     <= 1'b0;
      rem_count_q    <= '0;
      rem_dividend_q <= '0;
      rem_q          <= '0;
    end else if (accept_i) begin
      rem_busy_q <= 1'b0;
      rem_done_q <= 1'b0;
    end else if (need_rem && !rem_busy_q && !rem_done_q) begin
      rem_busy_q     <= 1'b1;
      rem_count_q    <= RemCntW'(CellW);
      rem_dividend_q <= offset;
      rem_q          <= '0;
    end else if (rem_busy_q) begin
      rem_dividend_q <= rem_dividend_q << 1;
      rem_q          <= (rem_shifted >= (FecW + 1)'(seg_current.fec_cells)) ?
          rem_shifted - (FecW + 1)'(seg_current.fec_cells) : rem_shifted;
      rem_count_q <= rem_count_q - 1'b1;
      if (rem_count_q == RemCntW'(1)) begin
        rem_busy_q <= 1'b0;
        rem_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q   <= 1'b0;
      need_rem_q <= 1'b0;
    end else begin
      steady_q   <= cell_valid_i && !accept_i && !advance;
      need_rem_q <= need_rem;
    end
  end

  `ZB_ASSERT_NEVER(seg_walk_accept_unsettled, accept_i && advance)
  `ZB_ASSERT_NEVER(seg_walk_accept_remainder_busy, accept_i && rem_busy_q)
  `ZB_ASSERT_NEVER(seg_walk_remainder_off_sos, need_rem && !cell_i.sos)
  `ZB_ASSERT_NEVER(seg_walk_settled_before_remainder, settled_o && need_rem && !rem_done_q)
  `ZB_ASSERT_NEVER(seg_walk_remainder_range,
                   rem_done_q && far && (rem_q >= (FecW + 1)'(seg_current.fec_cells)))

endmodule
