// =============================================================================
// zb_ce_diff_sum.sv : differential phase sum against the previous slot
// =============================================================================

module zb_ce_diff_sum
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // writer
    input  logic                              sym_begin_i,
    // verilator lint_off UNUSEDSIGNAL
    input  zb_ce_item_t                       head_i,
    // verilator lint_on UNUSEDSIGNAL
    input  zb_ce_cell_t                       head_cell_i,
    input  logic                              head_pilot_i,
    input  logic                              carrier_go_i,
    input  logic                              write_word_i,
    input  logic                              complete_i,
    input  logic             [     WordW-1:0] wr_word_i,
    input  logic                              wr_gnt_i,
    input  zb_ce_entry_idx_t                  wr_count_i,
    output logic                              diff_busy_o,
    output logic                              pair_hold_o,
    // previous slot reads
    output logic                              diff_req_o,
    output zb_ce_slot_t                       diff_slot_o,
    output logic             [     WordW-1:0] diff_word_o,
    input  logic                              diff_gnt_i,
    input  logic                              diff_rvalid_i,
    input  logic             [StoreWordW-1:0] rdata_i,
    // differential sums
    output logic                              diff_valid_o,
    output zb_diff_t                          diff_o
);

  `include "zb_assert.svh"

  localparam int ModW = 9;
  localparam int ProdW = 2 * CsW;
  localparam int AccW = 40;
  localparam int DiffShift = 4;
  localparam int BandW = WordW - 8;
  localparam int BandSumW = ProdW + 9;

  // ===========================================================================
  // Previous symbol
  // ===========================================================================
  logic prev_exists_q;
  // verilator lint_off UNUSEDSIGNAL
  zb_sym_desc_t prev_desc_q;
  // verilator lint_on UNUSEDSIGNAL
  zb_ce_entry_idx_t prev_index_q;
  zb_ce_entry_idx_t prev_age;
  logic diff_wanted;
  logic diff_usable;
  logic pair_hold;
  logic diff_busy;

  assign prev_age = wr_count_i - prev_index_q;

  // Every symbol chained to the previous one by seq gets a sum, except a data
  // symbol after a data symbol of the same bank, which has continual pilots.
  // The previous slot must not be the one being written.
  assign diff_wanted = prev_exists_q && (prev_desc_q.seq == head_i.desc.seq - 1'b1) &&
      !((head_i.desc.slot == SLOT_DATA) && (prev_desc_q.slot == SLOT_DATA) &&
        (prev_desc_q.bank == head_i.desc.bank));
  assign diff_usable = (prev_age < EntryW'(Slots)) &&
      (prev_desc_q.fft_size == head_i.desc.fft_size) && (prev_desc_q.ext == head_i.desc.ext);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_exists_q <= 1'b0;
      prev_desc_q   <= '0;
      prev_index_q  <= '0;
    end else if (sym_begin_i) begin
      prev_exists_q <= 1'b1;
      prev_desc_q   <= head_i.desc;
      prev_index_q  <= wr_count_i;
    end
  end

  // ===========================================================================
  // Previous-symbol pilot grid
  // ===========================================================================
  logic [ModW-1:0] prev_mod_q;
  logic [ModW-1:0] prev_period_q;
  logic [ModW-1:0] prev_offset_q;
  logic [CarW-1:0] last_car_q;
  logic diff_active_q;
  logic diff_emit_q;
  zb_ce_slot_t prev_slot_q;
  logic prev_pilot;
  logic shared;
  logic [ModW-1:0] prev_period;
  logic [ModW-1:0] prev_offset;
  logic [ModW-1:0] prev_dx;
  logic bits_differ;
  logic prev_p2;
  logic cur_p2;
  logic mean;
  logic defer;
  logic substitute;
  logic counted;
  zb_ce_cell_t low_op_q;
  zb_ce_cell_t head_op;
  logic low_shared_q;
  logic low_mean_q;

  always_comb begin
    prev_dx = ModW'(dx_value(prev_desc_q.dx));
    case (prev_desc_q.slot)
      SLOT_P2: begin
        prev_period = ModW'(3);
        prev_offset = '0;
      end
      SLOT_FC: begin
        prev_period = prev_dx;
        prev_offset = '0;
      end
      default: begin
        prev_period = prev_dx << dy_mask_log2(prev_desc_q.dy);
        prev_offset = prev_dx * ModW'(prev_desc_q.sym_idx[3:0] & dy_mask(prev_desc_q.dy));
      end
    endcase
  end

  function automatic logic [2:0] dy_mask_log2(zb_dy_e dy);
    case (dy)
      DY_2:    return 3'd1;
      DY_4:    return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  assign prev_pilot = (prev_mod_q == prev_offset_q) || (head_i.car == '0) ||
      (head_i.car == last_car_q);
  assign shared = diff_active_q && head_pilot_i && prev_pilot &&
      (!bits_differ || prev_p2 || cur_p2);
  assign mean = shared && bits_differ && prev_p2;
  assign defer = shared && bits_differ && cur_p2 && (head_i.car != last_car_q);
  assign substitute = shared && bits_differ && cur_p2 && (head_i.car == last_car_q);
  assign counted = shared && !defer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_mod_q    <= '0;
      prev_period_q <= ModW'(3);
      prev_offset_q <= '0;
      last_car_q    <= '0;
      diff_active_q <= 1'b0;
      diff_emit_q   <= 1'b0;
      prev_slot_q   <= '0;
      low_op_q      <= '0;
      low_shared_q  <= 1'b0;
      low_mean_q    <= 1'b0;
    end else begin
      if (sym_begin_i) begin
        prev_mod_q    <= '0;
        prev_period_q <= prev_period;
        prev_offset_q <= prev_offset;
        last_car_q    <= CarW'(fft_carriers(head_i.desc.fft_size, head_i.desc.ext) - 1'b1);
        diff_active_q <= diff_wanted && diff_usable;
        diff_emit_q   <= diff_wanted;
        prev_slot_q   <= prev_index_q[1:0];
      end else if (carrier_go_i) begin
        prev_mod_q <= (prev_mod_q == prev_period_q - 1'b1) ? '0 : prev_mod_q + 1'b1;
        if (!head_i.car[0]) begin
          low_op_q     <= head_op;
          low_shared_q <= counted;
          low_mean_q   <= mean;
        end
      end
    end
  end

  // ===========================================================================
  // Second-group sign of the previous symbol
  // ===========================================================================
  // In MISO a pilot whose second-group sign differs between the symbols is
  // left out, unless the previous symbol is a P2 symbol, which gives the
  // mean of its neighbours instead. The previous symbol's sign follows its
  // own grid, except at the edge carriers, whose classifier bits are kept.
  if (BuildLarge) begin : g_miso
    logic [ModW-1:0] grid_mod_q;
    logic [ModW-1:0] grid_period_q;
    logic grid_odd_q;
    logic miso_q;
    logic prev_p2_q;
    logic cur_p2_q;
    logic prev_first_q;
    logic prev_last_q;
    logic cur_first_q;
    logic cur_last_q;
    logic prev_bit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grid_mod_q    <= '0;
        grid_period_q <= ModW'(3);
        grid_odd_q    <= 1'b0;
        miso_q        <= 1'b0;
        prev_p2_q     <= 1'b0;
        cur_p2_q      <= 1'b0;
        prev_first_q  <= 1'b0;
        prev_last_q   <= 1'b0;
        cur_first_q   <= 1'b0;
        cur_last_q    <= 1'b0;
      end else begin
        if (sym_begin_i) begin
          grid_mod_q    <= '0;
          grid_period_q <= (prev_desc_q.slot == SLOT_P2) ? ModW'(3) : prev_dx;
          grid_odd_q    <= 1'b0;
          miso_q        <= head_i.desc.miso;
          prev_p2_q     <= prev_desc_q.slot == SLOT_P2;
          cur_p2_q      <= (head_i.desc.slot == SLOT_P2) && (prev_desc_q.slot != SLOT_P2);
          prev_first_q  <= cur_first_q;
          prev_last_q   <= cur_last_q;
        end else if (carrier_go_i) begin
          if (grid_mod_q == grid_period_q - 1'b1) begin
            grid_mod_q <= '0;
            grid_odd_q <= !grid_odd_q;
          end else begin
            grid_mod_q <= grid_mod_q + 1'b1;
          end
          if (head_i.car == '0) begin
            cur_first_q <= head_i.miso_bit;
          end
          if (head_i.eos) begin
            cur_last_q <= head_i.miso_bit;
          end
        end
      end
    end

    always_comb begin
      if (head_i.car == '0) begin
        prev_bit = prev_first_q;
      end else if (head_i.car == last_car_q) begin
        prev_bit = prev_last_q;
      end else begin
        prev_bit = grid_odd_q;
      end
    end

    assign bits_differ = miso_q && (head_i.miso_bit != prev_bit);
    assign prev_p2 = prev_p2_q;
    assign cur_p2 = cur_p2_q;
  end else begin : g_siso
    assign bits_differ = 1'b0;
    assign prev_p2 = 1'b0;
    assign cur_p2 = 1'b0;
  end

  // ===========================================================================
  // Differential sum
  // ===========================================================================
  logic rd_pend_q;
  logic [WordW-1:0] rd_word_q;
  zb_ce_cell_t cur_low_q;
  zb_ce_cell_t cur_high_q;
  logic use_low_q;
  logic use_high_q;
  logic pair_first_q;
  logic pair_second_q;
  logic pair_gap_q;
  logic [WordW-1:0] pair_word_q;
  logic pair_high_q;
  logic read_valid_q;
  logic [StoreWordW-1:0] read_data_q;
  zb_ce_cell_t read_low_q;
  zb_ce_cell_t read_high_q;
  logic read_use_low_q;
  logic read_use_high_q;
  logic read_first_q;
  logic read_second_q;
  logic read_high_q_sel;
  zb_ce_cell_t neighbour_q;
  logic prod_valid_q;
  logic signed [ProdW:0] prod_re_q;
  logic signed [ProdW:0] prod_im_q;
  logic signed [AccW-1:0] acc_re_q;
  logic signed [AccW-1:0] acc_im_q;
  logic signed [ProdW:0] prod_term_re_q;
  logic signed [ProdW:0] prod_term_im_q;
  logic prod_used_q;
  logic amp_valid_q;
  logic [ProdW+1:0] amp_q;
  logic [AccW-1:0] acc_norm_q;
  logic [BandW-1:0] cur_band_q;
  logic [BandW-1:0] read_band_q;
  logic [BandW-1:0] term_band_q;
  logic [BandW-1:0] sum_band_q;
  logic sum_used_q;
  logic drained;
  logic sym_done_q;
  logic emit;
  logic issue;
  zb_ce_cell_t prev_low;
  zb_ce_cell_t prev_high;
  zb_ce_cell_t prev_neighbour;
  zb_ce_cell_t prev_mean;
  zb_ce_cell_t read_op;
  zb_ce_cell_t ref_op;
  logic read_used;
  logic signed [ProdW:0] term_re;
  logic signed [ProdW:0] term_im;
  logic word_shared;
  logic high_shared;
  zb_ce_cell_t op_low;
  zb_ce_cell_t op_high;
  logic defer_pending_q;
  zb_ce_cell_t defer_below_q;
  logic [WordW-1:0] defer_word_q;
  logic defer_high_q;
  zb_ce_cell_t p2_last_q;
  zb_ce_cell_t recombined;
  logic fire;
  logic high_mean;
  logic word_mean;
  logic mean_high;
  logic mean_last;
  logic [WordW-1:0] below_word;
  logic [WordW-1:0] above_word;

  assign high_shared = head_i.car[0] && counted;
  assign word_shared = head_i.car[0] ? (low_shared_q || high_shared) : counted;
  assign high_mean = head_i.car[0] && mean;
  assign word_mean = head_i.car[0] ? (low_mean_q || high_mean) : mean;
  assign issue = write_word_i && wr_gnt_i && (word_shared || fire);

  // Neighbours of the mean pilot k, at k-3 and k+3 in the other half. The
  // last carrier takes k-3 twice, which gives that value exactly.
  assign mean_high = high_mean;
  assign mean_last = (wr_word_i == WordW'(last_car_q >> 1)) && (mean_high == last_car_q[0]);
  assign below_word = mean_high ? wr_word_i - WordW'(1) : wr_word_i - WordW'(2);
  assign above_word = mean_last ? below_word :
      (mean_high ? wr_word_i + WordW'(2) : wr_word_i + WordW'(1));

  assign diff_req_o = rd_pend_q;
  assign diff_slot_o = prev_slot_q;
  assign diff_word_o = rd_word_q;
  assign prev_low = read_data_q[CellBits-1:0];
  assign prev_high = read_data_q[StoreWordW-1:CellBits];
  assign prev_neighbour = read_high_q_sel ? prev_high : prev_low;

  function automatic logic signed [CsW-1:0] half_sum(input logic signed [CsW-1:0] a,
                                                     input logic signed [CsW-1:0] b);
    // verilator lint_off UNUSEDSIGNAL
    logic signed [CsW:0] total;
    // verilator lint_on UNUSEDSIGNAL
    total = (CsW + 1)'(a) + (CsW + 1)'(b) + (CsW + 1)'(1);
    return total[CsW:1];
  endfunction

  // Pilots of a P2 symbol after a data symbol
  // A pilot k with a different sign waits for the P2 pilot at k+3, which is
  // always an odd carrier whose word holds no other shared pilot. The last
  // carrier takes its neighbour below at once.
  assign recombined.re = half_sum(defer_below_q.re, head_cell_i.re);
  assign recombined.im = half_sum(defer_below_q.im, head_cell_i.im);
  assign fire = write_word_i && wr_gnt_i && defer_pending_q && (head_i.car_class == CAR_P2);
  assign head_op = substitute ? p2_last_q : head_cell_i;
  assign op_low = head_i.car[0] ? low_op_q : head_op;
  assign op_high = head_i.car[0] ? head_op : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_pending_q <= 1'b0;
      defer_below_q   <= '0;
      defer_word_q    <= '0;
      defer_high_q    <= 1'b0;
      p2_last_q       <= '0;
    end else begin
      if (sym_begin_i) begin
        defer_pending_q <= 1'b0;
      end else if (carrier_go_i) begin
        if (defer) begin
          defer_pending_q <= 1'b1;
          defer_below_q   <= p2_last_q;
          defer_word_q    <= WordW'(head_i.car >> 1);
          defer_high_q    <= head_i.car[0];
        end else if (fire) begin
          defer_pending_q <= 1'b0;
        end
        if (head_i.car_class == CAR_P2) begin
          p2_last_q <= head_cell_i;
        end
      end
    end
  end

  assign prev_mean.re = half_sum(neighbour_q.re, prev_neighbour.re);
  assign prev_mean.im = half_sum(neighbour_q.im, prev_neighbour.im);
  // Shared pilots lie at least three carriers apart, so a word holds at
  // most one, and one set of products serves both halves of the word.
  assign read_used = read_use_low_q || read_use_high_q;
  assign read_op = read_use_high_q ? read_high_q : read_low_q;
  assign ref_op = read_second_q ? prev_mean : (read_use_high_q ? prev_high : prev_low);

  function automatic logic signed [ProdW:0] dot_term(input zb_ce_cell_t a, input zb_ce_cell_t b);
    return (ProdW + 1)'(a.re) * (ProdW + 1)'(b.re) + (ProdW + 1)'(a.im) * (ProdW + 1)'(b.im);
  endfunction

  function automatic logic signed [ProdW:0] cross_term(input zb_ce_cell_t a, input zb_ce_cell_t b);
    return (ProdW + 1)'(a.im) * (ProdW + 1)'(b.re) - (ProdW + 1)'(a.re) * (ProdW + 1)'(b.im);
  endfunction

  // amplitude of one carrier's term for the norm, max + min / 2
  function automatic logic [ProdW:0] amplitude(input logic signed [ProdW:0] re,
                                               input logic signed [ProdW:0] im);
    logic [ProdW:0] mag_re;
    logic [ProdW:0] mag_im;
    mag_re = re[ProdW] ? -re : re;
    mag_im = im[ProdW] ? -im : im;
    if (mag_re >= mag_im) begin
      return mag_re + (mag_im >> 1);
    end
    return mag_im + (mag_re >> 1);
  endfunction

  // A shared carrier counts at least NormFloor, the product of two stored
  // values of about 6 LSB, so that a sum of noise terms rounded to a few
  // LSB never reads as coherent in pilot tracking.
  localparam logic [ProdW:0] NormFloor = 32;

  function automatic logic [ProdW:0] carrier_norm(input logic used, input logic signed [ProdW:0] re,
                                                  input logic signed [ProdW:0] im);
    logic [ProdW:0] amp;
    amp = amplitude(re, im);
    if (!used) begin
      return '0;
    end
    return (amp < NormFloor) ? NormFloor : amp;
  endfunction

  assign term_re = read_used ? dot_term(read_op, ref_op) : '0;
  assign term_im = read_used ? cross_term(read_op, ref_op) : '0;

  // The second read of a pair goes out two clocks after the first, in the
  // next read turn, so the writer keeps off the store until it is granted.
  assign pair_hold = pair_first_q || (rd_pend_q && pair_second_q);
  assign diff_busy = rd_pend_q || pair_gap_q || diff_rvalid_i || read_valid_q || prod_valid_q ||
      amp_valid_q || sym_done_q;
  assign drained = sym_done_q && !rd_pend_q && !pair_gap_q && !diff_rvalid_i && !read_valid_q &&
      !prod_valid_q && !amp_valid_q;

  // The macro clock-to-output leaves no room for the products, so the read
  // word is registered first. The operands ride along because the next
  // shared word can replace them before the products are formed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_data_q     <= '0;
      read_low_q      <= '0;
      read_high_q     <= '0;
      read_use_low_q  <= 1'b0;
      read_use_high_q <= 1'b0;
      read_first_q    <= 1'b0;
      read_second_q   <= 1'b0;
      read_high_q_sel <= 1'b0;
      read_band_q     <= '0;
      neighbour_q     <= '0;
    end else begin
      read_valid_q <= diff_rvalid_i;
      if (diff_rvalid_i) begin
        read_data_q     <= rdata_i;
        read_low_q      <= cur_low_q;
        read_high_q     <= cur_high_q;
        read_use_low_q  <= use_low_q;
        read_use_high_q <= use_high_q;
        read_first_q    <= pair_first_q;
        read_second_q   <= pair_second_q;
        read_high_q_sel <= pair_high_q;
        read_band_q     <= cur_band_q;
      end
      if (read_valid_q && read_first_q) begin
        neighbour_q <= prev_neighbour;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q       <= 1'b0;
      rd_word_q       <= '0;
      cur_low_q       <= '0;
      cur_high_q      <= '0;
      use_low_q       <= 1'b0;
      use_high_q      <= 1'b0;
      pair_first_q    <= 1'b0;
      pair_second_q   <= 1'b0;
      pair_gap_q      <= 1'b0;
      pair_word_q     <= '0;
      pair_high_q     <= 1'b0;
      cur_band_q      <= '0;
      term_band_q     <= '0;
      sum_band_q      <= '0;
      sum_used_q      <= 1'b0;
      prod_valid_q    <= 1'b0;
      prod_re_q       <= '0;
      prod_im_q       <= '0;
      prod_term_re_q  <= '0;
      prod_term_im_q  <= '0;
      prod_used_q     <= 1'b0;
      amp_valid_q     <= 1'b0;
      amp_q           <= '0;
      acc_re_q        <= '0;
      acc_im_q        <= '0;
      acc_norm_q      <= '0;
      sym_done_q      <= 1'b0;
    end else begin
      // read requests
      if (issue && fire) begin
        rd_pend_q     <= 1'b1;
        rd_word_q     <= defer_word_q;
        cur_low_q     <= recombined;
        cur_high_q    <= recombined;
        use_low_q     <= !defer_high_q;
        use_high_q    <= defer_high_q;
        pair_first_q  <= 1'b0;
        pair_second_q <= 1'b0;
        cur_band_q    <= defer_word_q[WordW-1:8];
      end else if (issue) begin
        rd_pend_q     <= 1'b1;
        rd_word_q     <= word_mean ? below_word : wr_word_i;
        cur_low_q     <= op_low;
        cur_high_q    <= op_high;
        use_low_q     <= head_i.car[0] ? low_shared_q : counted;
        use_high_q    <= high_shared;
        pair_first_q  <= word_mean;
        pair_second_q <= 1'b0;
        pair_word_q   <= above_word;
        pair_high_q   <= !mean_high;
        cur_band_q    <= wr_word_i[WordW-1:8];
      end else if (pair_gap_q) begin
        rd_pend_q     <= 1'b1;
        rd_word_q     <= pair_word_q;
        pair_first_q  <= 1'b0;
        pair_second_q <= 1'b1;
      end else if (diff_gnt_i) begin
        rd_pend_q <= 1'b0;
      end
      pair_gap_q   <= diff_gnt_i && pair_first_q;

      // products, their amplitude, then the sums
      prod_valid_q <= read_valid_q && !read_first_q;
      if (read_valid_q) begin
        prod_used_q    <= read_used;
        prod_term_re_q <= term_re;
        prod_term_im_q <= term_im;
        term_band_q    <= read_band_q;
      end
      amp_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        prod_re_q <= prod_term_re_q;
        prod_im_q <= prod_term_im_q;
        amp_q <= (ProdW + 2)'(carrier_norm(prod_used_q, prod_term_re_q, prod_term_im_q));
        sum_band_q <= term_band_q;
        sum_used_q <= prod_used_q;
      end

      if (sym_begin_i) begin
        acc_re_q   <= '0;
        acc_im_q   <= '0;
        acc_norm_q <= '0;
      end else if (amp_valid_q) begin
        acc_re_q   <= acc_re_q + AccW'(prod_re_q);
        acc_im_q   <= acc_im_q + AccW'(prod_im_q);
        acc_norm_q <= acc_norm_q + AccW'(amp_q);
      end

      if (complete_i && diff_emit_q) begin
        sym_done_q <= 1'b1;
      end else if (emit) begin
        sym_done_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Band sums
  // ===========================================================================
  // A sampling drift turns the terms across the band, so the sum is also
  // formed in bands of 512 carriers, whose amplitudes add up to the total
  // that pilot tracking judges against the norm.
  logic band_open_q;
  logic [BandW-1:0] band_index_q;
  logic signed [BandSumW-1:0] band_re_q;
  logic signed [BandSumW-1:0] band_im_q;
  logic close_valid_q;
  logic signed [BandSumW-1:0] close_re_q;
  logic signed [BandSumW-1:0] close_im_q;
  logic [AccW-1:0] acc_total_q;
  logic band_term;
  logic band_next;
  logic final_close;

  assign band_term = amp_valid_q && sum_used_q;
  assign band_next = band_term && band_open_q && (sum_band_q != band_index_q);
  assign final_close = drained && band_open_q;
  assign emit = drained && !band_open_q && !close_valid_q;

  function automatic logic [BandSumW:0] band_amplitude(input logic signed [BandSumW-1:0] re,
                                                       input logic signed [BandSumW-1:0] im);
    logic [BandSumW-1:0] mag_re;
    logic [BandSumW-1:0] mag_im;
    mag_re = re[BandSumW-1] ? -re : re;
    mag_im = im[BandSumW-1] ? -im : im;
    if (mag_re >= mag_im) begin
      return (BandSumW + 1)'(mag_re) + (BandSumW + 1)'(mag_im >> 1);
    end
    return (BandSumW + 1)'(mag_im) + (BandSumW + 1)'(mag_re >> 1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_open_q   <= 1'b0;
      band_index_q  <= '0;
      band_re_q     <= '0;
      band_im_q     <= '0;
      close_valid_q <= 1'b0;
      close_re_q    <= '0;
      close_im_q    <= '0;
      acc_total_q   <= '0;
    end else begin
      close_valid_q <= band_next || final_close;
      if (band_next || final_close) begin
        close_re_q <= band_re_q;
        close_im_q <= band_im_q;
      end

      if (sym_begin_i) begin
        band_open_q <= 1'b0;
      end else if (band_term) begin
        band_open_q  <= 1'b1;
        band_index_q <= sum_band_q;
        if (band_open_q && !band_next) begin
          band_re_q <= band_re_q + BandSumW'(prod_re_q);
          band_im_q <= band_im_q + BandSumW'(prod_im_q);
        end else begin
          band_re_q <= BandSumW'(prod_re_q);
          band_im_q <= BandSumW'(prod_im_q);
        end
      end else if (final_close) begin
        band_open_q <= 1'b0;
      end

      if (sym_begin_i) begin
        acc_total_q <= '0;
      end else if (close_valid_q) begin
        acc_total_q <= acc_total_q + AccW'(band_amplitude(close_re_q, close_im_q));
      end
    end
  end

  localparam logic signed [AccW-1:0] SumMax = AccW'((64'sd1 <<< (PowW - 1)) - 1);
  localparam logic signed [AccW-1:0] SumMin = -SumMax - 1'b1;

  function automatic logic signed [PowW-1:0] scale_sum(input logic signed [AccW-1:0] sum);
    logic signed [AccW-1:0] shifted;
    shifted = (sum + AccW'(1 << (DiffShift - 1))) >>> DiffShift;
    if (shifted > SumMax) begin
      return PowW'(SumMax);
    end else if (shifted < SumMin) begin
      return PowW'(SumMin);
    end
    return shifted[PowW-1:0];
  endfunction

  localparam logic [AccW-1:0] NormMax = AccW'((64'd1 << PowW) - 1);

  function automatic logic [PowW-1:0] scale_norm(input logic [AccW-1:0] sum);
    logic [AccW-1:0] shifted;
    shifted = (sum + AccW'(1 << (DiffShift - 1))) >> DiffShift;
    if (shifted > NormMax) begin
      return '1;
    end
    return shifted[PowW-1:0];
  endfunction

  logic [SeqW-1:0] sym_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_seq_q    <= '0;
      diff_valid_o <= 1'b0;
      diff_o       <= '0;
    end else begin
      if (sym_begin_i) begin
        sym_seq_q <= head_i.desc.seq;
      end
      diff_valid_o <= emit;
      if (emit) begin
        diff_o.re   <= scale_sum(acc_re_q);
        diff_o.im   <= scale_sum(acc_im_q);
        diff_o.norm <= scale_norm(acc_norm_q);
        diff_o.total <= scale_norm(acc_total_q);
        diff_o.seq  <= sym_seq_q;
      end
    end
  end

  assign diff_busy_o = diff_busy;
  assign pair_hold_o = pair_hold;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(wr_diff_read_once, rd_pend_q |-> diff_gnt_i)
  `ZB_ASSERT(wr_mean_alone, issue && word_mean |-> !(low_shared_q && high_shared))
  `ZB_ASSERT(wr_pair_in_order, pair_gap_q |-> !issue)
  `ZB_ASSERT(wr_fire_alone, fire |-> !word_shared)
  `ZB_ASSERT_NEVER(wr_word_one_pilot, read_valid_q && read_use_low_q && read_use_high_q)
  `ZB_ASSERT(wr_fire_odd, carrier_go_i && defer_pending_q && (head_i.car_class == CAR_P2) |-> fire)
  `ZB_ASSERT_KNOWN(wr_diff_valid_known, diff_valid_o)
  `ZB_ASSERT(wr_band_order, band_term && band_open_q |-> sum_band_q >= band_index_q)
  `ZB_ASSERT_NEVER(wr_band_at_begin, sym_begin_i && (band_open_q || close_valid_q))

endmodule
