// =============================================================================
// zb_ce_writer.sv : carrier classing, quantization and slot writes
// =============================================================================

module zb_ce_writer
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tbl_wr_valid_i,
    input  zb_tbl_wr_t                    tbl_wr_i,
    // carrier stream
    input  logic                          fd_valid_i,
    output logic                          fd_ready_o,
    input  zb_fd_beat_t                   fd_i,
    output logic                          tag_valid_o,
    output zb_car_tag_t                   tag_o,
    // ring allocation
    output logic                          alloc_o,
    output logic                          alloc_marker_o,
    output zb_mark_e                      alloc_mark_o,
    output zb_sym_desc_t                  alloc_desc_o,
    output logic signed  [     MoveW-1:0] alloc_move_o,
    input  logic                          alloc_ok_i,
    output logic                          complete_o,
    // cell store ports
    output logic                          wr_req_o,
    output logic         [     WordW-1:0] wr_word_o,
    output logic         [StoreWordW-1:0] wr_data_o,
    input  logic                          wr_gnt_i,
    // differential sum
    output logic                          sym_begin_o,
    output zb_ce_item_t                   head_o,
    output zb_ce_cell_t                   head_cell_o,
    output logic                          head_pilot_o,
    output logic                          carrier_go_o,
    output logic                          write_word_o,
    input  logic                          diff_busy_i,
    input  logic                          pair_hold_i
);

  `include "zb_assert.svh"

  localparam int InDepth = 4;
  localparam int InCountW = $clog2(InDepth + 1);

  // ===========================================================================
  // Classification stage
  // ===========================================================================
  logic accept;
  logic class_valid;
  zb_car_class_e class_out;
  logic ref_out;
  logic miso_out;
  logic stage_valid_q;
  zb_fd_beat_t stage_q;
  zb_ce_item_t stage_item;
  logic in_ready;
  logic [InCountW-1:0] in_count;
  logic head_valid;
  logic head_pop;
  zb_ce_item_t head;

  logic running_q;

  // No beat is taken before the first clock edge after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign fd_ready_o = running_q && ((32'(in_count) + 32'(stage_valid_q)) < InDepth);
  assign accept = fd_valid_i && fd_ready_o;

  zb_car_class u_class (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_wr_valid_i(tbl_wr_valid_i),
      .tbl_wr_i      (tbl_wr_i),
      .in_valid_i    (accept && (fd_i.mark == MARK_NONE)),
      .in_car_i      (fd_i.car),
      .in_sos_i      (fd_i.sos),
      .in_desc_i     (fd_i.desc),
      .out_valid_o   (class_valid),
      .out_class_o   (class_out),
      .out_ref_o     (ref_out),
      .out_miso_o    (miso_out),
      .out_tag_o     (tag_o)
  );

  assign tag_valid_o = class_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= accept;
      if (accept) begin
        stage_q <= fd_i;
      end
    end
  end

  always_comb begin
    stage_item.mark      = stage_q.mark;
    stage_item.sos       = stage_q.sos;
    stage_item.eos       = stage_q.eos;
    stage_item.car       = stage_q.car;
    stage_item.car_class = class_out;
    stage_item.ref_bit   = ref_out;
    stage_item.miso_bit  = miso_out;
    stage_item.re        = stage_q.re;
    stage_item.im        = stage_q.im;
    stage_item.move      = stage_q.move;
    stage_item.desc      = stage_q.desc;
  end

  zb_fifo #(
      .Width($bits(zb_ce_item_t)),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (stage_valid_q),
      .in_ready_o (in_ready),
      .in_data_i  (stage_item),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (in_count)
  );

  // ===========================================================================
  // Quantization and pilot sign
  // ===========================================================================
  function automatic logic signed [CsW-1:0] quantize(input logic signed [FdW-1:0] value);
    logic signed [FdW:0] rounded;
    rounded = ($signed({value[FdW-1], value}) + (FdW + 1)'(1 << (CsShift - 1))) >>> CsShift;
    if (rounded > (FdW + 1)'((1 << (CsW - 1)) - 1)) begin
      return CsW'((1 << (CsW - 1)) - 1);
    end else if (rounded < -(FdW + 1)'((1 << (CsW - 1)) - 1)) begin
      return -CsW'((1 << (CsW - 1)) - 1);
    end
    return rounded[CsW-1:0];
  endfunction

  zb_ce_cell_t head_cell;
  logic head_pilot;
  logic head_flagged;

  assign head_pilot = (head.car_class == CAR_SCAT) || (head.car_class == CAR_EDGE) ||
      (head.car_class == CAR_P2);
  assign head_flagged = (head.car_class == CAR_CONT) || (head.car_class == CAR_RES);

  always_comb begin
    head_cell.re = quantize(head.re);
    head_cell.im = quantize(head.im);
    if (head_flagged) begin
      head_cell.re = CsFlag;
      head_cell.im = '0;
    end else if (head_pilot && head.ref_bit) begin
      head_cell.re = -quantize(head.re);
      head_cell.im = -quantize(head.im);
    end
  end

  // ===========================================================================
  // Symbol control
  // ===========================================================================
  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_SYM  = 2'd1,
    WR_END  = 2'd2
  } wr_state_e;

  wr_state_e state_q;
  wr_state_e state_d;
  logic head_marker;
  logic head_odd_or_end;
  logic carrier_go;
  logic write_word;
  logic sym_alloc;

  assign head_marker = head.mark != MARK_NONE;
  assign head_odd_or_end = head.car[0] || head.eos;

  assign sym_alloc = (state_q == WR_IDLE) && head_valid && !diff_busy_i && alloc_ok_i;
  assign write_word = (state_q == WR_SYM) && head_valid && head_odd_or_end && !pair_hold_i;
  assign carrier_go = (state_q == WR_SYM) && head_valid && (!head_odd_or_end || wr_gnt_i);

  always_comb begin
    state_d = state_q;
    case (state_q)
      WR_IDLE: begin
        if (sym_alloc && !head_marker) begin
          state_d = WR_SYM;
        end
      end
      WR_SYM: begin
        if (carrier_go && head.eos) begin
          state_d = WR_IDLE;
        end
      end
      default: state_d = WR_IDLE;
    endcase
  end

  assign head_pop = (sym_alloc && head_marker) || carrier_go;
  assign alloc_o = sym_alloc;
  assign alloc_marker_o = head_marker;
  assign alloc_mark_o = head.mark;
  assign alloc_desc_o = head.desc;
  assign alloc_move_o = head.move;
  assign complete_o = carrier_go && head.eos;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WR_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================
  zb_ce_cell_t low_q;
  zb_ce_cell_t word_low;
  zb_ce_cell_t word_high;

  always_comb begin
    if (head.car[0]) begin
      word_low  = low_q;
      word_high = head_cell;
    end else begin
      word_low  = head_cell;
      word_high = '0;
    end
  end

  assign wr_req_o  = write_word;
  assign wr_word_o = WordW'(head.car >> 1);
  assign wr_data_o = {word_high, word_low};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
    end else if (carrier_go && !head.car[0]) begin
      low_q <= head_cell;
    end
  end

  assign sym_begin_o  = sym_alloc && !head_marker;
  assign head_o       = head;
  assign head_cell_o  = head_cell;
  assign head_pilot_o = head_pilot;
  assign carrier_go_o = carrier_go;
  assign write_word_o = write_word;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(wr_in_fifo_room, stage_valid_q |-> in_ready)
  `ZB_ASSERT(wr_class_aligned, stage_valid_q && (stage_q.mark == MARK_NONE) |-> class_valid)
  `ZB_ASSERT(wr_sos_in_idle, head_valid && (state_q == WR_IDLE) && !head_marker |-> head.sos)
  `ZB_ASSERT(wr_no_marker_in_symbol, head_valid && (state_q == WR_SYM) |-> !head_marker)
  `ZB_ASSERT_HOLD(wr_word_hold, wr_req_o, wr_gnt_i, {wr_word_o, wr_data_o})
  `ZB_ASSERT_KNOWN(wr_alloc_known, alloc_o)

endmodule
