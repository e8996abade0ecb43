// =============================================================================
// zb_eq_demap.sv : MMSE equalizer, CSI and max-log demapper
// =============================================================================

module zb_eq_demap
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zb_cfg_t       cfg_i,
    // cell stream
    input  logic          cell_valid_i,
    output logic          cell_ready_o,
    input  zb_cell_beat_t cell_i,
    // soft bits
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output zb_out_data_t  out_data_o,
    output zb_out_user_t  out_user_o,
    output logic          out_last_o,
    // per-symbol error power
    output logic          err_valid_o,
    output zb_err_t       err_o
);

  `include "zb_assert.svh"

  localparam int CellRecW = $bits(zb_eq_cell_t);
  localparam int BeatW = $bits(zb_eq_beat_t);
  localparam int FlightW = 4;

  // step within the four-clock window of every stage
  logic        [     StepW-1:0] step_q;
  logic                         tick;

  // input side
  logic                         marker;
  logic                         accept;
  logic                         enter;
  logic                         closes;
  logic                         forget;
  logic                         open_q;
  logic                         pending_q;
  zb_eq_tag_t                   last_tag_q;
  logic                         settled;
  zb_const_e                    seg_cons;
  logic                         seg_form;
  logic                         seg_rotated;
  logic        [    BlockW-1:0] seg_fec_cells;
  logic        [    BlockW-1:0] seg_block_pos;
  logic                         seg_last;
  logic                         seg_follows;

  // FEC blocks of rotated segments
  logic                         rotated_entry;
  logic                         rotated;
  logic                         block_open_q;
  logic        [    BlockW-1:0] block_pos_q;
  logic        [    BlockW-1:0] block_pos;
  logic                         block_first;
  logic                         block_last;
  zb_eq_tag_t                   tag;
  logic                         cell_slot_free;

  // MISO pairs
  logic                         miso_cell;
  logic                         pair_open_q;
  logic                         pair_ends;
  logic                         second_window_q;
  logic                         pair_start_ok;
  logic                         unpaired;

  // input register
  logic                         in_valid_q;
  logic signed [       FdW-1:0] in_re_q;
  logic signed [       FdW-1:0] in_im_q;
  logic        [    PhaseW-1:0] in_phase_q;
  logic signed [        HW-1:0] in_h_re_q;
  logic signed [        HW-1:0] in_h_im_q;
  logic signed [        HW-1:0] in_h2_re_q;
  logic signed [        HW-1:0] in_h2_im_q;
  zb_eq_tag_t                   in_tag_q;

  // derotated
  logic                         rot_valid;
  logic signed [      RotW-1:0] rot_re;
  logic signed [      RotW-1:0] rot_im;
  logic signed [        HW-1:0] rot_h_re;
  logic signed [        HW-1:0] rot_h_im;
  logic signed [        HW-1:0] rot_h2_re;
  logic signed [        HW-1:0] rot_h2_im;
  zb_eq_tag_t                   rot_tag;

  // equalized
  logic                         eq_valid;
  zb_eq_cell_t                  eq_cell;
  logic signed [    LevelW-1:0] eq_level_re;
  logic signed [    LevelW-1:0] eq_level_im;
  logic signed [      RotW-1:0] eq_re;
  logic signed [      RotW-1:0] eq_im;
  logic signed [        HW-1:0] eq_h_re;
  logic signed [        HW-1:0] eq_h_im;

  // noise
  logic        [      PowW-1:0] noise_var;
  logic        [RecipMantW-1:0] noise_mant;
  logic        [ RecipExpW-1:0] noise_exp;
  logic                         noise_busy;
  logic                         noise_measured;
  logic                         noise_done;
  logic                         quiet;
  logic        [   FlightW-1:0] flight_q;

  // shared reciprocal
  logic                         eq_recip_valid;
  logic        [  RecipInW-1:0] eq_recip_value;
  logic                         noise_recip_valid;
  logic        [  RecipInW-1:0] noise_recip_value;
  logic                         recip_valid;
  logic        [RecipMantW-1:0] recip_mant;
  logic        [ RecipExpW-1:0] recip_exp;

  // cell FIFO, Q-delay, rotated search and demapper
  logic                         head_valid;
  zb_eq_cell_t                  head;
  logic                         head_pop;
  logic                         pair_valid;
  zb_eq_pair_t                  pair;
  logic                         pair_take;
  logic                         search_take;
  logic                         search_valid;
  zb_eq_dem_t                   search_out;
  logic                         search_empty;
  logic                         bypass;
  logic                         dem_valid;
  zb_eq_dem_t                   dem_cell;
  logic                         dem_pop;
  logic                         beat_slot_free;
  logic                         beat_slot_take;
  logic                         beat_valid;
  zb_eq_beat_t                  beat;
  zb_eq_beat_t                  out_beat;

  // ===========================================================================
  // Segment walk
  // ===========================================================================
  zb_eq_seg_walk u_seg_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .cell_valid_i(cell_valid_i),
      .cell_i      (cell_i),
      .accept_i    (accept),
      .settled_o   (settled),
      .cons_o      (seg_cons),
      .form_o      (seg_form),
      .rotated_o   (seg_rotated),
      .fec_cells_o (seg_fec_cells),
      .block_pos_o (seg_block_pos),
      .seg_last_o  (seg_last),
      .follows_o   (seg_follows)
  );

  // ===========================================================================
  // Window steps
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  assign tick = (step_q == StepLast);

  // ===========================================================================
  // Acceptance
  // ===========================================================================
  // A symbol is open from its sos cell to its eos cell. After a symbol
  // closes or a marker is taken, no cell is taken until the noise variance
  // for the next one is ready, because every cell of a symbol must see the
  // same variance. Cells
  // are taken in the last step of a window only, one per four clocks.
  assign marker = cell_i.mark != MARK_NONE;
  assign cell_ready_o = tick && !pending_q && !noise_busy && cell_slot_free && (marker || settled)
                      && (!second_window_q || pair_start_ok);
  assign accept = cell_valid_i && cell_ready_o;
  assign enter = accept && (!marker || open_q || block_open_q);
  assign closes = accept && (marker ? open_q : cell_i.eos);
  assign forget = accept && marker && !enter;
  assign quiet = !open_q && !pending_q && !cell_valid_i && (flight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (accept && marker) begin
        open_q <= 1'b0;
      end else if (accept) begin
        open_q <= !cell_i.eos;
      end
      if (closes || (accept && marker)) begin
        pending_q <= 1'b1;
      end else if (noise_done) begin
        pending_q <= 1'b0;
      end
    end
  end

  // both groups send an unpaired last cell unchanged
  function automatic logic signed [HW-1:0] sat_h(input logic signed [HW-1:0] first,
                                                 input logic signed [HW-1:0] second);
    logic signed [HW:0] sum;
    sum = (HW + 1)'(first) + (HW + 1)'(second);
    if (sum[HW] != sum[HW-1]) begin
      return sum[HW] ? {1'b1, {(HW - 1) {1'b0}}} : {1'b0, {(HW - 1) {1'b1}}};
    end
    return sum[HW-1:0];
  endfunction

  // ===========================================================================
  // MISO pairs
  // ===========================================================================
  // Both cells of a pair, or a flushed half pair and its marker, leave the
  // combiner in consecutive windows. In the window after such an acceptance
  // only the first cell of a new pair may enter, because it leaves nothing.
  assign miso_cell = BuildLarge && !marker && cell_i.desc.miso;
  assign unpaired = miso_cell && !pair_open_q && cell_i.eos;
  assign pair_start_ok = miso_cell && !cell_i.eos;
  assign pair_ends = pair_open_q && (marker || miso_cell);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_open_q     <= 1'b0;
      second_window_q <= 1'b0;
    end else begin
      if (accept) begin
        pair_open_q <= miso_cell && !pair_open_q && !cell_i.eos;
      end
      if (tick) begin
        second_window_q <= accept && pair_ends;
      end
    end
  end

  // ===========================================================================
  // FEC blocks
  // ===========================================================================
  // Rotation applies to soft-bit cells of QPSK to 256QAM in a segment with a
  // nonzero block length. A marker also enters while a block is open, so the
  // Q-delay can release its pending cell, but it gives a closing beat only
  // when a symbol is open.
  assign rotated_entry = seg_rotated && rotatable(seg_cons) && (seg_fec_cells != '0);
  assign rotated = rotated_entry && !seg_form;
  // A cell that does not follow the previous one takes its position from its
  // frame cell index, so a frame joined inside a segment keeps the blocks of
  // the transmitter.
  assign block_first = !(block_open_q && seg_follows);
  always_comb begin
    if (!block_first) begin
      block_pos = block_pos_q + 1'b1;
    end else if (seg_follows) begin
      block_pos = '0;
    end else begin
      block_pos = seg_block_pos;
    end
  end
  assign block_last = (block_pos == seg_fec_cells - 1'b1) || seg_last
                    || (cell_i.eos && cell_i.desc.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= 1'b0;
      block_pos_q  <= '0;
    end else if (accept) begin
      block_open_q <= !marker && rotated && !block_last;
      block_pos_q  <= block_pos;
    end
  end

  always_comb begin
    tag.car          = cell_i.car;
    tag.sym_idx      = cell_i.desc.sym_idx;
    tag.frame_idx    = cell_i.desc.frame_idx;
    tag.slot         = cell_i.desc.slot;
    // An equalized cell of a rotated entry holds the I part of one point and
    // the Q part of another, so it is given no decision constellation.
    tag.cons         = (rotated_entry && seg_form) ? CONST_CELL : seg_cons;
    tag.form         = seg_form;
    tag.rotated      = rotated;
    tag.block_first  = block_first;
    tag.block_joined = block_first && (block_pos != '0);
    tag.block_last   = block_last;
    tag.eos          = cell_i.eos;
    tag.close        = 1'b0;
    tag.csi_default  = !cfg_i.hold_noise && !noise_measured;
    tag.miso         = miso_cell;
    tag.pair_first   = miso_cell && !pair_open_q && !cell_i.eos;
    tag.pair_second  = miso_cell && pair_open_q;
    tag.erased       = 1'b0;
    if (marker) begin
      // closing beat repeats the tags of the last cell
      tag              = last_tag_q;
      tag.cons         = CONST_CELL;
      tag.form         = 1'b1;
      tag.rotated      = 1'b0;
      tag.block_joined = 1'b0;
      tag.eos          = open_q;
      tag.close        = 1'b1;
      tag.csi_default  = 1'b0;
      tag.miso         = 1'b0;
      tag.pair_first   = 1'b0;
      tag.pair_second  = 1'b0;
      tag.erased       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tag_q <= '0;
    end else if (accept && !marker) begin
      last_tag_q <= tag;
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (tick) begin
      in_valid_q <= enter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter) begin
      in_re_q    <= marker ? '0 : cell_i.re;
      in_im_q    <= marker ? '0 : cell_i.im;
      in_phase_q <= cell_i.phase;
      in_h_re_q  <= marker ? '0 : (unpaired ? sat_h(cell_i.h1_re, cell_i.h2_re) : cell_i.h1_re);
      in_h_im_q  <= marker ? '0 : (unpaired ? sat_h(cell_i.h1_im, cell_i.h2_im) : cell_i.h1_im);
      in_h2_re_q <= miso_cell ? cell_i.h2_re : '0;
      in_h2_im_q <= miso_cell ? cell_i.h2_im : '0;
      in_tag_q   <= tag;
    end
  end

  // ===========================================================================
  // Derotation
  // ===========================================================================
  zb_eq_derot u_derot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .step_i     (step_q),
      .in_valid_i (in_valid_q),
      .in_re_i    (in_re_q),
      .in_im_i    (in_im_q),
      .in_phase_i (in_phase_q),
      .in_h_re_i  (in_h_re_q),
      .in_h_im_i  (in_h_im_q),
      .in_h2_re_i (in_h2_re_q),
      .in_h2_im_i (in_h2_im_q),
      .in_tag_i   (in_tag_q),
      .out_valid_o(rot_valid),
      .out_re_o   (rot_re),
      .out_im_o   (rot_im),
      .out_h_re_o (rot_h_re),
      .out_h_im_o (rot_h_im),
      .out_h2_re_o(rot_h2_re),
      .out_h2_im_o(rot_h2_im),
      .out_tag_o  (rot_tag)
  );

  // ===========================================================================
  // MMSE and CSI
  // ===========================================================================
  zb_eq_mmse u_mmse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_q),
      .noise_var_i   (noise_var),
      .noise_mant_i  (noise_mant),
      .noise_exp_i   (noise_exp),
      .in_valid_i    (rot_valid),
      .in_re_i       (rot_re),
      .in_im_i       (rot_im),
      .in_h_re_i     (rot_h_re),
      .in_h_im_i     (rot_h_im),
      .in_h2_re_i    (rot_h2_re),
      .in_h2_im_i    (rot_h2_im),
      .in_tag_i      (rot_tag),
      .recip_valid_o (eq_recip_valid),
      .recip_value_o (eq_recip_value),
      .recip_valid_i (recip_valid && !noise_busy),
      .recip_mant_i  (recip_mant),
      .recip_exp_i   (recip_exp),
      .out_valid_o   (eq_valid),
      .out_cell_o    (eq_cell),
      .out_level_re_o(eq_level_re),
      .out_level_im_o(eq_level_im),
      .out_re_o      (eq_re),
      .out_im_o      (eq_im),
      .out_h_re_o    (eq_h_re),
      .out_h_im_o    (eq_h_im)
  );

  // ===========================================================================
  // Error power and noise variance
  // ===========================================================================
  zb_eq_err_power u_err_power (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (step_q),
      .hold_noise_i   (cfg_i.hold_noise),
      .cfg_noise_var_i(cfg_i.noise_var),
      .quiet_i        (quiet),
      .forget_i       (forget),
      .in_valid_i     (eq_valid),
      .in_cons_i      ((eq_cell.tag.rotated || eq_cell.tag.miso) ? CONST_CELL : eq_cell.tag.cons),
      .in_close_i     (eq_cell.tag.eos),
      .in_empty_i     (eq_cell.tag.close),
      .in_sym_idx_i   (eq_cell.tag.sym_idx),
      .in_frame_idx_i (eq_cell.tag.frame_idx),
      .in_y_re_i      (eq_cell.y_re),
      .in_y_im_i      (eq_cell.y_im),
      .in_level_re_i  (eq_level_re),
      .in_level_im_i  (eq_level_im),
      .in_re_i        (eq_re),
      .in_im_i        (eq_im),
      .in_h_re_i      (eq_h_re),
      .in_h_im_i      (eq_h_im),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .noise_var_o    (noise_var),
      .noise_mant_o   (noise_mant),
      .noise_exp_o    (noise_exp),
      .measured_o     (noise_measured),
      .recip_valid_o  (noise_recip_valid),
      .recip_value_o  (noise_recip_value),
      .recip_valid_i  (recip_valid && noise_busy),
      .recip_mant_i   (recip_mant),
      .recip_exp_i    (recip_exp),
      .busy_o         (noise_busy),
      .done_o         (noise_done)
  );

  // ===========================================================================
  // Shared reciprocal
  // ===========================================================================
  // The noise update owns the reciprocal while it is busy. It starts only when
  // no cell is between the input register and the MMSE output, so the two
  // users never meet in its pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (tick) begin
      flight_q <= flight_q + FlightW'(enter) - FlightW'(eq_valid);
    end
  end

  zb_recip u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (noise_busy ? noise_recip_valid : eq_recip_valid),
      .in_value_i (noise_busy ? noise_recip_value : eq_recip_value),
      .out_valid_o(recip_valid),
      .out_mant_o (recip_mant),
      .out_exp_o  (recip_exp)
  );

  // ===========================================================================
  // Cell FIFO
  // ===========================================================================
  zb_eq_reserve_fifo #(
      .Width(CellRecW),
      .Depth(CellFifoDepth)
  ) u_cell_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_free_o(cell_slot_free),
      .slot_take_i(enter),
      .in_valid_i (eq_valid && (step_q == '0)),
      .in_data_i  (eq_cell),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head)
  );

  // ===========================================================================
  // Q-delay
  // ===========================================================================
  zb_eq_qdelay u_qdelay (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_valid),
      .head_i      (head),
      .head_pop_o  (head_pop),
      .out_valid_o (pair_valid),
      .out_o       (pair),
      .out_take_i  (pair_take)
  );

  // ===========================================================================
  // Rotated search
  // ===========================================================================
  zb_eq_rot_search u_rot_search (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pair_valid && pair.equalized.tag.rotated),
      .in_i       (pair),
      .in_take_o  (search_take),
      .out_valid_o(search_valid),
      .out_o      (search_out),
      .out_pop_i  (dem_pop && !bypass),
      .empty_o    (search_empty)
  );

  // Unrotated cells skip the search once it holds nothing, which keeps
  // cell order without adding latency to unrotated segments.
  assign bypass = search_empty && pair_valid && !pair.equalized.tag.rotated;
  assign pair_take = bypass ? dem_pop : search_take;
  assign dem_valid = bypass || search_valid;

  always_comb begin
    dem_cell           = '0;
    dem_cell.equalized = pair.equalized;
    if (!bypass) begin
      dem_cell = search_out;
    end
  end

  // ===========================================================================
  // Demapper
  // ===========================================================================
  zb_eq_demapper u_demapper (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cell_valid_i(dem_valid),
      .cell_i      (dem_cell),
      .cell_pop_o  (dem_pop),
      .slot_free_i (beat_slot_free),
      .slot_take_o (beat_slot_take),
      .beat_valid_o(beat_valid),
      .beat_o      (beat)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  zb_eq_reserve_fifo #(
      .Width(BeatW),
      .Depth(BeatFifoDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_free_o(beat_slot_free),
      .slot_take_i(beat_slot_take),
      .in_valid_i (beat_valid),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat)
  );

  assign out_data_o = out_beat.data;
  assign out_user_o = out_beat.user;
  assign out_last_o = out_beat.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_HOLD(eq_cell_hold, cell_valid_i, cell_ready_o, cell_i)
  `ZB_ASSERT_HOLD(eq_out_hold, out_valid_o, out_ready_i, {out_data_o, out_user_o, out_last_o})
  `ZB_ASSERT_NEVER(eq_sos_while_open, accept && !marker && cell_i.sos && open_q)
  `ZB_ASSERT_NEVER(eq_cell_while_closed, accept && !marker && !cell_i.sos && !open_q)
  `ZB_ASSERT_NEVER(eq_marker_flags, cell_valid_i && marker && !(cell_i.sos && cell_i.eos))
  `ZB_ASSERT_NEVER(eq_cell_in_flight_at_close, noise_done && in_valid_q)
  `ZB_ASSERT_NEVER(eq_recip_shared, noise_busy && eq_recip_valid)
  `ZB_ASSERT_NEVER(eq_pair_open_at_sos, accept && !marker && cell_i.sos && pair_open_q)
  `ZB_ASSERT_NEVER(eq_small_miso, !BuildLarge && (pair_open_q || second_window_q))
  `ZB_ASSERT_KNOWN(eq_ready_known, cell_ready_o)
  `ZB_ASSERT_KNOWN(eq_out_valid_known, out_valid_o)
  `ZB_COVER(eq_marker_closes_symbol, accept && marker && open_q)
  `ZB_COVER(eq_out_stall, out_valid_o && !out_ready_i)

endmodule
