// =============================================================================
// zb_ce_time_interp.sv : LS, derotation, pilot store, time interpolation
// =============================================================================

module zb_ce_time_interp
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
    // cell store read port
    output logic                         rd_req_o,
    output zb_ce_slot_t                  rd_slot_o,
    output logic        [     WordW-1:0] rd_word_o,
    input  logic                         rd_gnt_i,
    input  logic                         rd_valid_i,
    input  logic        [StoreWordW-1:0] rdata_i,
    // grid values in grid order
    output logic                         grid_valid_o,
    input  logic                         grid_ready_i,
    output zb_ce_h_t                     grid_o,
    // rotator lent to the tap copy between symbols
    input  logic                         tap_valid_i,
    input  zb_ce_h_t                     tap_i,
    input  logic        [    PhaseW-1:0] tap_phase_i,
    output logic                         rot_valid_o,
    output zb_ce_h_t                     rot_o
);

  `include "zb_assert.svh"

  localparam int CordicIter = 14;
  localparam int CordicLat = CordicIter + 2;
  localparam int StoreReadStage = CordicLat + 1;
  localparam int CombineStage = CordicLat + 3;
  localparam int Stages = CombineStage + 2;
  localparam int GridDepth = 32;
  localparam int GridCountW = $clog2(GridDepth + 1);
  localparam int LsW = CsW + RecipW + 1;
  localparam int DiffW = HW + 1;
  localparam int WeightW = 18;
  localparam int MixW = DiffW + WeightW;

  typedef struct packed {
    logic              valid;
    logic              own;
    logic              future;
    logic              half;
    logic [PhaseW-1:0] phase;
    logic              past_usable;
    logic [SymW-1:0]   future_sym;
    logic [GridW-1:0]  store_addr;
    logic              store_write;
  } band_t;

  // ===========================================================================
  // Grid walk and issue
  // ===========================================================================
  logic active_q;
  logic [GridW-1:0] grid_q;
  logic [CarW-1:0] car_q;
  logic [5:0] inflight_q;
  logic [GridCountW-1:0] fifo_count;
  logic is_data;
  logic is_p2;
  logic own;
  logic [1:0] future_index;
  zb_ce_future_t future;
  logic use_future;
  logic need_read;
  logic credit;
  logic issue;
  logic push;
  logic past_usable;
  logic [3:0] run_offset;
  logic [SymW-1:0] run_age;
  band_t band_in;
  logic seed_busy;

  assign is_data = (sym_i.desc.slot == SLOT_DATA);
  assign is_p2 = (sym_i.desc.slot == SLOT_P2);
  assign own = !is_data || (grid_q == '0) || ((grid_q == sym_i.grid_last) && sym_i.last_on_grid) ||
      (((grid_q[3:0] - sym_i.desc.sym_idx[3:0]) & sym_i.dy_mask) == '0);
  assign future_index = (grid_q[1:0] - sym_i.desc.sym_idx[1:0]) & sym_i.dy_mask[1:0];
  assign future = sym_i.future[future_index];
  assign use_future = is_data && !sym_i.recursive && !own && future.valid;
  assign need_read = own || use_future;

  // a pilot of this run has been stored at g once r + ((g - r) mod Dy) < l
  assign run_offset = (grid_q[3:0] - sym_i.run_start[3:0]) & sym_i.dy_mask;
  assign run_age = sym_i.desc.sym_idx - sym_i.run_start;
  assign past_usable = is_data && (sym_i.seeded || (SymW'(run_offset) < run_age));

  assign credit = (32'(inflight_q) + 32'(fifo_count)) < GridDepth;
  assign rd_req_o = active_q && credit && need_read;
  assign rd_slot_o = own ? sym_i.slot : future.slot;
  assign rd_word_o = WordW'(car_q >> 1);
  assign issue = active_q && credit && (!need_read || rd_gnt_i);

  always_comb begin
    band_in.valid       = issue;
    band_in.own         = own;
    band_in.future      = use_future;
    band_in.half        = car_q[0];
    band_in.phase       = own ? sym_i.phase : future.phase;
    band_in.past_usable = past_usable;
    band_in.future_sym  = future.sym;
    if (is_data) begin
      band_in.store_addr  = grid_q << sym_i.dx_log2;
      band_in.store_write = own;
    end else begin
      band_in.store_addr  = grid_q;
      band_in.store_write = is_p2 && ((grid_q & ((GridW'(1) << sym_i.dx_log2) - 1'b1)) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      grid_q     <= '0;
      car_q      <= '0;
      inflight_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        grid_q   <= '0;
        car_q    <= '0;
      end else if (issue) begin
        grid_q <= grid_q + 1'b1;
        car_q  <= car_q + CarW'(sym_i.spacing);
        if (grid_q == sym_i.grid_last) begin
          active_q <= 1'b0;
        end
      end
      inflight_q <= inflight_q + 6'(issue) - 6'(push);
    end
  end

  assign done_o = !active_q && (inflight_q == '0) && !seed_busy;

  // ===========================================================================
  // Side band
  // ===========================================================================
  band_t band_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stages; i++) begin
        band_q[i] <= '0;
      end
    end else begin
      band_q[0] <= band_in;
      for (int i = 1; i < Stages; i++) begin
        band_q[i] <= band_q[i-1];
      end
    end
  end

  // ===========================================================================
  // LS
  // ===========================================================================
  logic [StoreWordW-1:0] read_data_q;
  zb_ce_cell_t pilot;
  logic signed [LsW-1:0] ls_re_q;
  logic signed [LsW-1:0] ls_im_q;
  logic signed [HW-1:0] ls_re;
  logic signed [HW-1:0] ls_im;

  // The cell store word is registered ahead of the multiply because the macro
  // clock-to-output takes most of the cycle.
  always_ff @(posedge clk_i) begin
    read_data_q <= rdata_i;
  end

  assign pilot = band_q[1].half ? read_data_q[StoreWordW-1:CellBits] : read_data_q[CellBits-1:0];

  always_ff @(posedge clk_i) begin
    ls_re_q <= LsW'(pilot.re) * $signed({1'b0, sym_i.recip});
    ls_im_q <= LsW'(pilot.im) * $signed({1'b0, sym_i.recip});
  end

  function automatic logic signed [HW-1:0] ls_scale(input logic signed [LsW-1:0] value,
                                                    input logic [1:0] exponent);
    logic signed [LsW-1:0] rounded;
    logic [4:0] amount;
    amount  = 5'd12 + 5'(exponent);
    rounded = (value + (LsW'(1) << (amount - 1'b1))) >>> amount;
    if (rounded > LsW'((1 << (HW - 1)) - 1)) begin
      return HW'((1 << (HW - 1)) - 1);
    end else if (rounded < -LsW'(1 << (HW - 1))) begin
      return HW'(-(1 << (HW - 1)));
    end
    return rounded[HW-1:0];
  endfunction

  assign ls_re = ls_scale(ls_re_q, sym_i.recip_exp);
  assign ls_im = ls_scale(ls_im_q, sym_i.recip_exp);

  // ===========================================================================
  // Derotation
  // ===========================================================================
  logic rot_valid;
  zb_ce_h_t rotated;

  zb_cordic_rot #(
      .Width(HW),
      .Iter (CordicIter)
  ) u_derotate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (band_q[2].valid || tap_valid_i),
      .in_re_i    (tap_valid_i ? tap_i.re : ls_re),
      .in_im_i    (tap_valid_i ? tap_i.im : ls_im),
      .in_phase_i (tap_valid_i ? tap_phase_i : PhaseW'(0) - band_q[2].phase),
      .out_valid_o(rot_valid),
      .out_re_o   (rotated.re),
      .out_im_o   (rotated.im)
  );

  assign rot_valid_o = rot_valid;
  assign rot_o = rotated;

  // ===========================================================================
  // Pilot store
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  band_t read_band;
  band_t mix_band;
  band_t out_band;
  // verilator lint_on UNUSEDSIGNAL
  zb_ce_pilot_t past_read;
  zb_ce_pilot_t past;
  zb_ce_pilot_t store_wdata;
  zb_ce_h_t result_q;

  assign read_band = band_q[StoreReadStage-1];
  assign mix_band  = band_q[CombineStage-1];
  assign out_band  = band_q[CombineStage];

  logic store_wr;
  logic [GridW-1:0] store_wr_addr;
  zb_ce_pilot_t store_wr_data;

  zb_ram_2p #(
      .Depth(GridMax),
      .Width(PilotWordW)
  ) u_pilot_store (
      .clk_i    (clk_i),
      .wr_en_i  (store_wr),
      .wr_addr_i(store_wr_addr),
      .wr_data_i(store_wr_data),
      .rd_en_i  (read_band.valid),
      .rd_addr_i(read_band.store_addr),
      .rd_data_o(past_read)
  );

  // The pilot store is read one stage early and its word registered, so that
  // no arithmetic follows the macro output in the same cycle. Reads stay
  // clear of pending writes because grid addresses differ within a symbol
  // and the pipeline drains between symbols.
  always_ff @(posedge clk_i) begin
    past <= past_read;
  end

  // ===========================================================================
  // Interpolation
  // ===========================================================================
  typedef enum logic [2:0] {
    MIX_VALUE  = 3'd0,
    MIX_PAST   = 3'd1,
    MIX_ZERO   = 3'd2,
    MIX_LINEAR = 3'd3,
    MIX_AVG    = 3'd4
  } mix_e;

  mix_e mix;
  mix_e mix_q;
  logic [SymW-1:0] span;
  logic [SymW-1:0] age;
  logic [WeightW-1:0] weight;
  logic signed [MixW-1:0] mix_re_q;
  logic signed [MixW-1:0] mix_im_q;
  zb_ce_h_t past_q;
  zb_ce_h_t value_q;
  logic [SymW-1:0] sym_q;

  assign span = mix_band.future_sym - past.sym;
  assign age  = sym_i.desc.sym_idx - past.sym;

  function automatic logic [WeightW-1:0] linear_weight(input logic [2:0] span_value,
                                                       input logic [1:0] age_value);
    case ({
      span_value, age_value
    })
      {3'd2, 2'd1} : return WeightW'(8192);
      {3'd3, 2'd1} : return WeightW'(5461);
      {3'd3, 2'd2} : return WeightW'(10923);
      {3'd4, 2'd1} : return WeightW'(4096);
      {3'd4, 2'd2} : return WeightW'(8192);
      {3'd4, 2'd3} : return WeightW'(12288);
      default:       return '0;
    endcase
  endfunction

  always_comb begin
    mix    = MIX_VALUE;
    weight = '0;
    if (sym_i.desc.slot == SLOT_DATA) begin
      if (sym_i.recursive) begin
        if (mix_band.own) begin
          mix    = mix_band.past_usable ? MIX_AVG : MIX_VALUE;
          weight = WeightW'(sym_i.ti_weight);
        end else begin
          mix = mix_band.past_usable ? MIX_PAST : MIX_ZERO;
        end
      end else if (!mix_band.own) begin
        if (mix_band.past_usable && mix_band.future) begin
          if ((age != '0) && (age < span) && (span <= SymW'(4))) begin
            mix    = MIX_LINEAR;
            weight = linear_weight(span[2:0], age[1:0]);
          end else begin
            mix = MIX_PAST;
          end
        end else if (mix_band.past_usable) begin
          mix = MIX_PAST;
        end else if (!mix_band.future) begin
          mix = MIX_ZERO;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mix_q    <= mix;
    past_q   <= past.value;
    value_q  <= rotated;
    sym_q    <= sym_i.desc.sym_idx;
    mix_re_q <= MixW'(DiffW'(rotated.re) - DiffW'(past.value.re)) * MixW'($signed(weight));
    mix_im_q <= MixW'(DiffW'(rotated.im) - DiffW'(past.value.im)) * MixW'($signed(weight));
  end

  function automatic logic signed [HW-1:0] blend(
      input logic signed [HW-1:0] base, input logic signed [MixW-1:0] step, input logic recursive);
    logic signed [MixW:0] rounded;
    if (recursive) begin
      rounded = (MixW + 1)'(base) + ((step + MixW'(1 << 15)) >>> 16);
    end else begin
      rounded = (MixW + 1)'(base) + ((step + MixW'(1 << 13)) >>> 14);
    end
    if (rounded > (MixW + 1)'((1 << (HW - 1)) - 1)) begin
      return HW'((1 << (HW - 1)) - 1);
    end else if (rounded < -(MixW + 1)'(1 << (HW - 1))) begin
      return HW'(-(1 << (HW - 1)));
    end
    return rounded[HW-1:0];
  endfunction

  always_comb begin
    case (mix_q)
      MIX_PAST: result_q = past_q;
      MIX_ZERO: result_q = '0;
      MIX_LINEAR: begin
        result_q.re = blend(past_q.re, mix_re_q, 1'b0);
        result_q.im = blend(past_q.im, mix_im_q, 1'b0);
      end
      MIX_AVG: begin
        result_q.re = blend(past_q.re, mix_re_q, 1'b1);
        result_q.im = blend(past_q.im, mix_im_q, 1'b1);
      end
      default:  result_q = value_q;
    endcase
  end

  assign store_wdata = '{value: result_q, sym: sym_q};

  // ===========================================================================
  // MISO seed from P2
  // ===========================================================================
  // A MISO P2 symbol with Dx of 6 or more writes each grid carrier one P2
  // grid point late, because where the second group's sign differs from the
  // data symbols the entry is the mean of the two neighbouring P2 pilots.
  if (BuildLarge) begin : g_seed
    logic seed_mode;
    logic [GridW-1:0] out_grid_q;
    logic held_q;
    logic held_write_q;
    logic held_flip_q;
    logic [GridW-1:0] held_addr_q;
    zb_ce_h_t held_value_q;
    zb_ce_h_t before_q;
    logic tail_q;
    logic step_write;
    zb_ce_h_t mean;
    zb_ce_h_t tail_mean;

    assign seed_mode  = is_p2 && sym_i.desc.miso && (sym_i.dx_log2 != '0);
    assign step_write = seed_mode && push && held_q && held_write_q;

    function automatic zb_ce_h_t halve_sum(input zb_ce_h_t a, input zb_ce_h_t b);
      logic signed [HW:0] re;
      logic signed [HW:0] im;
      re = (HW + 1)'(a.re) + (HW + 1)'(b.re) + 1'b1;
      im = (HW + 1)'(a.im) + (HW + 1)'(b.im) + 1'b1;
      return '{re: HW'(re >>> 1), im: HW'(im >>> 1)};
    endfunction

    assign mean = halve_sum(before_q, result_q);
    assign tail_mean = before_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_grid_q   <= '0;
        held_q       <= 1'b0;
        held_write_q <= 1'b0;
        held_flip_q  <= 1'b0;
        held_addr_q  <= '0;
        held_value_q <= '0;
        before_q     <= '0;
        tail_q       <= 1'b0;
      end else begin
        if (start_i) begin
          out_grid_q <= '0;
          held_q     <= 1'b0;
          tail_q     <= 1'b0;
        end else if (seed_mode && push) begin
          out_grid_q   <= out_grid_q + 1'b1;
          held_q       <= 1'b1;
          held_write_q <= out_band.store_write;
          held_flip_q  <= out_grid_q[0] ^ out_grid_q[$clog2(GridW)'(sym_i.dx_log2)];
          held_addr_q  <= out_band.store_addr;
          held_value_q <= result_q;
          before_q     <= held_value_q;
          tail_q       <= (out_grid_q == sym_i.grid_last);
        end else if (tail_q) begin
          held_q <= 1'b0;
          tail_q <= 1'b0;
        end
      end
    end

    always_comb begin
      store_wr      = out_band.valid && out_band.store_write;
      store_wr_addr = out_band.store_addr;
      store_wr_data = store_wdata;
      if (seed_mode) begin
        store_wr          = step_write || (tail_q && held_write_q);
        store_wr_addr     = held_addr_q;
        store_wr_data.sym = sym_i.desc.sym_idx;
        if (!held_flip_q) begin
          store_wr_data.value = held_value_q;
        end else if (tail_q) begin
          store_wr_data.value = tail_mean;
        end else begin
          store_wr_data.value = mean;
        end
      end
    end

    assign seed_busy = tail_q;
  end else begin : g_siso
    assign store_wr      = out_band.valid && out_band.store_write;
    assign store_wr_addr = out_band.store_addr;
    assign store_wr_data = store_wdata;
    assign seed_busy     = 1'b0;
  end

  // ===========================================================================
  // Grid FIFO
  // ===========================================================================
  logic fifo_ready;

  assign push = out_band.valid;

  zb_fifo #(
      .Width($bits(zb_ce_h_t)),
      .Depth(GridDepth)
  ) u_grid_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (result_q),
      .out_valid_o(grid_valid_o),
      .out_ready_i(grid_ready_i),
      .out_data_o (grid_o),
      .count_o    (fifo_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(ti_push_room, push |-> fifo_ready)
  `ZB_ASSERT(ti_read_returns, band_q[0].valid && (band_q[0].own || band_q[0].future) |-> rd_valid_i)
  `ZB_ASSERT(ti_rotation_aligned, band_q[CombineStage-1].valid |-> rot_valid)
  `ZB_ASSERT(ti_start_idle, start_i |-> done_o)
  `ZB_ASSERT(ti_credit_bound, 32'(inflight_q) <= GridDepth)
  `ZB_ASSERT(ti_tap_when_idle, tap_valid_i |-> !band_q[2].valid && done_o)

endmodule
