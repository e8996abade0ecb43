// =============================================================================
// zb_guard_cand.sv : candidate windows, grids and placement windows
// =============================================================================

module zb_guard_cand
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int SlotW  = 17,
    localparam int CountW = 5
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 busy_i,
    input  logic                 active_i,
    input  logic [    SidxW-1:0] offset_i,
    input  logic [    SidxW-1:0] partner_i,
    // search parameters
    input  logic [NumGuards-1:0] mask_i,
    input  logic [    SidxW-1:0] fft_len_i,
    input  logic [GuardLenW-1:0] stride_i,
    input  logic [GuardLenW-1:0] glen_i        [NumGuards],
    input  logic [    SlotW-1:0] sym_len_i     [NumGuards],
    input  logic [          3:0] last_sym_i,
    input  logic [    SidxW-1:0] freeze_i,
    input  logic [    SidxW-1:0] start_base_i  [NumGuards],
    input  logic [    SidxW-1:0] start_grid_i  [NumGuards],
    input  logic [          2:0] longest_i,
    // lag trial over the main halves of symbol 1
    input  logic                 trial_en_i,
    // chosen guard, known from the decision on
    input  logic                 chosen_valid_i,
    input  logic [          2:0] chosen_i,
    // window requests and term tags of the sample at s2
    output logic                 win_wr_o,
    output logic                 win_rd_o,
    output logic [NumGuards-1:0] add_o,
    output logic [NumGuards-1:0] main_o,
    output logic [NumGuards-1:0] ref_o,
    output logic                 last_o,
    output logic                 place_o,
    output logic                 place_load_o,
    output logic                 place_last_o,
    output logic [PlaceBinW-1:0] place_bin_o,
    output logic                 trial_o,
    output logic                 trial_last_o,
    output logic [          2:0] trial_guard_o,
    // next boundary of the chosen guard after the freeze
    output logic [    SidxW-1:0] pick_grid_o,
    output logic [     SymW-1:0] pick_sym_o
);

  `include "zb_assert.svh"

  localparam int FirstSym = 2;
  localparam int ProfW = 4;
  // placement windows of a guard whose bins hold one term a window
  localparam int PlaceWinsFew = 8;
  localparam int PlaceWinsMany = 2;

  // ===========================================================================
  // Candidate windows
  // ===========================================================================
  // Candidate g has one window per symbol k = 2 .. 2 + C, from k (N + G) - G
  // to k (N + G) + G, and two or eight placement windows from the first
  // symbol whose partners arrive after the freeze, when the decision is
  // known. The write
  // trackers follow the sample offset and the read trackers the partner
  // offset, so every window sample passes through the buffer as one FIFO.
  logic                 aligned_wr;
  logic                 aligned_rd;
  logic [          3:0] stride_mask;
  logic [    SidxW-1:0] wr_start_q  [NumGuards];
  logic [    SidxW-1:0] rd_start_q  [NumGuards];
  logic [   CountW-1:0] wr_sym_q    [NumGuards];
  logic [   CountW-1:0] rd_sym_q    [NumGuards];
  logic [    ProfW-1:0] wr_prof_q   [NumGuards];
  logic [    ProfW-1:0] rd_prof_q   [NumGuards];
  logic [    SidxW-1:0] wr_pos      [NumGuards];
  logic [    SidxW-1:0] rd_pos      [NumGuards];
  logic [NumGuards-1:0] wr_search;
  logic [NumGuards-1:0] rd_search;
  logic [NumGuards-1:0] wr_place;
  logic [NumGuards-1:0] rd_place;
  logic [NumGuards-1:0] wr_skip;
  logic [NumGuards-1:0] rd_skip;
  logic [NumGuards-1:0] wr_in;
  logic [NumGuards-1:0] wr_end;
  logic [NumGuards-1:0] rd_in;
  logic [NumGuards-1:0] rd_end;
  logic [    ProfW-1:0] wins        [NumGuards];

  assign stride_mask = 4'(stride_i - 1'b1);
  assign aligned_wr  = (offset_i[3:0] & stride_mask) == 4'b0000;
  assign aligned_rd  = (partner_i[3:0] & stride_mask) == 4'b0000;

  for (genvar g = 0; g < NumGuards; g++) begin : g_win
    assign wins[g] = (glen_i[g] >= (stride_i << 5)) ? ProfW'(PlaceWinsMany) : ProfW'(PlaceWinsFew);
    assign wr_pos[g] = offset_i - wr_start_q[g];
    assign rd_pos[g] = partner_i - rd_start_q[g];
    // a placement window starts where its partners follow the freeze
    assign wr_search[g] = wr_sym_q[g] <= CountW'(last_sym_i);
    assign rd_search[g] = rd_sym_q[g] <= CountW'(last_sym_i);
    assign wr_place[g] = !wr_search[g] && (wr_prof_q[g] < wins[g])
        && (wr_start_q[g] + fft_len_i >= freeze_i);
    assign rd_place[g] = !rd_search[g] && (rd_prof_q[g] < wins[g])
        && (rd_start_q[g] + fft_len_i >= freeze_i);
    assign wr_skip[g] = !wr_search[g] && (wr_prof_q[g] < wins[g]) && !wr_place[g];
    assign rd_skip[g] = !rd_search[g] && (rd_prof_q[g] < wins[g]) && !rd_place[g];
    assign wr_in[g] = mask_i[g] && aligned_wr && (wr_search[g] || wr_place[g])
        && (wr_pos[g] < (SidxW'(glen_i[g]) << 1));
    assign wr_end[g] = wr_in[g] && (wr_pos[g] == (SidxW'(glen_i[g]) << 1) - SidxW'(stride_i));
    assign rd_in[g] = mask_i[g] && aligned_rd && (rd_search[g] || rd_place[g])
        && (rd_pos[g] < (SidxW'(glen_i[g]) << 1));
    assign rd_end[g] = rd_in[g] && (rd_pos[g] == (SidxW'(glen_i[g]) << 1) - SidxW'(stride_i));
    assign main_o[g] = rd_pos[g] >= SidxW'(glen_i[g]);
    assign ref_o[g] = rd_sym_q[g] == CountW'(FirstSym);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_start_q[g] <= '0;
        rd_start_q[g] <= '0;
        wr_sym_q[g]   <= '0;
        rd_sym_q[g]   <= '0;
        wr_prof_q[g]  <= '0;
        rd_prof_q[g]  <= '0;
      end else if (start_i) begin
        wr_start_q[g] <= start_base_i[g];
        rd_start_q[g] <= start_base_i[g];
        wr_sym_q[g]   <= CountW'(FirstSym);
        rd_sym_q[g]   <= CountW'(FirstSym);
        wr_prof_q[g]  <= '0;
        rd_prof_q[g]  <= '0;
      end else begin
        // the symbols between the search and the placement windows pass one a
        // clock, long before their samples arrive
        if (busy_i && mask_i[g] && wr_skip[g]) begin
          wr_start_q[g] <= wr_start_q[g] + SidxW'(sym_len_i[g]);
          wr_sym_q[g]   <= wr_sym_q[g] + 1'b1;
        end else if (active_i && wr_end[g]) begin
          wr_start_q[g] <= wr_start_q[g] + SidxW'(sym_len_i[g]);
          wr_sym_q[g]   <= wr_sym_q[g] + 1'b1;
          if (wr_place[g]) begin
            wr_prof_q[g] <= wr_prof_q[g] + 1'b1;
          end
        end
        if (busy_i && mask_i[g] && rd_skip[g]) begin
          rd_start_q[g] <= rd_start_q[g] + SidxW'(sym_len_i[g]);
          rd_sym_q[g]   <= rd_sym_q[g] + 1'b1;
        end else if (active_i && rd_end[g]) begin
          rd_start_q[g] <= rd_start_q[g] + SidxW'(sym_len_i[g]);
          rd_sym_q[g]   <= rd_sym_q[g] + 1'b1;
          if (rd_place[g]) begin
            rd_prof_q[g] <= rd_prof_q[g] + 1'b1;
          end
        end
      end
    end
  end

  assign add_o = rd_in & rd_search;
  assign last_o = rd_end[longest_i] && rd_search[longest_i] && (rd_sym_q[longest_i] == CountW'(last_sym_i));

  // ===========================================================================
  // Trial windows
  // ===========================================================================
  // The trial window of candidate g is the main half of its symbol 1, from
  // N + G to N + 2 G. The buffer takes every sample from N + Gmin to
  // N + 2 Gmax, which all come before the search windows, and only the
  // samples of a trial window give a term.
  localparam int TrialPosW = GuardLenW + 1;

  logic [    SidxW-1:0] trial_wr_base;
  logic [    SidxW-1:0] trial_rd_base;
  logic                 trial_wr_near;
  logic                 trial_rd_near;
  logic [GuardLenW-1:0] trial_shortest;
  logic [GuardLenW-1:0] trial_longest;
  logic                 trial_wr;
  logic                 trial_rd;
  logic [NumGuards-1:0] trial_rd_in;

  assign trial_wr_base = offset_i - fft_len_i;
  assign trial_rd_base = partner_i - fft_len_i;
  assign trial_wr_near = trial_en_i && aligned_wr && (trial_wr_base[SidxW-1:TrialPosW] == '0);
  assign trial_rd_near = trial_en_i && aligned_rd && (trial_rd_base[SidxW-1:TrialPosW] == '0);

  always_comb begin
    trial_shortest = '0;
    for (int g = NumGuards - 1; g >= 0; g--) begin
      if (mask_i[g]) begin
        trial_shortest = glen_i[g];
      end
    end
  end

  assign trial_longest = glen_i[longest_i];
  assign trial_wr = trial_wr_near && (trial_wr_base[TrialPosW-1:0] >= TrialPosW'(trial_shortest))
      && (trial_wr_base[TrialPosW-1:0] < (TrialPosW'(trial_longest) << 1));
  assign trial_rd = trial_rd_near && (trial_rd_base[TrialPosW-1:0] >= TrialPosW'(trial_shortest))
      && (trial_rd_base[TrialPosW-1:0] < (TrialPosW'(trial_longest) << 1));

  for (genvar g = 0; g < NumGuards; g++) begin : g_trial
    assign trial_rd_in[g] = mask_i[g] && trial_rd
        && (trial_rd_base[TrialPosW-1:0] >= TrialPosW'(glen_i[g]))
        && (trial_rd_base[TrialPosW-1:0] < (TrialPosW'(glen_i[g]) << 1));
  end

  // shortest candidate whose window holds the term
  always_comb begin
    trial_guard_o = '0;
    for (int g = NumGuards - 1; g >= 0; g--) begin
      if (trial_rd_in[g]) begin
        trial_guard_o = 3'(g);
      end
    end
  end

  assign trial_o = active_i && (|trial_rd_in);
  assign trial_last_o = trial_rd_in[longest_i]
      && (trial_rd_base[TrialPosW-1:0] == (TrialPosW'(trial_longest) << 1) - TrialPosW'(stride_i));

  assign win_wr_o = active_i && !offset_i[SidxW-1] && (|wr_in || trial_wr);
  assign win_rd_o = active_i && !partner_i[SidxW-1] && (|rd_in || trial_rd);

  // ===========================================================================
  // Placement bins of the chosen guard
  // ===========================================================================
  // Bin of a term is floor(2**b pos / G), stepped without a divider, with
  // 2**b = 16 where 16 s <= G and 8 otherwise.
  logic                 chosen_in;
  logic [GuardLenW-1:0] chosen_len;
  logic                 fine;
  logic                 place_first;
  logic [GuardLenW-1:0] place_acc_q;
  logic [PlaceBinW-1:0] place_bin_q;
  logic                 place_stepped_q;
  logic [GuardLenW-1:0] place_acc;
  logic [PlaceBinW-1:0] place_bin;
  logic [GuardLenW-1:0] place_acc_next;

  assign chosen_in = chosen_valid_i && rd_in[chosen_i] && rd_place[chosen_i];
  assign chosen_len = glen_i[chosen_i];
  assign fine = (stride_i << 4) <= chosen_len;
  assign place_first = rd_pos[chosen_i] == '0;
  assign place_acc = place_first ? '0 : place_acc_q;
  assign place_bin = place_first ? '0 : place_bin_q;
  assign place_acc_next = place_acc + (fine ? (stride_i << 4) : (stride_i << 3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_acc_q     <= '0;
      place_bin_q     <= '0;
      place_stepped_q <= 1'b0;
    end else if (active_i && chosen_in) begin
      if (place_acc_next >= chosen_len) begin
        place_acc_q     <= place_acc_next - chosen_len;
        place_bin_q     <= place_bin + 1'b1;
        place_stepped_q <= 1'b1;
      end else begin
        place_acc_q     <= place_acc_next;
        place_bin_q     <= place_bin;
        place_stepped_q <= 1'b0;
      end
    end
  end

  assign place_o = chosen_in;
  // each bin is loaded by its first term of the first window
  assign place_load_o = (rd_prof_q[chosen_i] == '0) && (place_first || place_stepped_q);
  assign place_last_o = rd_end[chosen_i] && (rd_prof_q[chosen_i] == wins[chosen_i] - 1'b1);
  assign place_bin_o = place_bin;

  // ===========================================================================
  // Symbol grid of every candidate
  // ===========================================================================
  // Each tracker holds the next boundary of its candidate. The decision
  // comes less than one symbol before the freeze offset, so one step at
  // most moves the chosen boundary past it.
  logic [SidxW-1:0] grid_q    [NumGuards];
  logic [ SymW-1:0] grid_sym_q[NumGuards];

  always_comb begin
    pick_grid_o = grid_q[chosen_i];
    pick_sym_o  = grid_sym_q[chosen_i];
    if (pick_grid_o < freeze_i) begin
      pick_grid_o = pick_grid_o + SidxW'(sym_len_i[chosen_i]);
      pick_sym_o  = pick_sym_o + 1'b1;
    end
  end

  for (genvar g = 0; g < NumGuards; g++) begin : g_grid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grid_q[g]     <= '0;
        grid_sym_q[g] <= '0;
      end else if (start_i) begin
        grid_q[g]     <= start_grid_i[g];
        grid_sym_q[g] <= SymW'(FirstSym);
      end else if (active_i && (offset_i == grid_q[g])) begin
        grid_q[g]     <= grid_q[g] + SidxW'(sym_len_i[g]);
        grid_sym_q[g] <= grid_sym_q[g] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // placement terms follow the freeze, so the decision is known for all of them
  `ZB_ASSERT_NEVER(place_before_choice, active_i && |(rd_in & rd_place) && !chosen_valid_i)
  `ZB_ASSERT_NEVER(place_sym_wrap, busy_i && (wr_sym_q[chosen_i] == '1))
  `ZB_ASSERT_NEVER(trial_in_search, trial_rd && |rd_in)

endmodule
