// =============================================================================
// zb_ce_cell_out.sv : cell stream framing, markers and output FIFO
// =============================================================================

module zb_ce_cell_out
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  zb_ce_sym_t               sym_i,
    // verilator lint_on UNUSEDSIGNAL
    // interpolated cells
    input  logic                     res_valid_i,
    input  zb_ce_cell_t              res_cell_i,
    input  zb_ce_h_t                 res_h_i,
    input  zb_ce_h_t                 res_h2_i,
    input  logic          [CarW-1:0] res_car_i,
    input  logic                     res_first_i,
    input  logic                     flush_i,
    output logic          [     4:0] level_o,
    // markers
    input  logic                     mark_req_i,
    input  zb_mark_e                 mark_i,
    input  zb_sym_desc_t             mark_desc_i,
    output logic                     mark_ack_o,
    // cell stream
    output logic                     cell_valid_o,
    input  logic                     cell_ready_i,
    output zb_cell_beat_t            cell_o
);

  `include "zb_assert.svh"

  localparam int OutDepth = 8;
  localparam int CountW = $clog2(OutDepth + 1);

  zb_cell_beat_t hold_q;
  logic hold_valid_q;
  zb_cell_beat_t incoming;
  zb_cell_beat_t marker;
  zb_cell_beat_t push_beat;
  logic push;
  logic fifo_ready;
  logic [CountW-1:0] count;

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  always_comb begin
    incoming       = '0;
    incoming.re    = FdW'(res_cell_i.re) <<< CsShift;
    incoming.im    = FdW'(res_cell_i.im) <<< CsShift;
    incoming.h1_re = res_h_i.re;
    incoming.h1_im = res_h_i.im;
    incoming.h2_re = res_h2_i.re;
    incoming.h2_im = res_h2_i.im;
    incoming.phase = sym_i.phase;
    incoming.car   = res_car_i;
    incoming.sos   = res_first_i;
    incoming.mark  = MARK_NONE;
    incoming.desc  = sym_i.desc;

    marker         = '0;
    marker.sos     = 1'b1;
    marker.eos     = 1'b1;
    marker.mark    = mark_i;
    marker.desc    = mark_desc_i;
  end

  // The last cell of a symbol is held back until the walk ends, because
  // only then is it known to carry eos.
  assign mark_ack_o = mark_req_i && !hold_valid_q && !res_valid_i && !flush_i && fifo_ready;
  assign push = (res_valid_i && hold_valid_q) || (flush_i && hold_valid_q) || mark_ack_o;

  always_comb begin
    push_beat = hold_q;
    if (mark_ack_o) begin
      push_beat = marker;
    end else if (flush_i) begin
      push_beat.eos = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= '0;
      hold_valid_q <= 1'b0;
    end else begin
      if (res_valid_i) begin
        hold_q       <= incoming;
        hold_valid_q <= 1'b1;
      end else if (flush_i) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  zb_fifo #(
      .Width($bits(zb_cell_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(cell_valid_o),
      .out_ready_i(cell_ready_i),
      .out_data_o (cell_o),
      .count_o    (count)
  );

  assign level_o = 5'(count) + 5'(hold_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [CarW-1:0] last_car_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_car_q <= '0;
      open_q     <= 1'b0;
    end else if (cell_valid_o && cell_ready_i) begin
      last_car_q <= cell_o.car;
      open_q     <= !cell_o.eos;
    end
  end

  `ZB_ASSERT(out_push_room, push |-> fifo_ready)
  `ZB_ASSERT(
      out_carrier_order,
      cell_valid_o && open_q |-> !cell_o.sos && (cell_o.mark == MARK_NONE) && (cell_o.car > last_car_q))
  `ZB_ASSERT(out_symbol_opens, cell_valid_o && !open_q |-> cell_o.sos)
  `ZB_ASSERT_NEVER(out_flush_with_cell, flush_i && res_valid_i)
  `ZB_ASSERT_HOLD(out_cell_hold, cell_valid_o, cell_ready_i, cell_o)
  `ZB_ASSERT(out_marker_framed,
             cell_valid_o && (cell_o.mark != MARK_NONE) |-> cell_o.sos && cell_o.eos)

endmodule
