// =============================================================================
// zb_chan_est.sv : pilots, cell store, time and frequency interpolation
// =============================================================================

module zb_chan_est
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zb_cfg_t       cfg_i,
    input  logic          tbl_wr_valid_i,
    input  zb_tbl_wr_t    tbl_wr_i,
    // carrier stream
    input  logic          fd_valid_i,
    output logic          fd_ready_o,
    input  zb_fd_beat_t   fd_i,
    // class of each taken carrier for pilot tracking
    output logic          tag_valid_o,
    output zb_car_tag_t   tag_o,
    // differential sums for symbols without continual pilots
    output logic          diff_valid_o,
    output zb_diff_t      diff_o,
    // common phase per symbol
    input  logic          cpe_valid_i,
    input  zb_cpe_t       cpe_i,
    // cell stream
    output logic          cell_valid_o,
    input  logic          cell_ready_i,
    output zb_cell_beat_t cell_o,
    // time-interpolated grid values for the delay profile
    output logic          dp_valid_o,
    output zb_dp_tap_t    dp_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Writer
  // ===========================================================================
  logic alloc;
  logic alloc_marker;
  zb_mark_e alloc_mark;
  zb_sym_desc_t alloc_desc;
  logic signed [MoveW-1:0] alloc_move;
  logic alloc_ok;
  logic complete;
  zb_ce_entry_idx_t wr_count;
  zb_ce_entry_t [Slots-1:0] entry;
  logic wr_req;
  logic [WordW-1:0] wr_word;
  logic [StoreWordW-1:0] wr_data;
  logic wr_gnt;
  logic diff_req;
  zb_ce_slot_t diff_slot;
  logic [WordW-1:0] diff_word;
  logic diff_gnt;
  logic diff_rvalid;
  logic [StoreWordW-1:0] store_rdata;
  logic sym_begin;
  zb_ce_item_t head;
  zb_ce_cell_t head_cell;
  logic head_pilot;
  logic carrier_go;
  logic write_word;
  logic diff_busy;
  logic pair_hold;

  zb_ce_writer u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_wr_valid_i(tbl_wr_valid_i),
      .tbl_wr_i      (tbl_wr_i),
      .fd_valid_i    (fd_valid_i),
      .fd_ready_o    (fd_ready_o),
      .fd_i          (fd_i),
      .tag_valid_o   (tag_valid_o),
      .tag_o         (tag_o),
      .alloc_o       (alloc),
      .alloc_marker_o(alloc_marker),
      .alloc_mark_o  (alloc_mark),
      .alloc_desc_o  (alloc_desc),
      .alloc_move_o  (alloc_move),
      .alloc_ok_i    (alloc_ok),
      .complete_o    (complete),
      .wr_req_o      (wr_req),
      .wr_word_o     (wr_word),
      .wr_data_o     (wr_data),
      .wr_gnt_i      (wr_gnt),
      .sym_begin_o   (sym_begin),
      .head_o        (head),
      .head_cell_o   (head_cell),
      .head_pilot_o  (head_pilot),
      .carrier_go_o  (carrier_go),
      .write_word_o  (write_word),
      .diff_busy_i   (diff_busy),
      .pair_hold_i   (pair_hold)
  );

  zb_ce_diff_sum u_diff_sum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sym_begin_i  (sym_begin),
      .head_i       (head),
      .head_cell_i  (head_cell),
      .head_pilot_i (head_pilot),
      .carrier_go_i (carrier_go),
      .write_word_i (write_word),
      .complete_i   (complete),
      .wr_word_i    (wr_word),
      .wr_gnt_i     (wr_gnt),
      .wr_count_i   (wr_count),
      .diff_busy_o  (diff_busy),
      .pair_hold_o  (pair_hold),
      .diff_req_o   (diff_req),
      .diff_slot_o  (diff_slot),
      .diff_word_o  (diff_word),
      .diff_gnt_i   (diff_gnt),
      .diff_rvalid_i(diff_rvalid),
      .rdata_i      (store_rdata),
      .diff_valid_o (diff_valid_o),
      .diff_o       (diff_o)
  );

  // ===========================================================================
  // Cell store
  // ===========================================================================
  logic ti_req;
  zb_ce_slot_t ti_slot;
  logic [WordW-1:0] ti_word;
  logic ti_gnt;
  logic ti_rvalid;
  logic walk_req;
  zb_ce_slot_t walk_slot;
  logic [WordW-1:0] walk_word;
  logic walk_gnt;
  logic walk_rvalid;
  zb_ce_entry_idx_t rd_entry;
  logic rd_started;
  logic [WordW:0] rd_pos;

  zb_ce_cell_store u_cell_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc),
      .alloc_marker_i(alloc_marker),
      .alloc_mark_i  (alloc_mark),
      .alloc_desc_i  (alloc_desc),
      .alloc_move_i  (alloc_move),
      .alloc_ok_o    (alloc_ok),
      .complete_i    (complete),
      .wr_count_o    (wr_count),
      .wr_req_i      (wr_req),
      .wr_word_i     (wr_word),
      .wr_data_i     (wr_data),
      .wr_gnt_o      (wr_gnt),
      .diff_req_i    (diff_req),
      .diff_slot_i   (diff_slot),
      .diff_word_i   (diff_word),
      .diff_gnt_o    (diff_gnt),
      .diff_rvalid_o (diff_rvalid),
      .ti_req_i      (ti_req),
      .ti_slot_i     (ti_slot),
      .ti_word_i     (ti_word),
      .ti_gnt_o      (ti_gnt),
      .ti_rvalid_o   (ti_rvalid),
      .walk_req_i    (walk_req),
      .walk_slot_i   (walk_slot),
      .walk_word_i   (walk_word),
      .walk_gnt_o    (walk_gnt),
      .walk_rvalid_o (walk_rvalid),
      .rdata_o       (store_rdata),
      .cpe_valid_i   (cpe_valid_i),
      .cpe_i         (cpe_i),
      .rd_entry_i    (rd_entry),
      .rd_started_i  (rd_started),
      .rd_pos_i      (rd_pos),
      .entry_o       (entry)
  );

  // ===========================================================================
  // Reader sequence
  // ===========================================================================
  logic sym_start;
  zb_ce_sym_t sym;
  logic ti_done;
  logic walk_done;
  logic mark_req;
  zb_mark_e mark;
  zb_sym_desc_t mark_desc;
  logic mark_ack;
  logic taps_prep;
  logic taps_ready;

  zb_ce_reader_ctrl u_reader_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .entry_i     (entry),
      .wr_count_i  (wr_count),
      .rd_entry_o  (rd_entry),
      .rd_started_o(rd_started),
      .start_o     (sym_start),
      .sym_o       (sym),
      .ti_done_i   (ti_done),
      .walk_done_i (walk_done),
      .taps_prep_o (taps_prep),
      .taps_ready_i(taps_ready),
      .mark_req_o  (mark_req),
      .mark_o      (mark),
      .mark_desc_o (mark_desc),
      .mark_ack_i  (mark_ack)
  );

  // ===========================================================================
  // Time interpolation
  // ===========================================================================
  logic grid_valid;
  logic grid_ready;
  zb_ce_h_t grid;
  logic tap_rot_valid;
  zb_ce_h_t tap_rot;
  logic [PhaseW-1:0] tap_rot_phase;
  logic rot_valid;
  zb_ce_h_t rot;

  zb_ce_time_interp u_time_interp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (sym_start),
      .sym_i       (sym),
      .done_o      (ti_done),
      .rd_req_o    (ti_req),
      .rd_slot_o   (ti_slot),
      .rd_word_o   (ti_word),
      .rd_gnt_i    (ti_gnt),
      .rd_valid_i  (ti_rvalid),
      .rdata_i     (store_rdata),
      .grid_valid_o(grid_valid),
      .grid_ready_i(grid_ready),
      .grid_o      (grid),
      .tap_valid_i (tap_rot_valid),
      .tap_i       (tap_rot),
      .tap_phase_i (tap_rot_phase),
      .rot_valid_o (rot_valid),
      .rot_o       (rot)
  );

  // ===========================================================================
  // Frequency interpolation and output
  // ===========================================================================
  logic [4:0] out_level;
  logic res_valid;
  zb_ce_cell_t res_cell;
  zb_ce_h_t res_h;
  zb_ce_h_t res_h2;
  logic [CarW-1:0] res_car;
  logic res_first;
  logic flush;
  logic tap_rd;
  logic [TapPhaseW-1:0] tap_phase;
  logic [1:0] tap_step;
  logic [31:0] tap_even;
  logic [31:0] tap_odd;

  zb_ce_taps u_taps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_wr_valid_i(tbl_wr_valid_i),
      .tbl_wr_i      (tbl_wr_i),
      .prep_i        (taps_prep),
      .sym_i         (sym),
      .ready_o       (taps_ready),
      .rot_valid_o   (tap_rot_valid),
      .rot_o         (tap_rot),
      .rot_phase_o   (tap_rot_phase),
      .rot_valid_i   (rot_valid),
      .rot_i         (rot),
      .rd_i          (tap_rd),
      .rd_phase_i    (tap_phase),
      .rd_step_i     (tap_step),
      .even_o        (tap_even),
      .odd_o         (tap_odd)
  );

  zb_ce_freq_interp u_freq_interp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (sym_start),
      .sym_i       (sym),
      .done_o      (walk_done),
      .rd_req_o    (walk_req),
      .rd_slot_o   (walk_slot),
      .rd_word_o   (walk_word),
      .rd_gnt_i    (walk_gnt),
      .rd_valid_i  (walk_rvalid),
      .rdata_i     (store_rdata),
      .rd_pos_o    (rd_pos),
      .grid_valid_i(grid_valid),
      .grid_ready_o(grid_ready),
      .grid_i      (grid),
      .out_level_i (out_level),
      .res_valid_o (res_valid),
      .res_cell_o  (res_cell),
      .res_h_o     (res_h),
      .res_h2_o    (res_h2),
      .res_car_o   (res_car),
      .res_first_o (res_first),
      .flush_o     (flush),
      .tap_rd_o    (tap_rd),
      .tap_phase_o (tap_phase),
      .tap_step_o  (tap_step),
      .tap_even_i  (tap_even),
      .tap_odd_i   (tap_odd)
  );

  zb_ce_cell_out u_cell_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sym_i       (sym),
      .res_valid_i (res_valid),
      .res_cell_i  (res_cell),
      .res_h_i     (res_h),
      .res_h2_i    (res_h2),
      .res_car_i   (res_car),
      .res_first_i (res_first),
      .flush_i     (flush),
      .level_o     (out_level),
      .mark_req_i  (mark_req),
      .mark_i      (mark),
      .mark_desc_i (mark_desc),
      .mark_ack_o  (mark_ack),
      .cell_valid_o(cell_valid_o),
      .cell_ready_i(cell_ready_i),
      .cell_o      (cell_o)
  );

  // ===========================================================================
  // Delay profile tap
  // ===========================================================================
  logic dp_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_first_q <= 1'b0;
    end else if (sym_start) begin
      dp_first_q <= 1'b1;
    end else if (dp_valid_o) begin
      dp_first_q <= 1'b0;
    end
  end

  assign dp_valid_o = grid_valid && grid_ready;

  always_comb begin
    dp_o              = '0;
    dp_o.re           = grid.re;
    dp_o.im           = grid.im;
    dp_o.first        = dp_first_q;
    dp_o.grid_last    = CarW'(sym.grid_last);
    dp_o.spacing_log2 = sym.spacing_log2;
    dp_o.desc         = sym.desc;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_HOLD(ce_fd_hold, fd_valid_i, fd_ready_o, fd_i)
  `ZB_ASSERT_HOLD(ce_cell_hold, cell_valid_o, cell_ready_i, cell_o)
  `ZB_ASSERT(
      ce_cell_h2_zero,
      cell_valid_o && !(BuildLarge && cell_o.desc.miso) |-> (cell_o.h2_re == '0) && (cell_o.h2_im == '0))
  `ZB_ASSERT_KNOWN(ce_cell_valid_known, cell_valid_o)
  `ZB_ASSERT_KNOWN(ce_fd_ready_known, fd_ready_o)
  `ZB_ASSERT_KNOWN(ce_tag_valid_known, tag_valid_o)
  `ZB_ASSERT_KNOWN(ce_dp_valid_known, dp_valid_o)

endmodule
