// =============================================================================
// zb_ce_freq_interp.sv : carrier walk and programmable-tap interpolation
// =============================================================================

module zb_ce_freq_interp
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    // verilator lint_off UNUSEDSIGNAL
    input  zb_ce_sym_t                   sym_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         done_o,
    // stored store read port
    output logic                         rd_req_o,
    output zb_ce_slot_t                  rd_slot_o,
    output logic        [     WordW-1:0] rd_word_o,
    input  logic                         rd_gnt_i,
    input  logic                         rd_valid_i,
    input  logic        [StoreWordW-1:0] rdata_i,
    output logic        [       WordW:0] rd_pos_o,
    // grid values from time interpolation
    input  logic                         grid_valid_i,
    output logic                         grid_ready_o,
    input  zb_ce_h_t                     grid_i,
    // cells to the output stage
    input  logic        [           4:0] out_level_i,
    output logic                         res_valid_o,
    output zb_ce_cell_t                  res_cell_o,
    output zb_ce_h_t                     res_h_o,
    output zb_ce_h_t                     res_h2_o,
    output logic        [      CarW-1:0] res_car_o,
    output logic                         res_first_o,
    output logic                         flush_o,
    // tap table
    output logic                         tap_rd_o,
    output logic        [ TapPhaseW-1:0] tap_phase_o,
    output logic        [           1:0] tap_step_o,
    input  logic        [          31:0] tap_even_i,
    input  logic        [          31:0] tap_odd_i
);

  `include "zb_assert.svh"

  localparam int Taps = FiTaps;
  localparam int FillCount = Taps / 2 + 1;
  localparam int OutDepth = 8;
  localparam int ModW = 9;

  // A MISO multiplier takes the sum of two taps, and the three products of
  // its last step need one more bit.
  localparam int TapW = HW + 1;
  localparam int SumW = HW + TapW + (BuildLarge ? 2 : 1);
  localparam int AccW = SumW + 3;

  typedef struct packed {
    logic signed [TapW-1:0] im;
    logic signed [TapW-1:0] re;
  } tap_op_t;

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } product_t;

  // multiplier operands with the sums that the three-product form needs
  typedef struct packed {
    tap_op_t              value;
    logic signed [TapW:0] sum;    // re + im
  } tap_pre_t;

  typedef struct packed {
    zb_ce_h_t           value;
    logic signed [HW:0] diff;   // im - re
    logic signed [HW:0] sum;    // re + im
  } value_pre_t;

  // grid values t_0 to t_8 around the carrier, t_j = T(c - 4 + j)
  typedef zb_ce_h_t [Taps:0] window_t;

  typedef struct packed {
    zb_ce_cell_t     stored;
    logic [CarW-1:0] car;
    logic            first;
    logic            odd;     // c is odd
  } info_t;

  logic tap_rd;
  logic [31:0] tap_even;
  logic [31:0] tap_odd;

  assign tap_even = tap_even_i;
  assign tap_odd  = tap_odd_i;

  // ===========================================================================
  // Walk state
  // ===========================================================================
  typedef enum logic [1:0] {
    WK_IDLE  = 2'd0,
    WK_FILL  = 2'd1,
    WK_WALK  = 2'd2,
    WK_FLUSH = 2'd3
  } walk_state_e;

  walk_state_e state_q;

  // ===========================================================================
  // Word buffer
  // ===========================================================================
  logic [WordW:0] rd_pos_q;
  logic [WordW-1:0] last_word;
  logic [1:0] word_count;
  logic word_inflight_q;
  logic word_valid;
  logic word_pop;
  logic [StoreWordW-1:0] word;
  logic walking;
  logic word_room;

  assign last_word = WordW'(sym_i.last_car >> 1);
  assign rd_req_o = walking && !word_inflight_q && (word_count < 2'd2) &&
      (rd_pos_q <= {1'b0, last_word});
  assign rd_slot_o = sym_i.slot;
  assign rd_word_o = rd_pos_q[WordW-1:0];
  assign rd_pos_o = rd_pos_q;

  zb_fifo #(
      .Width(StoreWordW),
      .Depth(2)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (rd_valid_i),
      .in_ready_o (word_room),
      .in_data_i  (rdata_i),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      .out_data_o (word),
      .count_o    (word_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pos_q        <= '0;
      word_inflight_q <= 1'b0;
    end else begin
      // Clear the position once the walk ends, so that the interlock never
      // sees a finished walk's position against the next symbol of the slot.
      if (start_i || (state_q == WK_FLUSH)) begin
        rd_pos_q <= '0;
      end else if (rd_gnt_i) begin
        rd_pos_q <= rd_pos_q + 1'b1;
      end
      word_inflight_q <= rd_gnt_i;
    end
  end

  // ===========================================================================
  // Carrier walk
  // ===========================================================================
  logic [CarW-1:0] car_q;
  logic [4:0] phase_q;
  logic [ModW-1:0] scat_q;
  logic [ModW-1:0] scat_period;
  logic [ModW-1:0] scat_offset;
  logic [GridW:0] fed_q;
  logic [2:0] fill_q;
  logic first_q;
  window_t window_q;
  zb_ce_cell_t stored;
  logic last_carrier;
  logic pilot;
  logic data_cell;
  logic shift;
  logic grid_pop;
  logic job_ready;
  logic go;
  logic job;
  logic [2:0] jobs_q;
  logic mac_busy;
  logic miso;
  logic odd_q;
  window_t alternate;

  assign miso = BuildLarge && sym_i.desc.miso;

  // In MISO the window is filled and clamped by alternating the two outer
  // grid values, so that every neighbouring pair still gives the clamped
  // sum and signed difference.
  always_comb begin
    for (int i = 0; i <= Taps; i++) begin
      alternate[i] = i[0] ? window_q[Taps] : grid_i;
    end
  end

  assign walking = (state_q == WK_FILL) || (state_q == WK_WALK);
  assign stored = car_q[0] ? word[StoreWordW-1:CellBits] : word[CellBits-1:0];
  assign last_carrier = (car_q == sym_i.last_car);
  assign scat_period = ModW'(dx_value(sym_i.desc.dx)) << dy_shift(sym_i.desc.dy);
  assign scat_offset = ModW'(dx_value(
      sym_i.desc.dx
  )) * ModW'(sym_i.desc.sym_idx[3:0] & sym_i.dy_mask);

  function automatic logic [2:0] dy_shift(input zb_dy_e dy);
    case (dy)
      DY_2:    return 3'd1;
      DY_4:    return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  always_comb begin
    if (sym_i.desc.slot == SLOT_DATA) begin
      pilot = (scat_q == scat_offset) || (car_q == '0) || last_carrier;
    end else begin
      pilot = (phase_q == '0) || last_carrier;
    end
  end

  assign data_cell = !pilot && (stored.re != CsFlag);
  assign shift = (phase_q == sym_i.spacing - 1'b1);
  assign grid_pop = shift && (fed_q <= {1'b0, sym_i.grid_last});
  assign job_ready = !mac_busy && ((32'(out_level_i) + 32'(jobs_q)) < OutDepth - 1);
  assign go = (state_q == WK_WALK) && word_valid && (!grid_pop || grid_valid_i) &&
      (!data_cell || job_ready);
  assign job = go && data_cell;
  assign word_pop = go && (car_q[0] || last_carrier);
  assign grid_ready_o = ((state_q == WK_FILL) && grid_valid_i) || (go && grid_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WK_IDLE;
      car_q    <= '0;
      phase_q  <= '0;
      scat_q   <= '0;
      fed_q    <= '0;
      fill_q   <= '0;
      first_q  <= 1'b0;
      odd_q    <= 1'b0;
      window_q <= '0;
    end else begin
      case (state_q)
        WK_IDLE: begin
          if (start_i) begin
            car_q   <= '0;
            phase_q <= '0;
            scat_q  <= '0;
            fed_q   <= '0;
            fill_q  <= '0;
            first_q <= 1'b1;
            odd_q   <= 1'b0;
            state_q <= WK_FILL;
          end
        end
        WK_FILL: begin
          if (grid_valid_i) begin
            if (fill_q == '0) begin
              window_q <= {(Taps + 1) {grid_i}};
            end else if (miso && (fill_q == 3'd1)) begin
              window_q <= alternate;
            end else begin
              window_q <= {grid_i, window_q[Taps:1]};
            end
            fed_q  <= fed_q + 1'b1;
            fill_q <= fill_q + 1'b1;
            if (32'(fill_q) == FillCount - 1) begin
              state_q <= WK_WALK;
            end
          end
        end
        WK_WALK: begin
          if (go) begin
            if (shift) begin
              if (grid_pop) begin
                window_q <= {grid_i, window_q[Taps:1]};
              end else if (miso) begin
                window_q <= {window_q[Taps-1], window_q[Taps:1]};
              end else begin
                window_q <= {window_q[Taps], window_q[Taps:1]};
              end
              phase_q <= '0;
              odd_q   <= !odd_q;
            end else begin
              phase_q <= phase_q + 1'b1;
            end
            if (grid_pop) begin
              fed_q <= fed_q + 1'b1;
            end
            scat_q <= (scat_q == scat_period - 1'b1) ? '0 : scat_q + 1'b1;
            car_q  <= car_q + 1'b1;
            if (job) begin
              first_q <= 1'b0;
            end
            if (last_carrier) begin
              state_q <= WK_FLUSH;
            end
          end
        end
        default: begin
          if ((jobs_q == '0) && !mac_busy) begin
            state_q <= WK_IDLE;
          end
        end
      endcase
    end
  end

  assign flush_o = (state_q == WK_FLUSH) && (jobs_q == '0) && !mac_busy;
  assign done_o  = (state_q == WK_IDLE);

  // ===========================================================================
  // Multiply-accumulate, one step of two taps per clock
  // ===========================================================================
  // SISO step k forms a_2k t_2k+1 and a_2k+1 t_2k+2. A MISO filter sums the
  // taps over the pair sums t_j + t_j+1, which is the same as one product
  // per grid value with the tap sum b_j = a_j + a_j-1. The signed differences
  // give the same products with alternating signs, so H1 and H2 share nine
  // products: step k forms b_2k t_2k and b_2k+1 t_2k+1, and the last step
  // also a_7 t_8 on the multiplier that SISO uses for its second product.
  logic [1:0] step_q;
  logic [TapPhaseW-1:0] tap_phase_q;
  logic [TapPhaseW-1:0] tap_phase;
  window_t snap_q;
  window_t snap;
  info_t job_info_q;
  // t_2k is used only by MISO
  // verilator lint_off UNUSEDSIGNAL
  zb_ce_h_t [2:0] trio_q;
  // verilator lint_on UNUSEDSIGNAL
  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  info_t read_info_q;
  logic [1:0] step;

  assign tap_phase = (sym_i.desc.slot == SLOT_P2) ? TapPhaseW'(TapP2Base) + phase_q : phase_q;
  assign step = job ? 2'd0 : step_q;
  assign snap = job ? window_q : snap_q;
  assign tap_rd = job || mac_busy;
  assign tap_rd_o = tap_rd;
  assign tap_phase_o = job ? tap_phase : tap_phase_q;
  assign tap_step_o = step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_busy     <= 1'b0;
      step_q       <= '0;
      tap_phase_q  <= '0;
      snap_q       <= '0;
      job_info_q   <= '0;
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_info_q  <= '0;
      trio_q       <= '0;
    end else begin
      if (job) begin
        mac_busy    <= 1'b1;
        step_q      <= 2'd1;
        tap_phase_q <= tap_phase;
        snap_q      <= window_q;
        job_info_q  <= '{stored: stored, car: car_q, first: first_q, odd: odd_q};
      end else if (mac_busy) begin
        step_q <= step_q + 1'b1;
        if (step_q == 2'd3) begin
          mac_busy <= 1'b0;
        end
      end
      read_valid_q <= tap_rd;
      read_first_q <= job;
      read_last_q  <= mac_busy && (step_q == 2'd3);
      read_info_q  <= job_info_q;
      trio_q       <= {snap[2*step+2], snap[2*step+1], snap[2*step]};
    end
  end

  // The tap macro output is registered before the products, because its
  // clock-to-output leaves no room for a multiply in the same cycle. The tap
  // sums and the operand sums of the three-product form are formed ahead of
  // that register.
  function automatic tap_op_t widen(input zb_ce_h_t tap);
    return '{re: TapW'(tap.re), im: TapW'(tap.im)};
  endfunction

  function automatic tap_op_t tap_sum(input zb_ce_h_t a, input zb_ce_h_t b);
    return '{re: TapW'(a.re) + TapW'(b.re), im: TapW'(a.im) + TapW'(b.im)};
  endfunction

  function automatic tap_pre_t prepare_tap(input tap_op_t tap);
    return '{value: tap, sum: (TapW + 1)'(tap.re) + (TapW + 1)'(tap.im)};
  endfunction

  function automatic value_pre_t prepare_value(input zb_ce_h_t value);
    return
    '{
        value: value,
        diff: (HW + 1)'(value.im) - (HW + 1)'(value.re),
        sum: (HW + 1)'(value.re) + (HW + 1)'(value.im)
    }
    ;
  endfunction

  tap_pre_t first_tap_q;
  tap_pre_t second_tap_q;
  zb_ce_h_t tap_high_q;
  value_pre_t first_value_q;
  value_pre_t second_value_q;
  logic op_valid_q;
  logic op_first_q;
  logic op_last_q;
  info_t op_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tap_q    <= '0;
      second_tap_q   <= '0;
      tap_high_q     <= '0;
      first_value_q  <= '0;
      second_value_q <= '0;
      op_valid_q     <= 1'b0;
      op_first_q     <= 1'b0;
      op_last_q      <= 1'b0;
      op_info_q      <= '0;
    end else begin
      op_valid_q <= read_valid_q;
      op_first_q <= read_first_q;
      op_last_q  <= read_valid_q && read_last_q;
      op_info_q  <= read_info_q;
      if (read_valid_q) begin
        if (miso) begin
          first_tap_q   <= prepare_tap(tap_sum(tap_even, read_first_q ? '0 : tap_high_q));
          first_value_q <= prepare_value(trio_q[0]);
        end else begin
          first_tap_q   <= prepare_tap(widen(tap_even));
          first_value_q <= prepare_value(trio_q[1]);
        end
        second_tap_q   <= prepare_tap(widen(tap_odd));
        second_value_q <= prepare_value(trio_q[2]);
        tap_high_q     <= tap_odd;
      end
    end
  end

  // Three real products per complex product. The intermediate sums may wrap,
  // but the result is exact because it fits SumW.
  function automatic product_t cmul(input tap_pre_t a, input value_pre_t b);
    logic signed [SumW-1:0] k1;
    logic signed [SumW-1:0] k2;
    logic signed [SumW-1:0] k3;
    k1 = SumW'(b.value.re) * SumW'(a.sum);
    k2 = SumW'(a.value.re) * SumW'(b.diff);
    k3 = SumW'(a.value.im) * SumW'(b.sum);
    return '{re: k1 - k3, im: k1 + k2};
  endfunction

  // first and second products
  product_t first_product;
  product_t second_product;
  product_t second_used;

  assign first_product  = cmul(first_tap_q, first_value_q);
  assign second_product = cmul(second_tap_q, second_value_q);
  assign second_used    = (!miso || op_last_q) ? second_product : '0;

  // products are registered before they are summed
  product_t first_prod_q;
  product_t second_prod_q;
  product_t third_prod_q;
  logic prod_valid_q;
  logic prod_first_q;
  logic prod_last_q;
  info_t prod_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_prod_q  <= '0;
      second_prod_q <= '0;
      prod_valid_q  <= 1'b0;
      prod_first_q  <= 1'b0;
      prod_last_q   <= 1'b0;
      prod_info_q   <= '0;
    end else begin
      first_prod_q  <= first_product;
      second_prod_q <= second_used;
      prod_valid_q  <= op_valid_q;
      prod_first_q  <= op_first_q;
      prod_last_q   <= op_last_q;
      prod_info_q   <= op_info_q;
    end
  end

  logic signed [SumW-1:0] sum_re_q;
  logic signed [SumW-1:0] sum_im_q;
  logic sum_valid_q;
  logic sum_first_q;
  logic sum_last_q;
  info_t sum_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_first_q <= 1'b0;
      sum_last_q  <= 1'b0;
      sum_info_q  <= '0;
      sum_re_q    <= '0;
      sum_im_q    <= '0;
    end else begin
      sum_valid_q <= prod_valid_q;
      sum_first_q <= prod_first_q;
      sum_last_q  <= prod_last_q;
      sum_info_q  <= prod_info_q;
      sum_re_q    <= first_prod_q.re + second_prod_q.re + third_prod_q.re;
      sum_im_q    <= first_prod_q.im + second_prod_q.im + third_prod_q.im;
    end
  end

  // accumulate
  logic signed [AccW-1:0] acc_re_q;
  logic signed [AccW-1:0] acc_im_q;
  logic signed [AccW-1:0] acc_re;
  logic signed [AccW-1:0] acc_im;
  logic res_valid_q;
  logic res_miso_q;
  // the parity of c is used by MISO only
  // verilator lint_off UNUSEDSIGNAL
  info_t res_info_q;
  // verilator lint_on UNUSEDSIGNAL

  assign acc_re = (sum_first_q ? '0 : acc_re_q) + AccW'(sum_re_q);
  assign acc_im = (sum_first_q ? '0 : acc_im_q) + AccW'(sum_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q    <= '0;
      acc_im_q    <= '0;
      res_valid_q <= 1'b0;
      res_miso_q  <= 1'b0;
      res_info_q  <= '0;
    end else begin
      if (sum_valid_q) begin
        acc_re_q <= acc_re;
        acc_im_q <= acc_im;
      end
      res_valid_q <= sum_last_q;
      if (sum_last_q) begin
        res_info_q <= sum_info_q;
        res_miso_q <= miso;
      end
    end
  end

  // A symbol whose grid has a point without past or future has no valid
  // estimate there, so its cells leave with no channel and zero CSI.
  logic clear;

  assign clear = orphan_of(sym_i);

  // A MISO filter runs over pair sums, twice H1 and H2, so one more bit is
  // dropped.
  function automatic logic signed [HW-1:0] tap_round(input logic signed [AccW-1:0] value,
                                                     input logic halve);
    logic signed [AccW-1:0] rounded;
    if (halve) begin
      rounded = (value + AccW'(1 << 14)) >>> 15;
    end else begin
      rounded = (value + AccW'(1 << 13)) >>> 14;
    end
    if (rounded > AccW'((1 << (HW - 1)) - 1)) begin
      return HW'((1 << (HW - 1)) - 1);
    end else if (rounded < -AccW'(1 << (HW - 1))) begin
      return HW'(-(1 << (HW - 1)));
    end
    return rounded[HW-1:0];
  endfunction

  assign res_valid_o = res_valid_q;
  assign res_cell_o  = res_info_q.stored;
  assign res_car_o   = res_info_q.car;
  assign res_first_o = res_info_q.first;
  assign res_h_o.re  = clear ? '0 : tap_round(acc_re_q, res_miso_q);
  assign res_h_o.im  = clear ? '0 : tap_round(acc_im_q, res_miso_q);

  // ===========================================================================
  // Second group, Large build only
  // ===========================================================================
  if (BuildLarge) begin : g_second
    tap_pre_t third_tap_q;
    value_pre_t third_value_q;
    logic signed [SumW-1:0] diff_re_q;
    logic signed [SumW-1:0] diff_im_q;
    logic signed [AccW-1:0] diff_acc_re_q;
    logic signed [AccW-1:0] diff_acc_im_q;
    logic signed [AccW-1:0] diff_acc_re;
    logic signed [AccW-1:0] diff_acc_im;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        third_tap_q   <= '0;
        third_value_q <= '0;
      end else if (read_valid_q) begin
        third_tap_q   <= prepare_tap(tap_sum(tap_odd, tap_even));
        third_value_q <= prepare_value(trio_q[1]);
      end
    end

    // b_2k+1 t_2k+1, in SISO zero
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        third_prod_q <= '0;
      end else begin
        third_prod_q <= miso ? cmul(third_tap_q, third_value_q) : '0;
      end
    end

    // The sign (-1)^j of each product is (-1)^c for the even product and
    // its opposite for the odd one, so the H2 sum is taken with the even sign
    // and turned by the parity of c at the end.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        diff_re_q     <= '0;
        diff_im_q     <= '0;
        diff_acc_re_q <= '0;
        diff_acc_im_q <= '0;
      end else begin
        diff_re_q <= first_prod_q.re + second_prod_q.re - third_prod_q.re;
        diff_im_q <= first_prod_q.im + second_prod_q.im - third_prod_q.im;
        if (sum_valid_q) begin
          diff_acc_re_q <= (sum_first_q ? '0 : diff_acc_re_q) + AccW'(diff_re_q);
          diff_acc_im_q <= (sum_first_q ? '0 : diff_acc_im_q) + AccW'(diff_im_q);
        end
      end
    end

    assign diff_acc_re = res_info_q.odd ? -diff_acc_re_q : diff_acc_re_q;
    assign diff_acc_im = res_info_q.odd ? -diff_acc_im_q : diff_acc_im_q;
    assign res_h2_o.re = (res_miso_q && !clear) ? tap_round(diff_acc_re, 1'b1) : '0;
    assign res_h2_o.im = (res_miso_q && !clear) ? tap_round(diff_acc_im, 1'b1) : '0;
  end else begin : g_single
    assign third_prod_q = '0;
    assign res_h2_o = '0;
  end

  // jobs between acceptance and result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_q + 3'(job) - 3'(res_valid_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(fi_word_room, rd_valid_i |-> word_room)
  `ZB_ASSERT(fi_start_idle, start_i |-> state_q == WK_IDLE)
  `ZB_ASSERT(fi_job_when_free, job |-> !mac_busy)
  `ZB_ASSERT(fi_jobs_bound, jobs_q <= 3'd2)
  `ZB_ASSERT(fi_all_grid_used, (state_q == WK_FLUSH) |-> fed_q == {1'b0, sym_i.grid_last} + 1'b1)

endmodule
