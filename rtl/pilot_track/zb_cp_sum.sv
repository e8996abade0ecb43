// =============================================================================
// zb_cp_sum.sv : continual pilot store and differential sums
// =============================================================================

module zb_cp_sum
  import zb_pkg::*;
  import zb_pilot_track_pkg::*;
#(
    localparam int SumW = PowW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    fd_valid_i,
    input  logic                    fd_ready_i,
    // the tap reads the carrier values and a few descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  zb_fd_beat_t             fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    tag_valid_i,
    input  zb_car_tag_t             tag_i,
    output logic                    rec_valid_o,
    output zb_cpe_kind_e            rec_kind_o,
    output logic                    rec_adjacent_o,
    output logic         [SeqW-1:0] rec_seq_o,
    output logic signed  [SumW-1:0] rec_re_o,
    output logic signed  [SumW-1:0] rec_im_o,
    output logic signed  [SumW-1:0] rec_step_re_o,
    output logic signed  [SumW-1:0] rec_step_im_o,
    output logic         [SumW-1:0] rec_norm_o,
    output logic         [SumW-1:0] rec_coh_o,
    output zb_fft_size_e            rec_size_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int CpMax = 1024;
  localparam int CpIdxW = $clog2(CpMax);
  localparam int StoreW = 2 * FdW;
  localparam int ProdW = 2 * FdW + 1;
  localparam int ProdShift = 11;
  localparam int TermW = ProdW - ProdShift;
  localparam int GroupLog2 = 9;
  localparam int GroupW = CarW - GroupLog2;

  // ===========================================================================
  // Tap register
  // ===========================================================================
  logic                    t1_valid_q;
  logic                    t1_sos_q;
  logic                    t1_eos_q;
  logic signed  [ FdW-1:0] t1_re_q;
  logic signed  [ FdW-1:0] t1_im_q;
  logic         [SeqW-1:0] t1_seq_q;
  logic         [SymW-1:0] t1_sym_q;
  logic         [FrmW-1:0] t1_frame_q;
  logic                    t1_data_q;
  logic                    t1_bank_q;
  logic       [GroupW-1:0] t1_group_q;
  zb_fft_size_e            t1_size_q;
  logic                    tap;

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
      t1_sos_q <= fd_i.sos;
      t1_eos_q <= fd_i.eos;
      t1_re_q <= fd_i.re;
      t1_im_q <= fd_i.im;
      t1_seq_q <= fd_i.desc.seq;
      t1_sym_q <= fd_i.desc.sym_idx;
      t1_frame_q <= fd_i.desc.frame_idx;
      t1_data_q <= fd_i.desc.slot == SLOT_DATA;
      t1_bank_q <= fd_i.desc.bank;
      t1_group_q <= fd_i.car[CarW-1:GroupLog2];
      t1_size_q <= fd_i.desc.fft_size;
    end
  end

  // ===========================================================================
  // Symbol kind
  // ===========================================================================
  logic                    prev_valid_q;
  logic         [SeqW-1:0] prev_seq_q;
  logic         [SymW-1:0] prev_sym_q;
  logic         [FrmW-1:0] prev_frame_q;
  logic                    prev_data_q;
  logic                    prev_bank_q;
  zb_cpe_kind_e            cur_kind_q;
  logic                    cur_adjacent_q;
  logic         [SeqW-1:0] cur_seq_q;
  zb_fft_size_e            cur_size_q;
  zb_fft_size_e            size;
  logic                    sos;
  logic                    chained;
  zb_cpe_kind_e            kind;
  logic                    adjacent;
  logic         [SeqW-1:0] seq;

  assign sos = t1_valid_q && t1_sos_q;
  assign chained = prev_valid_q && (t1_seq_q == prev_seq_q + 1'b1);

  // A chained symbol can still lie several slots after the previous one,
  // because seq skips every slot without a window. Only a symbol of the same
  // frame with the next symbol index may steer the loops.
  assign adjacent = sos ? chained && (t1_frame_q == prev_frame_q) &&
                          (t1_sym_q == prev_sym_q + 1'b1) : cur_adjacent_q;

  always_comb begin
    if (!sos) begin
      kind = cur_kind_q;
    end else if (!chained) begin
      kind = KIND_FIRST;
    end else if (t1_data_q && prev_data_q && (prev_bank_q == t1_bank_q)) begin
      kind = KIND_CP;
    end else begin
      kind = KIND_DIFF;
    end
  end

  assign seq  = sos ? t1_seq_q : cur_seq_q;
  assign size = sos ? t1_size_q : cur_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_seq_q   <= '0;
      prev_sym_q   <= '0;
      prev_frame_q <= '0;
      prev_data_q  <= 1'b0;
      prev_bank_q  <= 1'b0;
      cur_kind_q   <= KIND_FIRST;
      cur_adjacent_q <= 1'b0;
      cur_seq_q    <= '0;
      cur_size_q   <= FFT_1K;
    end else if (sos) begin
      prev_valid_q <= 1'b1;
      prev_seq_q   <= t1_seq_q;
      prev_sym_q   <= t1_sym_q;
      prev_frame_q <= t1_frame_q;
      prev_data_q  <= t1_data_q;
      prev_bank_q  <= t1_bank_q;
      cur_kind_q   <= kind;
      cur_adjacent_q <= adjacent;
      cur_seq_q    <= t1_seq_q;
      cur_size_q   <= t1_size_q;
    end
  end

  // ===========================================================================
  // CP count
  // ===========================================================================
  // The classifier of the channel estimator marks the continual pilots, so
  // the j-th marked carrier of a symbol is entry j of the list.
  logic              match;
  logic [CpIdxW-1:0] idx_q;
  logic [CpIdxW-1:0] idx;

  assign match = t1_valid_q && tag_i.cont;
  assign idx   = sos ? '0 : idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q <= '0;
    end else if (match) begin
      idx_q <= idx + 1'b1;
    end else if (sos) begin
      idx_q <= '0;
    end
  end

  // ===========================================================================
  // CP store
  // ===========================================================================
  logic                      t2_valid_q;
  logic                      t2_match_q;
  logic                      t2_sos_q;
  logic                      t2_eos_q;
  logic                      t2_odd_q;
  logic         [CpIdxW-2:0] t2_addr_q;
  logic signed  [   FdW-1:0] t2_re_q;
  logic signed  [   FdW-1:0] t2_im_q;
  zb_cpe_kind_e              t2_kind_q;
  logic                      t2_adjacent_q;
  logic         [  SeqW-1:0] t2_seq_q;
  logic                      t2_ref_q;
  logic         [GroupW-1:0] t2_group_q;
  zb_fft_size_e              t2_size_q;
  logic                      store_rd      [2];
  logic                      store_wr      [2];
  logic         [StoreW-1:0] store_rdata   [2];
  logic                      use_store;

  assign use_store = match && (kind == KIND_CP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_match_q <= 1'b0;
      t2_sos_q   <= 1'b0;
      t2_eos_q   <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
      t2_match_q <= match;
      t2_sos_q   <= sos;
      t2_eos_q   <= t1_valid_q && t1_eos_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_odd_q <= idx[0];
      t2_addr_q <= idx[CpIdxW-1:1];
      t2_re_q <= t1_re_q;
      t2_im_q <= t1_im_q;
      t2_kind_q <= kind;
      t2_adjacent_q <= adjacent;
      t2_seq_q <= seq;
      t2_ref_q <= tag_i.sym_ref;
      t2_group_q <= t1_group_q;
      t2_size_q <= size;
    end
  end

  // A CP is read in its own clock and written back one clock later, so the
  // store is split by index parity and consecutive CPs never meet in a bank.
  for (genvar b = 0; b < 2; b++) begin : g_store
    assign store_rd[b] = use_store && (idx[0] == b[0]);
    assign store_wr[b] = t2_match_q && (t2_odd_q == b[0]);

    zb_ram_sp #(
        .Depth(CpMax / 2),
        .Width(StoreW)
    ) u_store (
        .clk_i  (clk_i),
        .en_i   (store_rd[b] || store_wr[b]),
        .we_i   (store_wr[b]),
        .addr_i (store_wr[b] ? t2_addr_q : idx[CpIdxW-1:1]),
        .wmask_i('1),
        .wdata_i({t2_im_q, t2_re_q}),
        .rdata_o(store_rdata[b])
    );
  end

  // ===========================================================================
  // Pilot sign
  // ===========================================================================
  logic prev_ref_q;
  logic flip_q;
  logic flip;

  assign flip = t2_sos_q ? (t2_ref_q ^ prev_ref_q) : flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_ref_q <= 1'b0;
      flip_q     <= 1'b0;
    end else if (t2_sos_q) begin
      prev_ref_q <= t2_ref_q;
      flip_q     <= flip;
    end
  end

  // ===========================================================================
  // Store read register
  // ===========================================================================
  // The macro output is registered before the products, because the store
  // access and a multiply-accumulate do not fit one clock in the flat top.
  logic                      t2b_valid_q;
  logic                      t2b_match_q;
  logic                      t2b_eos_q;
  logic signed  [   FdW-1:0] t2b_re_q;
  logic signed  [   FdW-1:0] t2b_im_q;
  zb_cpe_kind_e              t2b_kind_q;
  logic                      t2b_adjacent_q;
  logic         [  SeqW-1:0] t2b_seq_q;
  logic                      t2b_flip_q;
  logic         [GroupW-1:0] t2b_group_q;
  zb_fft_size_e              t2b_size_q;
  logic         [StoreW-1:0] t2b_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2b_valid_q <= 1'b0;
      t2b_match_q <= 1'b0;
      t2b_eos_q   <= 1'b0;
    end else begin
      t2b_valid_q <= t2_valid_q;
      t2b_match_q <= t2_match_q;
      t2b_eos_q   <= t2_valid_q && t2_eos_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid_q) begin
      t2b_re_q       <= t2_re_q;
      t2b_im_q       <= t2_im_q;
      t2b_kind_q     <= t2_kind_q;
      t2b_adjacent_q <= t2_adjacent_q;
      t2b_seq_q      <= t2_seq_q;
      t2b_flip_q     <= flip;
      t2b_group_q    <= t2_group_q;
      t2b_size_q     <= t2_size_q;
      t2b_prev_q     <= store_rdata[t2_odd_q];
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================
  logic                      t3_term_q;
  logic                      t3_eos_q;
  zb_cpe_kind_e              t3_kind_q;
  logic                      t3_adjacent_q;
  logic         [  SeqW-1:0] t3_seq_q;
  logic                      t3_flip_q;
  logic         [GroupW-1:0] t3_group_q;
  zb_fft_size_e              t3_size_q;
  logic signed  [ ProdW-1:0] t3_re_q;
  logic signed  [ ProdW-1:0] t3_im_q;
  logic         [StoreW-1:0] prev;
  logic signed  [ ProdW-1:0] x_re;
  logic signed  [ ProdW-1:0] x_im;
  logic signed  [ ProdW-1:0] y_re;
  logic signed  [ ProdW-1:0] y_im;

  assign prev = t2b_prev_q;
  assign x_re = ProdW'(t2b_re_q);
  assign x_im = ProdW'(t2b_im_q);
  assign y_re = ProdW'(signed'(prev[FdW-1:0]));
  assign y_im = ProdW'(signed'(prev[StoreW-1:FdW]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_term_q <= 1'b0;
      t3_eos_q  <= 1'b0;
    end else begin
      t3_term_q <= t2b_match_q && (t2b_kind_q == KIND_CP);
      t3_eos_q  <= t2b_eos_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2b_valid_q) begin
      t3_kind_q <= t2b_kind_q;
      t3_adjacent_q <= t2b_adjacent_q;
      t3_seq_q <= t2b_seq_q;
      t3_flip_q <= t2b_flip_q;
      t3_group_q <= t2b_group_q;
      t3_size_q <= t2b_size_q;
      t3_re_q <= x_re * y_re + x_im * y_im;
      t3_im_q <= x_im * y_re - x_re * y_im;
    end
  end

  // ===========================================================================
  // Sum
  // ===========================================================================
  localparam logic signed [ProdW-1:0] Half = ProdW'(1) <<< (ProdShift - 1);
  localparam logic [TermW:0] AmpFloor = 4;

  logic signed  [TermW-1:0] term_re;
  logic signed  [TermW-1:0] term_im;
  logic signed  [ SumW-1:0] sum_re_q;
  logic signed  [ SumW-1:0] sum_im_q;
  logic                     t4_eos_q;
  zb_cpe_kind_e             t4_kind_q;
  logic                     t4_adjacent_q;
  logic         [ SeqW-1:0] t4_seq_q;
  logic                     t4_flip_q;
  logic signed  [ SumW-1:0] base_re;
  logic signed  [ SumW-1:0] base_im;
  zb_fft_size_e             t4_size_q;
  logic         [TermW-1:0] term_mag_re;
  logic         [TermW-1:0] term_mag_im;
  logic                     amp_valid_q;
  logic         [  TermW:0] amp_q;
  logic         [  TermW:0] term_amp;
  logic         [ SumW-1:0] norm_q;
  logic         [ SumW-1:0] norm_total;

  assign term_re = TermW'((t3_re_q + Half) >>> ProdShift);
  assign term_im = TermW'((t3_im_q + Half) >>> ProdShift);

  // the close of one symbol and the first term of the next can meet
  assign base_re = t4_eos_q ? '0 : sum_re_q;
  assign base_im = t4_eos_q ? '0 : sum_im_q;

  // The amplitude of a term is registered before it enters the norm, so the
  // norm of a symbol is complete one clock after its sums and is read at the
  // record together with the amplitude still in the register. A term counts
  // at least AmpFloor, because terms of weak noise round to a few LSB, and a
  // sum of one or two such terms would otherwise read as coherent.
  assign term_mag_re = term_re[TermW-1] ? unsigned'(-term_re) : unsigned'(term_re);
  assign term_mag_im = term_im[TermW-1] ? unsigned'(-term_im) : unsigned'(term_im);
  assign norm_total = norm_q + (amp_valid_q ? SumW'(amp_q) : '0);
  assign term_amp = (term_mag_re >= term_mag_im) ?
      (TermW + 1)'(term_mag_re) + (TermW + 1)'(term_mag_im >> 1) :
      (TermW + 1)'(term_mag_im) + (TermW + 1)'(term_mag_re >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_valid_q <= 1'b0;
      amp_q       <= '0;
      norm_q      <= '0;
    end else begin
      amp_valid_q <= t3_term_q;
      if (t3_term_q) begin
        amp_q <= (term_amp < AmpFloor) ? AmpFloor : term_amp;
      end
      norm_q <= t4_eos_q ? '0 : norm_total;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      t4_size_q <= FFT_1K;
      t4_eos_q <= 1'b0;
      t4_kind_q <= KIND_FIRST;
      t4_adjacent_q <= 1'b0;
      t4_seq_q <= '0;
      t4_flip_q <= 1'b0;
    end else begin
      sum_re_q <= base_re + (t3_term_q ? SumW'(term_re) : '0);
      sum_im_q <= base_im + (t3_term_q ? SumW'(term_im) : '0);
      t4_eos_q <= t3_eos_q;
      if (t3_eos_q) begin
        t4_size_q <= t3_size_q;
        t4_kind_q <= t3_kind_q;
        t4_adjacent_q <= t3_adjacent_q;
        t4_seq_q <= t3_seq_q;
        t4_flip_q <= t3_flip_q;
      end
    end
  end

  // ===========================================================================
  // Group coherence
  // ===========================================================================
  // The terms of each band of 2^GroupLog2 carriers are summed apart, and the
  // amplitudes of these group sums are added up. A sampling drift turns the
  // carriers of a band by a small fraction of the turn across the whole
  // band, so the total stays close to the norm whatever the drift.
  logic                     group_open_q;
  logic        [GroupW-1:0] group_q;
  logic signed [  SumW-1:0] group_re_q;
  logic signed [  SumW-1:0] group_im_q;
  logic                     group_close;
  logic                     group_done;
  logic        [  SumW-1:0] group_mag_re;
  logic        [  SumW-1:0] group_mag_im;
  logic        [  SumW-1:0] group_amp;
  logic                     group_amp_valid_q;
  logic        [  SumW-1:0] group_amp_q;
  logic        [  SumW-1:0] coh_q;
  logic                     coh_last_q;
  logic        [  SumW-1:0] coh_total;

  // The eos of a symbol closes its last group, and a term taken in that
  // clock already belongs to the next symbol and opens a group of its own.
  assign group_close = t3_term_q && group_open_q && (t3_group_q != group_q) && !t4_eos_q;
  assign group_done = group_close || (t4_eos_q && group_open_q);

  assign group_mag_re = group_re_q[SumW-1] ? unsigned'(-group_re_q) : unsigned'(group_re_q);
  assign group_mag_im = group_im_q[SumW-1] ? unsigned'(-group_im_q) : unsigned'(group_im_q);
  assign group_amp = (group_mag_re >= group_mag_im) ? group_mag_re + (group_mag_im >> 1) :
      group_mag_im + (group_mag_re >> 1);
  assign coh_total = coh_q + (group_amp_valid_q ? group_amp_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_open_q      <= 1'b0;
      group_q           <= '0;
      group_re_q        <= '0;
      group_im_q        <= '0;
      group_amp_valid_q <= 1'b0;
      group_amp_q       <= '0;
      coh_q             <= '0;
      coh_last_q        <= 1'b0;
    end else begin
      if (group_close || t4_eos_q) begin
        group_open_q <= t3_term_q;
        group_re_q   <= t3_term_q ? SumW'(term_re) : '0;
        group_im_q   <= t3_term_q ? SumW'(term_im) : '0;
      end else if (t3_term_q) begin
        group_open_q <= 1'b1;
        group_re_q   <= group_re_q + SumW'(term_re);
        group_im_q   <= group_im_q + SumW'(term_im);
      end
      if (t3_term_q) begin
        group_q <= t3_group_q;
      end
      group_amp_valid_q <= group_done;
      if (group_done) begin
        group_amp_q <= group_amp;
      end
      coh_last_q <= t4_eos_q;
      coh_q      <= coh_last_q ? '0 : coh_total;
    end
  end

  // ===========================================================================
  // Group steps
  // ===========================================================================
  // Each group sum is scaled to a short vector, and the product of a group
  // with the conjugate of the group below it is added to the step sum. The
  // angle of that sum is the turn over 512 carriers, which a drift within the
  // clamp of the timing loop keeps well below half a turn. Groups with no CP
  // between them give no step, because their distance is not 512 carriers.
  localparam int NormW = 10;
  localparam int StepW = 2 * NormW + 1;
  localparam int ShiftW = $clog2(SumW);
  logic        [  SumW-1:0] group_spread;
  logic        [ShiftW-1:0] group_shift;
  logic                     norm_valid_q;
  logic                     norm_last_q;
  logic        [GroupW-1:0] norm_group_q;
  logic signed [ NormW-1:0] norm_re_q;
  logic signed [ NormW-1:0] norm_im_q;
  logic                     below_valid_q;
  logic        [GroupW-1:0] below_group_q;
  logic signed [ NormW-1:0] below_re_q;
  logic signed [ NormW-1:0] below_im_q;
  logic                     prod_valid_q;
  logic                     prod_last_q;
  logic signed [ StepW-1:0] prod_re_q;
  logic signed [ StepW-1:0] prod_im_q;
  logic signed [  SumW-1:0] step_re_q;
  logic signed [  SumW-1:0] step_im_q;
  logic signed [  SumW-1:0] step_re_total;
  logic signed [  SumW-1:0] step_im_total;
  logic signed [  SumW-1:0] rec_step_re_q;
  logic signed [  SumW-1:0] rec_step_im_q;
  logic                     step_pair;

  assign group_spread = group_mag_re | group_mag_im;
  always_comb begin
    group_shift = '0;
    for (int b = NormW - 1; b < SumW; b++) begin
      if (group_spread[b]) begin
        group_shift = ShiftW'(b - NormW + 2);
      end
    end
  end

  // scale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
      norm_last_q  <= 1'b0;
      norm_group_q <= '0;
      norm_re_q    <= '0;
      norm_im_q    <= '0;
    end else begin
      norm_valid_q <= group_done;
      norm_last_q  <= t4_eos_q;
      if (group_done) begin
        norm_group_q <= group_q;
        norm_re_q    <= NormW'(group_re_q >>> group_shift);
        norm_im_q    <= NormW'(group_im_q >>> group_shift);
      end
    end
  end

  // product with the group below
  assign step_pair = norm_valid_q && below_valid_q && (norm_group_q == below_group_q + 1'b1);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_valid_q <= 1'b0;
      below_group_q <= '0;
      below_re_q    <= '0;
      below_im_q    <= '0;
      prod_valid_q  <= 1'b0;
      prod_last_q   <= 1'b0;
      prod_re_q     <= '0;
      prod_im_q     <= '0;
    end else begin
      if (norm_last_q) begin
        below_valid_q <= 1'b0;
      end else if (norm_valid_q) begin
        below_valid_q <= 1'b1;
      end
      if (norm_valid_q) begin
        below_group_q <= norm_group_q;
        below_re_q    <= norm_re_q;
        below_im_q    <= norm_im_q;
      end
      prod_valid_q <= step_pair;
      prod_last_q  <= norm_last_q;
      if (step_pair) begin
        prod_re_q <= StepW'(norm_re_q * below_re_q) + StepW'(norm_im_q * below_im_q);
        prod_im_q <= StepW'(norm_im_q * below_re_q) - StepW'(norm_re_q * below_im_q);
      end
    end
  end

  // step sum
  assign step_re_total = step_re_q + (prod_valid_q ? SumW'(prod_re_q) : '0);
  assign step_im_total = step_im_q + (prod_valid_q ? SumW'(prod_im_q) : '0);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_re_q     <= '0;
      step_im_q     <= '0;
      rec_step_re_q <= '0;
      rec_step_im_q <= '0;
    end else begin
      step_re_q <= prod_last_q ? '0 : step_re_total;
      step_im_q <= prod_last_q ? '0 : step_im_total;
      if (prod_last_q) begin
        rec_step_re_q <= step_re_total;
        rec_step_im_q <= step_im_total;
      end
    end
  end

  // ===========================================================================
  // Symbol record
  // ===========================================================================
  logic                    rec_valid_q;
  zb_cpe_kind_e            rec_kind_q;
  logic                    rec_adjacent_q;
  logic         [SeqW-1:0] rec_seq_q;
  logic signed  [SumW-1:0] rec_re_q;
  logic signed  [SumW-1:0] rec_im_q;
  logic         [SumW-1:0] rec_norm_q;
  zb_fft_size_e            rec_size_q;
  logic         [SumW-1:0] rec_coh_q;

  // the group total is complete one clock after the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_coh_q <= '0;
    end else if (coh_last_q) begin
      rec_coh_q <= coh_total;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_kind_q  <= KIND_FIRST;
      rec_adjacent_q <= 1'b0;
      rec_seq_q   <= '0;
      rec_re_q    <= '0;
      rec_im_q    <= '0;
      rec_norm_q  <= '0;
      rec_size_q  <= FFT_1K;
    end else begin
      rec_valid_q <= t4_eos_q;
      if (t4_eos_q) begin
        rec_kind_q <= t4_kind_q;
        rec_adjacent_q <= t4_adjacent_q;
        rec_seq_q  <= t4_seq_q;
        rec_re_q   <= t4_flip_q ? -sum_re_q : sum_re_q;
        rec_im_q    <= t4_flip_q ? -sum_im_q : sum_im_q;
        rec_norm_q  <= norm_total;
        rec_size_q  <= t4_size_q;
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_kind_o  = rec_kind_q;
  assign rec_adjacent_o = rec_adjacent_q;
  assign rec_seq_o   = rec_seq_q;
  assign rec_re_o    = rec_re_q;
  assign rec_im_o    = rec_im_q;
  assign rec_step_re_o = rec_step_re_q;
  assign rec_step_im_o = rec_step_im_q;
  assign rec_norm_o  = rec_norm_q;
  assign rec_coh_o   = rec_coh_q;
  assign rec_size_o  = rec_size_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_HOLD(fd_hold, fd_valid_i, fd_ready_i, fd_i)
  `ZB_ASSERT(tag_aligned, tag_valid_i == t1_valid_q)
  `ZB_ASSERT_NEVER(cp_store_port0, store_rd[0] && store_wr[0])
  `ZB_ASSERT_NEVER(cp_store_port1, store_rd[1] && store_wr[1])
  `ZB_ASSERT_NEVER(group_order, t3_term_q && group_open_q && !t4_eos_q && (t3_group_q < group_q))
  `ZB_ASSERT_KNOWN(rec_valid_known, rec_valid_o)

endmodule
