// =============================================================================
// zb_frame_grid.sv : trial grids, resumed grids and learned frame length
// =============================================================================

module zb_frame_grid
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  zb_frame_action_e             action_i,
    input  logic                         track_i,
    input  logic                         anchor_wait_i,
    input  logic                         restore_i,
    input  logic                         no_grid_i,
    input  logic             [ SymW-1:0] n_p2_i,
    input  logic             [SidxW-1:0] grid_len_i,
    input  logic             [SidxW-1:0] p1_range_i,
    input  logic             [SidxW-1:0] peak_end_i,
    input  logic             [SidxW-1:0] pred_end_i,
    input  logic             [     23:0] fef_len_i,
    input  logic                         tick_valid_i,
    input  zb_tick_t                     tick_i,
    input  logic                         guard_found_i,
    input  logic             [ SymW-1:0] guard_first_sym_i,
    // trial
    output logic                         snap_found_o,
    output logic             [SidxW-1:0] snap_end_o,
    output logic             [SidxW-1:0] trial_peak_o,
    output logic             [SidxW-1:0] anchor_end_o,
    output logic                         p2_done_o,
    // resumed grid
    output logic             [ SymW-1:0] grid_sym_o,
    // learned frame length
    output logic                         learned_o,
    output logic             [ SymW-1:0] learned_len_o
);

  `include "zb_assert.svh"

  localparam logic [SymW-1:0] SymLast = '1;
  // A restored grid resumes at its first boundary this many samples past the
  // trial peak, which is later than any trial result (70 samples of peak hold
  // and 5,000 clocks of decode at 5 clocks per sample).
  localparam logic [SidxW-1:0] RestoreLead = 32'd1280;

  logic [SidxW-1:0] last_start_q;
  logic [ SymW-1:0] last_sym_q;
  logic             p2_done_q;
  logic [SidxW-1:0] grid_start_q;
  logic [ SymW-1:0] grid_sym_q;
  logic [SidxW-1:0] trial_peak_q;
  logic [SidxW-1:0] anchor_end_q;
  logic             cand_valid_q;
  logic [ SymW-1:0] cand_len_q;
  logic             learned_q;
  logic [ SymW-1:0] learned_len_q;

  // ===========================================================================
  // Frame length and boundary from a trial peak
  // ===========================================================================
  // The P1 of a frame starts on a slot boundary of the grid of the frame
  // before it. The peak is decided about 70 samples after the P1 end, so that
  // boundary is the last tick or one of the two before it (1K slots are 1,032
  // samples at the least), and its symbol index is the frame length. The
  // trial grid starts at that boundary when it lies within G + 32 samples,
  // so the grid is kept. In an open FEF interval no grid is in use.
  logic [SidxW-1:0] trial_p1_start;
  logic [SidxW-1:0] slot_start     [3];
  logic [SidxW-1:0] slot_dev       [3];
  logic             learn_found;
  logic [ SymW-1:0] learn_len;
  logic             snap_found;
  logic [SidxW-1:0] snap_end;

  assign trial_p1_start = peak_end_i - P1Len;
  assign slot_start[0]  = last_start_q;
  assign slot_start[1]  = last_start_q - grid_len_i;
  assign slot_start[2]  = last_start_q - (grid_len_i << 1);

  always_comb begin
    learn_found = 1'b0;
    learn_len   = '0;
    snap_found  = 1'b0;
    snap_end    = peak_end_i;
    for (int m = 0; m < 3; m++) begin
      slot_dev[m] = slot_start[m] - trial_p1_start;
      if (slot_dev[m][SidxW-1]) begin
        slot_dev[m] = -slot_dev[m];
      end
      if (!no_grid_i && !snap_found && slot_dev[m] <= p1_range_i) begin
        snap_found = 1'b1;
        snap_end   = slot_start[m] + P1Len;
      end
      if (!no_grid_i && !learn_found && slot_dev[m] <= p1_range_i &&
          last_sym_q > n_p2_i + SymW'(m)) begin
        learn_found = 1'b1;
        learn_len   = last_sym_q - SymW'(m);
      end
    end
  end

  // ===========================================================================
  // Grid in use before a trial
  // ===========================================================================
  logic grid_behind;

  assign grid_behind = $signed(grid_start_q - trial_peak_q - RestoreLead) < 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_start_q <= '0;
      last_sym_q   <= '0;
      p2_done_q    <= 1'b0;
      grid_start_q <= '0;
      grid_sym_q   <= '0;
      trial_peak_q <= '0;
      anchor_end_q <= '0;
    end else begin
      // last boundary of the grid, carried forward past a trial peak
      if (tick_valid_i && track_i && !anchor_wait_i) begin
        last_start_q <= tick_i.start;
        last_sym_q   <= tick_i.desc.sym_idx;
        if (tick_i.desc.sym_idx > n_p2_i) begin
          p2_done_q <= 1'b1;
        end
      end
      if (anchor_wait_i && grid_behind) begin
        grid_start_q <= grid_start_q + grid_len_i;
        if (grid_sym_q != SymLast) begin
          grid_sym_q <= grid_sym_q + 1'b1;
        end
      end
      if (guard_found_i && !restore_i) begin
        p2_done_q <= 1'b0;
      end

      case (action_i)
        ACT_ANCHOR: begin
          anchor_end_q <= snap_end;
          trial_peak_q <= peak_end_i;
          if (!anchor_wait_i) begin
            grid_start_q <= last_start_q;
            grid_sym_q   <= last_sym_q;
          end
        end
        ACT_REPEAK: begin
          trial_peak_q <= peak_end_i;
        end
        ACT_RESTORE: begin
          // the resumed grid is past its P2 symbols even before its first tick
          anchor_end_q <= grid_start_q;
          p2_done_q    <= 1'b1;
        end
        ACT_FEF_TIMED, ACT_FEF_LOST: begin
          // the next T2 P1 ends fef_len samples after the FEF P1 end
          anchor_end_q <= pred_end_i + SidxW'(fef_len_i);
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Learned frame length
  // ===========================================================================
  // The length is learned from a confirmed trial and kept by its frames.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q  <= 1'b0;
      cand_len_q    <= '0;
      learned_q     <= 1'b0;
      learned_len_q <= '0;
    end else begin
      case (action_i)
        ACT_ANCHOR: begin
          learned_q    <= 1'b0;
          cand_valid_q <= !anchor_wait_i && learn_found;
          cand_len_q   <= learn_len;
        end
        ACT_CONFIRM: begin
          if (anchor_wait_i) begin
            learned_q     <= cand_valid_q;
            learned_len_q <= cand_len_q;
          end
        end
        ACT_NONE, ACT_MISS, ACT_FEF_TIMED, ACT_RESTORE, ACT_REPEAK: ;
        default: learned_q <= 1'b0;
      endcase
      // a trial that windows P2 symbol 0 itself needs no learned length
      if (guard_found_i && anchor_wait_i && guard_first_sym_i == '0) begin
        cand_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign snap_found_o  = snap_found;
  assign snap_end_o    = snap_end;
  assign trial_peak_o  = trial_peak_q;
  assign anchor_end_o  = anchor_end_q;
  assign p2_done_o     = p2_done_q;
  assign grid_sym_o    = grid_sym_q;
  assign learned_o     = learned_q;
  assign learned_len_o = learned_len_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(learned_above_p2, learned_q |-> learned_len_q > n_p2_i)
  `ZB_ASSERT_KNOWN(snap_found_known, snap_found_o)

endmodule
