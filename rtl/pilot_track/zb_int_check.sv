// =============================================================================
// zb_int_check.sv : residual integer carrier check at the pilots
// =============================================================================

module zb_int_check
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          hold_i,
    input  logic                          fd_valid_i,
    input  logic                          fd_ready_i,
    // the check reads the carrier values and a few descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_fd_beat_t                   fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          tag_valid_i,
    // only the continual pilot bit of the tag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_car_tag_t                   tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          tick_valid_i,
    input  logic           [    SeqW-1:0] tick_seq_i,
    // a slip needs at least this level at the shifted positions
    input  logic           [CpLevelW-1:0] floor_i,
    output logic                          decided_o,
    output logic                          level_valid_o,
    output logic           [CpLevelW-1:0] level_o,
    output logic                          apply_o,
    output logic signed    [    NcoW-1:0] step_o,
    output logic                          busy_o,
    output logic                          moved_o,
    output zb_track_stat_t                stat_o
);

  `include "zb_assert.svh"

  localparam int CpMax = 1024;
  localparam int CpIdxW = $clog2(CpMax);
  localparam int BeatW = FdW - CpBeatDrop;
  localparam int AmpW = BeatW;
  localparam int PairW = BeatW + 1;
  localparam int SumW = PairW + CpIdxW + 1;
  localparam int MagW = SumW;
  localparam int NormW = CpLevelW;
  localparam int Span = 5;
  localparam int WordW = 2 * Span;
  localparam int NumCand = 9;
  localparam int OffW = 8;
  localparam int BandLog2 = 9;
  localparam int BandW = CarW - BandLog2;
  localparam int NumDelays = 3;

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } sum_t;

  function automatic logic [AmpW-1:0] amplitude(input logic signed [BeatW-1:0] re,
                                                input logic signed [BeatW-1:0] im);
    logic [BeatW-1:0] abs_re;
    logic [BeatW-1:0] abs_im;
    abs_re = re[BeatW-1] ? unsigned'(-re) : unsigned'(re);
    abs_im = im[BeatW-1] ? unsigned'(-im) : unsigned'(im);
    return (abs_re >= abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
  endfunction

  function automatic logic [MagW-1:0] magnitude(input sum_t value);
    logic [SumW-1:0] abs_re;
    logic [SumW-1:0] abs_im;
    abs_re = value.re[SumW-1] ? unsigned'(-value.re) : unsigned'(value.re);
    abs_im = value.im[SumW-1] ? unsigned'(-value.im) : unsigned'(value.im);
    return (abs_re >= abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
  endfunction

  // ===========================================================================
  // Tap register
  // ===========================================================================
  logic                     tap;
  logic                     t1_valid_q;
  logic                     t1_sos_q;
  logic                     t1_eos_q;
  logic signed  [  FdW-1:0] t1_re_q;
  logic signed  [  FdW-1:0] t1_im_q;
  logic         [BandW-1:0] t1_band_q;
  logic         [ SeqW-1:0] t1_seq_q;
  logic         [ SymW-1:0] t1_sym_q;
  logic         [ FrmW-1:0] t1_frame_q;
  logic                     t1_bank_q;
  zb_fft_size_e             t1_size_q;

  assign tap = fd_valid_i && fd_ready_i && (fd_i.mark == MARK_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= tap;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap) begin
      t1_sos_q   <= fd_i.sos;
      t1_eos_q   <= fd_i.eos;
      t1_re_q    <= fd_i.re;
      t1_im_q    <= fd_i.im;
      t1_band_q  <= fd_i.car[CarW-1:BandLog2];
      t1_seq_q   <= fd_i.desc.seq;
      t1_sym_q   <= fd_i.desc.sym_idx;
      t1_frame_q <= fd_i.desc.frame_idx;
      t1_bank_q  <= fd_i.desc.bank;
      t1_size_q  <= fd_i.desc.fft_size;
    end
  end

  // ===========================================================================
  // Symbol bookkeeping
  // ===========================================================================
  // A symbol is paired when the symbol before it on the tap ended, carried
  // CPs of the same bank and has the previous seq, so the store holds its
  // beats around the same CP list.
  logic                    sos;
  logic                    prev_valid_q;
  logic                    prev_done_q;
  logic                    prev_cp_q;
  logic                    prev_bank_q;
  logic         [SeqW-1:0] prev_seq_q;
  logic         [SymW-1:0] prev_sym_q;
  logic         [FrmW-1:0] prev_frame_q;
  logic                    cur_adjacent_q;
  logic                    cur_paired_q;
  logic                    cur_cp_q;
  logic         [SeqW-1:0] cur_seq_q;
  zb_fft_size_e            cur_size_q;
  logic                    chained;
  logic                    adjacent;
  logic                    paired;
  logic                    sym_cp;

  assign sos = t1_valid_q && t1_sos_q;
  assign chained = prev_valid_q && (t1_seq_q == prev_seq_q + 1'b1);
  assign adjacent = chained && (t1_frame_q == prev_frame_q) && (t1_sym_q == prev_sym_q + 1'b1);
  assign paired = chained && prev_done_q && prev_cp_q && (t1_bank_q == prev_bank_q);
  assign sym_cp = (!sos && cur_cp_q) || tag_i.cont;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_done_q    <= 1'b0;
      prev_cp_q      <= 1'b0;
      prev_bank_q    <= 1'b0;
      prev_seq_q     <= '0;
      prev_sym_q     <= '0;
      prev_frame_q   <= '0;
      cur_adjacent_q <= 1'b0;
      cur_paired_q   <= 1'b0;
      cur_cp_q       <= 1'b0;
      cur_seq_q      <= '0;
      cur_size_q     <= FFT_1K;
    end else if (t1_valid_q) begin
      cur_cp_q <= sym_cp;
      if (sos) begin
        prev_valid_q   <= 1'b1;
        prev_bank_q    <= t1_bank_q;
        prev_seq_q     <= t1_seq_q;
        prev_sym_q     <= t1_sym_q;
        prev_frame_q   <= t1_frame_q;
        cur_adjacent_q <= adjacent;
        cur_paired_q   <= paired;
        cur_seq_q      <= t1_seq_q;
        cur_size_q     <= t1_size_q;
      end
      prev_done_q <= t1_eos_q || (prev_done_q && !sos);
      if (t1_eos_q) begin
        prev_cp_q <= sym_cp;
      end
    end
  end

  // ===========================================================================
  // Store read
  // ===========================================================================
  // Word j of the store holds the quadrants of the beats from two before to
  // two after CP j of the latest symbol. It is read when the tag of CP j
  // arrives and written once its last beat has passed.
  logic [CpIdxW-1:0] idx_q;
  logic [CpIdxW-1:0] idx;
  logic              store_rd;
  logic              store_wr;
  logic [CpIdxW-1:0] store_waddr;
  logic [ WordW-1:0] store_wdata;
  logic [ WordW-1:0] store_rdata;

  assign idx = sos ? '0 : idx_q;
  assign store_rd = t1_valid_q && tag_i.cont;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q <= '0;
    end else if (store_rd) begin
      idx_q <= idx + 1'b1;
    end else if (sos) begin
      idx_q <= '0;
    end
  end

  zb_ram_2p #(
      .Depth(CpMax),
      .Width(WordW)
  ) u_store (
      .clk_i    (clk_i),
      .wr_en_i  (store_wr),
      .wr_addr_i(store_waddr),
      .wr_data_i(store_wdata),
      .rd_en_i  (store_rd),
      .rd_addr_i(idx),
      .rd_data_o(store_rdata)
  );

  // ===========================================================================
  // Beat history
  // ===========================================================================
  logic                      t2_valid_q;
  logic                      t2_sos_q;
  logic                      t2_eos_q;
  logic                      t2_cp_q;
  logic         [CpIdxW-1:0] t2_idx_q;
  logic signed  [ BeatW-1:0] t2_re_q;
  logic signed  [ BeatW-1:0] t2_im_q;
  logic         [ BandW-1:0] t2_band_q;
  logic                      t2_paired_q;
  logic                      t2_adjacent_q;
  logic                      t2_sym_cp_q;
  logic         [  SeqW-1:0] t2_seq_q;
  zb_fft_size_e              t2_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_sos_q      <= t1_sos_q;
      t2_eos_q      <= t1_eos_q;
      t2_cp_q       <= tag_i.cont;
      t2_idx_q      <= idx;
      t2_re_q       <= BeatW'(t1_re_q >>> CpBeatDrop);
      t2_im_q       <= BeatW'(t1_im_q >>> CpBeatDrop);
      t2_band_q     <= t1_band_q;
      t2_paired_q   <= sos ? paired : cur_paired_q;
      t2_adjacent_q <= sos ? adjacent : cur_adjacent_q;
      t2_sym_cp_q   <= sym_cp;
      t2_seq_q      <= sos ? t1_seq_q : cur_seq_q;
      t2_size_q     <= sos ? t1_size_q : cur_size_q;
    end
  end

  // Entry 1 is the beat before the current one and entry 2 the beat before
  // that. A new symbol clears them, so shifts before its first beat add 0.
  logic signed [ BeatW-1:0] x_re       [       3];
  logic signed [ BeatW-1:0] x_im       [       3];
  logic        [  AmpW-1:0] x_amp      [       3];
  logic                     x_cp       [       3];
  logic        [CpIdxW-1:0] x_idx      [       3];
  logic        [ BandW-1:0] x_band     [       3];
  logic        [ WordW-1:0] x_word     [       3];
  logic        [       1:0] quad       [    Span];
  logic signed [ BeatW-1:0] hist_re_q  [     1:2];
  logic signed [ BeatW-1:0] hist_im_q  [     1:2];
  logic        [  AmpW-1:0] hist_amp_q [     1:2];
  logic                     hist_cp_q  [     1:2];
  logic        [CpIdxW-1:0] hist_idx_q [     1:2];
  logic        [ BandW-1:0] hist_band_q[     1:2];
  logic        [ WordW-1:0] hist_word_q[     1:2];
  logic        [       1:0] quad_q     [1:Span-1];

  assign x_re[0]   = t2_re_q;
  assign x_im[0]   = t2_im_q;
  assign x_amp[0]  = amplitude(t2_re_q, t2_im_q);
  assign x_cp[0]   = t2_cp_q;
  assign x_idx[0]  = t2_idx_q;
  assign x_band[0] = t2_band_q;
  assign x_word[0] = store_rdata;
  assign quad[0]   = {t2_im_q[BeatW-1], t2_re_q[BeatW-1]};

  for (genvar h = 1; h <= 2; h++) begin : g_hist
    assign x_re[h]   = t2_sos_q ? '0 : hist_re_q[h];
    assign x_im[h]   = t2_sos_q ? '0 : hist_im_q[h];
    assign x_amp[h]  = t2_sos_q ? '0 : hist_amp_q[h];
    assign x_cp[h]   = !t2_sos_q && hist_cp_q[h];
    assign x_idx[h]  = hist_idx_q[h];
    assign x_band[h] = hist_band_q[h];
    assign x_word[h] = hist_word_q[h];
  end

  for (genvar h = 1; h < Span; h++) begin : g_quad
    assign quad[h] = t2_sos_q ? '0 : quad_q[h];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 1; h <= 2; h++) begin
        hist_re_q[h]   <= '0;
        hist_im_q[h]   <= '0;
        hist_amp_q[h]  <= '0;
        hist_cp_q[h]   <= 1'b0;
        hist_idx_q[h]  <= '0;
        hist_band_q[h] <= '0;
        hist_word_q[h] <= '0;
      end
      for (int h = 1; h < Span; h++) begin
        quad_q[h] <= '0;
      end
    end else if (t2_valid_q) begin
      for (int h = 1; h <= 2; h++) begin
        hist_re_q[h]   <= x_re[h-1];
        hist_im_q[h]   <= x_im[h-1];
        hist_amp_q[h]  <= x_amp[h-1];
        hist_cp_q[h]   <= x_cp[h-1];
        hist_idx_q[h]  <= x_idx[h-1];
        hist_band_q[h] <= x_band[h-1];
        hist_word_q[h] <= x_word[h-1];
      end
      for (int h = 1; h < Span; h++) begin
        quad_q[h] <= quad[h-1];
      end
    end
  end

  // ===========================================================================
  // Store write
  // ===========================================================================
  // The word of a CP two beats back is complete with the current beat. At
  // the end of a symbol the words of CPs on its last two beats are written
  // in the two clocks after, before any word of the next symbol is complete.
  logic [ WordW-1:0] word_done;
  logic [ WordW-1:0] flush_word_q[2];
  logic [CpIdxW-1:0] flush_idx_q [2];
  logic              flush_q     [2];

  assign word_done = {quad[4], quad[3], quad[2], quad[1], quad[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < 2; f++) begin
        flush_word_q[f] <= '0;
        flush_idx_q[f]  <= '0;
        flush_q[f]      <= 1'b0;
      end
    end else if (t2_valid_q && t2_eos_q) begin
      flush_word_q[0] <= {quad[3], quad[2], quad[1], quad[0], 2'b00};
      flush_idx_q[0]  <= x_idx[1];
      flush_q[0]      <= x_cp[1];
      flush_word_q[1] <= {quad[2], quad[1], quad[0], 4'b0000};
      flush_idx_q[1]  <= x_idx[0];
      flush_q[1]      <= x_cp[0];
    end else begin
      flush_word_q[0] <= flush_word_q[1];
      flush_idx_q[0]  <= flush_idx_q[1];
      flush_q[0]      <= flush_q[1];
      flush_q[1]      <= 1'b0;
    end
  end

  always_comb begin
    if (t2_valid_q && x_cp[2]) begin
      store_wr    = 1'b1;
      store_waddr = x_idx[2];
      store_wdata = word_done;
    end else begin
      store_wr    = flush_q[0];
      store_waddr = flush_idx_q[0];
      store_wdata = flush_word_q[0];
    end
  end

  // ===========================================================================
  // Shift sums
  // ===========================================================================
  // Candidate 0 is the CP sum. Candidates 1 to 8 pair shifts -1, +1, -2, +2
  // each with the cross sum against the CP itself (the previous symbol
  // unshifted) and the sum against the same shift. Level l of shift k is
  // the amplitude sum of the current beats at the shifted positions.
  //
  // Every candidate is summed per band of 512 CP carriers and the band
  // magnitudes are added up, because a sampling drift turns the band edges
  // apart by more than a turn at 32K. A term arrives up to two beats after
  // its CP, so each delay keeps the band of the CP it last summed.
  localparam int NumLevels = 5;
  // beats from the CP to the current one, per candidate
  localparam int TermDelay[NumCand] = '{0, 0, 0, 1, 1, 0, 0, 2, 2};

  logic signed [PairW-1:0] pair_sum [        3];
  logic signed [PairW-1:0] pair_diff[        3];
  logic        [      1:0] term_beat[  NumCand];
  logic        [      1:0] term_quad[  NumCand];
  logic                    term_en  [  NumCand];
  logic        [BandW-1:0] band_q   [NumDelays];
  logic                    band_new [NumDelays];
  logic        [ MagW-1:0] total_q  [  NumCand];
  logic                    fresh_q  [  NumCand];
  logic        [ AmpW-1:0] level_add[NumLevels];
  logic                    level_en [NumLevels];
  sum_t                    sum_q    [  NumCand];
  sum_t                    final_q  [  NumCand];
  logic        [NormW-1:0] level_q  [NumLevels];
  logic        [NormW-1:0] lfinal_q [NumLevels];
  logic                    restart;
  logic                    close;

  // quadrant at offset m of a word, m = shift + 2
  function automatic logic [1:0] word_quad(input logic [WordW-1:0] word, input int m);
    return word[2*(Span-1-m)+:2];
  endfunction

  assign restart = t2_valid_q && t2_sos_q;
  assign close   = t2_valid_q && t2_eos_q;

  // A term is the beat times the conjugate of the quadrant corner u + jv,
  // which takes re + im or re - im, negated, for either component.
  for (genvar h = 0; h < 3; h++) begin : g_pair
    assign pair_sum[h]  = PairW'(x_re[h]) + PairW'(x_im[h]);
    assign pair_diff[h] = PairW'(x_re[h]) - PairW'(x_im[h]);
  end

  assign term_beat[0] = 2'd0;
  assign term_quad[0] = word_quad(x_word[0], 2);
  assign term_beat[1] = 2'd1;
  assign term_quad[1] = word_quad(x_word[0], 2);
  assign term_beat[2] = 2'd1;
  assign term_quad[2] = word_quad(x_word[0], 1);
  assign term_beat[3] = 2'd0;
  assign term_quad[3] = word_quad(x_word[1], 2);
  assign term_beat[4] = 2'd0;
  assign term_quad[4] = word_quad(x_word[1], 3);
  assign term_beat[5] = 2'd2;
  assign term_quad[5] = word_quad(x_word[0], 2);
  assign term_beat[6] = 2'd2;
  assign term_quad[6] = word_quad(x_word[0], 0);
  assign term_beat[7] = 2'd0;
  assign term_quad[7] = word_quad(x_word[2], 2);
  assign term_beat[8] = 2'd0;
  assign term_quad[8] = word_quad(x_word[2], 4);

  for (genvar c = 0; c < NumCand; c++) begin : g_term_en
    assign term_en[c] = t2_valid_q && x_cp[TermDelay[c]];
  end

  // band of the CP a delay summed last
  for (genvar d = 0; d < NumDelays; d++) begin : g_band
    assign band_new[d] = x_band[d] != band_q[d];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        band_q[d] <= '0;
      end else if (t2_valid_q && x_cp[d]) begin
        band_q[d] <= x_band[d];
      end
    end
  end

  // levels in the order -2, -1, 0, +1, +2
  assign level_add[0] = x_amp[2];
  assign level_add[1] = x_amp[1];
  assign level_add[2] = x_amp[0];
  assign level_add[3] = x_amp[0];
  assign level_add[4] = x_amp[0];
  assign level_en[0]  = t2_valid_q && x_cp[0];
  assign level_en[1]  = t2_valid_q && x_cp[0];
  assign level_en[2]  = t2_valid_q && x_cp[0];
  assign level_en[3]  = t2_valid_q && x_cp[1];
  assign level_en[4]  = t2_valid_q && x_cp[2];

  // Band fold
  // A term of a new band moves the band sum of its candidate into a fold
  // register and starts the band sum afresh. The fold magnitudes are added
  // to the totals one per clock, lowest candidate first, so candidate c is
  // done c + 1 clocks after its band change at the latest, before the
  // decision reads it. A band change lies at least 512 beats after the one
  // before, and the first CP of a symbol folds nothing, so the folds left
  // by an ended symbol are done before the next symbol makes one. Folds of
  // a symbol cut short by a marker are dropped at the next sos beat.
  sum_t               fold_q        [NumCand];
  logic [NumCand-1:0] fold_pend_q;
  logic               fold_closed_q;
  logic [NumCand-1:0] fold_set;
  logic [NumCand-1:0] fold_take;
  logic [NumCand-1:0] fold_pend;
  logic               fold_drop;
  sum_t               fold_pick;
  logic [   MagW-1:0] fold_mag;

  assign fold_take = fold_pend_q & (~fold_pend_q + 1'b1);
  assign fold_drop = restart && !fold_closed_q;
  assign fold_pend = (fold_drop ? '0 : fold_pend_q & ~fold_take) | fold_set;

  always_comb begin
    fold_pick = '0;
    for (int c = 0; c < NumCand; c++) begin
      fold_pick.re = fold_pick.re | (fold_take[c] ? fold_q[c].re : '0);
      fold_pick.im = fold_pick.im | (fold_take[c] ? fold_q[c].im : '0);
    end
  end

  assign fold_mag = magnitude(fold_pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_pend_q   <= '0;
      fold_closed_q <= 1'b0;
    end else begin
      fold_pend_q   <= fold_pend;
      fold_closed_q <= (fold_pend != '0) && (close || fold_closed_q);
    end
  end

  // The sums take every clock, adding 0 while no term is enabled, so they
  // need no hold multiplexer. A total is not cleared at the sos beat but
  // marked fresh, because the decision of the symbol before still reads it.
  // The first fold of the new symbol, or its eos beat, starts it afresh.
  // Folds of an ended symbol still add to its total.
  for (genvar c = 0; c < NumCand; c++) begin : g_sum
    logic                   same;
    logic                   neg_re;
    logic                   neg_im;
    logic                   add;
    logic                   renew;
    logic signed [SumW-1:0] val_re;
    logic signed [SumW-1:0] val_im;
    sum_t                   base;
    sum_t                   open;
    sum_t                   next;
    logic        [MagW-1:0] total_base;
    logic        [MagW-1:0] total_next;

    assign same = term_quad[c][0] == term_quad[c][1];
    assign neg_re = term_en[c] && term_quad[c][0];
    assign neg_im = term_en[c] && (term_quad[c][0] ^ same);
    assign val_re = !term_en[c] ? '0 :
        SumW'(same ? pair_sum[term_beat[c]] : pair_diff[term_beat[c]]);
    assign val_im = !term_en[c] ? '0 :
        SumW'(same ? pair_diff[term_beat[c]] : pair_sum[term_beat[c]]);
    assign base = restart ? '0 : sum_q[c];
    assign fold_set[c] = term_en[c] && band_new[TermDelay[c]] && (base != '0);
    assign open = fold_set[c] ? '0 : base;
    assign next.re = open.re + (val_re ^ {SumW{neg_re}}) + SumW'(neg_re);
    assign next.im = open.im + (val_im ^ {SumW{neg_im}}) + SumW'(neg_im);
    assign add = fold_take[c] && !fold_drop;
    assign renew = fresh_q[c] && !fold_closed_q && (add || close);
    assign total_base = renew ? '0 : total_q[c];
    assign total_next = total_base + (add ? fold_mag : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q[c]   <= '0;
        final_q[c] <= '0;
        total_q[c] <= '0;
        fresh_q[c] <= 1'b1;
        fold_q[c]  <= '0;
      end else begin
        sum_q[c]   <= next;
        total_q[c] <= total_next;
        if (restart) begin
          fresh_q[c] <= 1'b1;
        end else if (renew) begin
          fresh_q[c] <= 1'b0;
        end
        if (fold_set[c]) begin
          fold_q[c] <= base;
        end
        if (close) begin
          final_q[c] <= next;
        end
      end
    end
  end

  for (genvar l = 0; l < NumLevels; l++) begin : g_level
    logic [NormW-1:0] next;

    assign next = (restart ? '0 : level_q[l]) + (level_en[l] ? NormW'(level_add[l]) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[l]  <= '0;
        lfinal_q[l] <= '0;
      end else begin
        level_q[l] <= next;
        if (close) begin
          lfinal_q[l] <= next;
        end
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  // Step s registers the amplitude of candidate s - 1 and compares the one
  // registered in the step before. Step 0 waits for the last band folds,
  // step 1 only reads the CP sum, step 2
  // judges it, steps 3 to 10 keep the largest shift sum, and step 11 judges
  // the winner against the level of its shift and the floor.
  localparam int StepW = 4;
  localparam int LastStep = NumCand + 2;

  logic                     dec_q;
  logic         [StepW-1:0] step_q;
  logic                     dec_cp_q;
  logic                     dec_paired_q;
  logic                     dec_adjacent_q;
  logic         [ SeqW-1:0] dec_seq_q;
  zb_fft_size_e             dec_size_q;
  logic         [ MagW-1:0] mag_q;
  logic         [ MagW-1:0] best_mag_q;
  logic         [      2:0] best_q;
  logic         [ MagW-1:0] cp_mag_q;
  logic                     cp_coherent_q;
  logic                     cp_holds;
  sum_t                     cand;
  logic                     cand_pick;
  logic         [ MagW-1:0] cand_total;
  logic         [ MagW-1:0] cand_mag;
  logic         [      2:0] step_level;
  logic         [      2:0] best_level;
  logic         [NormW-1:0] best_norm;
  logic                     dec_last;
  logic                     win;

  assign cand_pick = (step_q != '0) && (step_q <= StepW'(NumCand));
  assign cand = cand_pick ? final_q[step_q-1'b1] : final_q[0];
  assign cand_total = cand_pick ? total_q[step_q-1'b1] : total_q[0];
  assign cand_mag = cand_total + magnitude(cand);

  // level index of the candidate registered in the step before
  always_comb begin
    case (step_q)
      4'd3, 4'd4: step_level = 3'd1;
      4'd5, 4'd6: step_level = 3'd3;
      4'd7, 4'd8: step_level = 3'd0;
      default:    step_level = 3'd4;
    endcase
  end

  assign best_level = best_q;
  assign best_norm = lfinal_q[best_level];
  assign dec_last = dec_q && (step_q == StepW'(LastStep));
  // A coherent CP sum keeps the pilots on their positions unless a shift
  // sum is more than four times larger. Neighbouring CPs give a moved
  // symbol a few coherent terms at the CP positions.
  assign cp_holds = cp_coherent_q && ((MagW + 2)'(cp_mag_q) << 2 >= (MagW + 2)'(best_mag_q));
  assign win = !cp_holds && (best_mag_q >= MagW'(best_norm)) && (best_norm >= floor_i) &&
      (best_norm != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q          <= 1'b0;
      step_q         <= '0;
      dec_cp_q       <= 1'b0;
      dec_paired_q   <= 1'b0;
      dec_adjacent_q <= 1'b0;
      dec_seq_q      <= '0;
      dec_size_q     <= FFT_1K;
      mag_q          <= '0;
      best_mag_q     <= '0;
      best_q         <= 3'd2;
      cp_mag_q       <= '0;
      cp_coherent_q  <= 1'b0;
    end else if (t2_valid_q && t2_eos_q) begin
      dec_q          <= 1'b1;
      step_q         <= 4'd0;
      dec_cp_q       <= t2_sym_cp_q;
      dec_paired_q   <= t2_paired_q;
      dec_adjacent_q <= t2_adjacent_q;
      dec_seq_q      <= t2_seq_q;
      dec_size_q     <= t2_size_q;
    end else if (dec_q) begin
      mag_q <= cand_mag;
      if (step_q == 4'd2) begin
        cp_mag_q      <= mag_q;
        cp_coherent_q <= (mag_q >= MagW'(lfinal_q[2])) && (lfinal_q[2] != '0);
      end
      if (step_q == 4'd3 || (step_q > 4'd3 && step_q < StepW'(LastStep) && mag_q > best_mag_q))
          begin
        best_mag_q <= mag_q;
        best_q     <= step_level;
      end
      if (dec_last) begin
        dec_q <= 1'b0;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slip history, muting and correction
  // ===========================================================================
  logic                      hist_valid_q;
  logic           [     2:0] slip_hist_q;
  logic                      pend_q;
  logic                      wait_q;
  logic           [SeqW-1:0] wait_seq_q;
  logic signed    [NcoW-1:0] step_word_q;
  zb_track_stat_t            stat_q;
  logic           [     2:0] winner;
  logic signed    [OffW-1:0] winner_off;
  logic           [SeqW-1:0] seq_after;
  logic                      muted;
  logic                      checked;
  logic                      slip;
  logic                      apply;
  logic           [     4:0] word_shift;

  assign winner = win ? best_q : 3'd2;
  assign winner_off = OffW'(signed'({1'b0, winner}) - 4'sd2);
  assign seq_after = dec_seq_q - wait_seq_q;
  assign muted = pend_q || (wait_q && seq_after[SeqW-1]);
  assign checked = dec_cp_q && dec_paired_q && !muted;
  assign slip = dec_last && checked && hist_valid_q && dec_adjacent_q && (winner != 3'd2) &&
      (winner == slip_hist_q);
  assign apply = tick_valid_i && pend_q && !stat_q.int_slip;
  assign word_shift = 5'(32 - fft_log2(dec_size_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= 1'b0;
      slip_hist_q  <= 3'd2;
      pend_q       <= 1'b0;
      wait_q       <= 1'b0;
      wait_seq_q   <= '0;
      step_word_q  <= '0;
      stat_q       <= '0;
    end else begin
      stat_q.int_slip <= slip;

      if (dec_last) begin
        if (!checked || slip) begin
          hist_valid_q <= 1'b0;
        end else begin
          hist_valid_q <= 1'b1;
          slip_hist_q  <= winner;
        end
        if (wait_q && !muted) begin
          wait_q <= 1'b0;
        end
      end

      if (slip) begin
        stat_q.int_off <= winner_off;
      end

      if (slip && !hold_i) begin
        pend_q      <= 1'b1;
        step_word_q <= NcoW'(winner_off) <<< word_shift;
      end else if (apply) begin
        pend_q     <= 1'b0;
        wait_q     <= 1'b1;
        wait_seq_q <= tick_seq_i;
      end
    end
  end

  // A symbol whose pilots may sit off their positions, from the first
  // nonzero winner until the corrected symbols arrive
  assign busy_o = pend_q || wait_q || (hist_valid_q && (slip_hist_q != 3'd2));
  assign decided_o = dec_last;
  assign moved_o = dec_last && checked && (winner != 3'd2);
  assign level_valid_o = dec_last && checked;
  assign level_o = lfinal_q[2];
  assign apply_o = apply;
  assign step_o = step_word_q;
  assign stat_o = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(tag_aligned_check, tag_valid_i == t1_valid_q)
  `ZB_ASSERT_NEVER(slip_pending_muted, slip && pend_q)
  `ZB_ASSERT_NEVER(eos_during_decision, t2_valid_q && t2_eos_q && dec_q)
  `ZB_ASSERT_NEVER(store_same_word, store_rd && store_wr && (idx == store_waddr))
  `ZB_ASSERT_NEVER(flush_clash, t2_valid_q && x_cp[2] && flush_q[0])
  `ZB_ASSERT_NEVER(fold_overrun, (fold_set & fold_pend_q & ~fold_take) != '0)
  `ZB_ASSERT_NEVER(fold_crossing, fold_closed_q && (fold_set != '0))
  `ZB_ASSERT_NEVER(fold_during_decision, dec_q && (fold_set != '0))
  `ZB_ASSERT_NEVER(fold_read_early, dec_q && cand_pick && fold_pend_q[step_q-1'b1])
  `ZB_ASSERT_KNOWN(slip_known, stat_o.int_slip)

endmodule
