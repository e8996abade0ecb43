// =============================================================================
// zb_ce_taps.sv : interpolation tap table and delay-centred copy
// =============================================================================

module zb_ce_taps
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       tbl_wr_valid_i,
    input  zb_tbl_wr_t                 tbl_wr_i,
    // symbol waiting to start
    input  logic                       prep_i,
    // verilator lint_off UNUSEDSIGNAL
    input  zb_ce_sym_t                 sym_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       ready_o,
    // shared rotator of time interpolation
    output logic                       rot_valid_o,
    output zb_ce_h_t                   rot_o,
    output logic       [   PhaseW-1:0] rot_phase_o,
    input  logic                       rot_valid_i,
    input  zb_ce_h_t                   rot_i,
    // reads of the frequency interpolator
    input  logic                       rd_i,
    input  logic       [TapPhaseW-1:0] rd_phase_i,
    input  logic       [          1:0] rd_step_i,
    output logic       [         31:0] even_o,
    output logic       [         31:0] odd_o
);

  `include "zb_assert.svh"

  localparam int Taps = FiTaps;
  localparam int Steps = Taps / 2;
  localparam int TapDepth = 2 * 32 * Steps;
  localparam int TapAddrW = $clog2(TapDepth);
  // the smallest two-port macro has 256 words, so the copy takes a whole one
  localparam int CopyDepth = 2 * 32 * Steps;
  localparam int P2Phases = 3;

  typedef struct packed {
    logic              bank;
    logic [PhaseW-1:0] ramp_step;
    zb_dx_e            dx;
  } key_t;

  // ===========================================================================
  // Host table
  // ===========================================================================
  logic tap_wr;
  logic [TapAddrW-1:0] tap_wr_addr;
  logic host_rd;
  logic [TapAddrW-1:0] host_rd_addr;
  logic [31:0] host_even;
  logic [31:0] host_odd;

  assign tap_wr = tbl_wr_valid_i && (tbl_wr_i.tbl == TBL_FI_TAPS) &&
      (tbl_wr_i.addr < TblAddrW'(TapPhases * Taps));
  assign tap_wr_addr = {tbl_wr_i.bank, tbl_wr_i.addr[7:3], tbl_wr_i.addr[2:1]};

  zb_ram_2p #(
      .Depth(TapDepth),
      .Width(32)
  ) u_tap_even (
      .clk_i    (clk_i),
      .wr_en_i  (tap_wr && !tbl_wr_i.addr[0]),
      .wr_addr_i(tap_wr_addr),
      .wr_data_i(tbl_wr_i.data),
      .rd_en_i  (host_rd),
      .rd_addr_i(host_rd_addr),
      .rd_data_o(host_even)
  );

  zb_ram_2p #(
      .Depth(TapDepth),
      .Width(32)
  ) u_tap_odd (
      .clk_i    (clk_i),
      .wr_en_i  (tap_wr && tbl_wr_i.addr[0]),
      .wr_addr_i(tap_wr_addr),
      .wr_data_i(tbl_wr_i.data),
      .rd_en_i  (host_rd),
      .rd_addr_i(host_rd_addr),
      .rd_data_o(host_odd)
  );

  // ===========================================================================
  // Copy sequence
  // ===========================================================================
  // The copy holds every tap of the phases in use turned by the centring
  // ramp, a_i exp(j o u) with o = p - (i - 3) S, so one pass of 27 phases
  // costs no multiplier. Phases Dx to 23 are skipped.
  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_DRAIN = 2'd2
  } seq_state_e;

  seq_state_e state_q;
  key_t want;
  key_t key_q;
  logic key_valid_q;
  logic dirty_q;
  logic match;
  logic need;
  logic [TapPhaseW-1:0] phase_q;
  logic [1:0] step_q;
  logic half_q;
  logic [PhaseW-1:0] angle_q;
  logic [PhaseW-1:0] base_q;
  logic [PhaseW-1:0] spacing_q;
  logic issue;
  logic issue_last;
  logic [TapPhaseW-1:0] data_last;
  logic [PhaseW-1:0] step3;
  logic [PhaseW-1:0] first_spacing;
  logic feed_q;
  logic feed_half_q;
  logic [TapPhaseW-1:0] wr_phase_q;
  logic [1:0] wr_step_q;
  logic wr_half_q;
  zb_ce_h_t even_result_q;
  logic copy_wr;
  logic copy_last;
  logic [2*32-1:0] copy_word;
  logic use_copy_q;
  logic [PhaseW-1:0] feed_angle_q;

  assign want = '{bank: sym_i.desc.bank, ramp_step: sym_i.ramp_step, dx: sym_i.desc.dx};
  assign match = key_valid_q && (key_q == want);
  assign need = prep_i && (sym_i.ramp_step != '0) && !match && (state_q == SEQ_IDLE);
  assign ready_o = (sym_i.ramp_step == '0) || (match && (state_q == SEQ_IDLE));

  assign data_last = dx_value(key_q.dx) - 1'b1;
  assign step3 = PhaseW'(3) * key_q.ramp_step;
  assign first_spacing = (PhaseW'(3) * want.ramp_step) << dx_log2(want.dx);
  assign issue = (state_q == SEQ_RUN);
  assign issue_last = issue && (phase_q == TapPhaseW'(TapP2Base + P2Phases - 1)) &&
      (step_q == 2'd3) && half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SEQ_IDLE;
      key_q     <= '0;
      phase_q   <= '0;
      step_q    <= '0;
      half_q    <= 1'b0;
      angle_q   <= '0;
      base_q    <= '0;
      spacing_q <= '0;
    end else begin
      case (state_q)
        SEQ_IDLE: begin
          if (need) begin
            key_q   <= want;
            phase_q <= '0;
            step_q  <= '0;
            half_q  <= 1'b0;
            state_q <= SEQ_RUN;
          end
        end
        SEQ_RUN: begin
          half_q <= !half_q;
          if (half_q) begin
            step_q <= step_q + 1'b1;
          end
          angle_q <= angle_q - spacing_q;
          if (half_q && (step_q == 2'd3)) begin
            if (phase_q == data_last) begin
              phase_q   <= TapPhaseW'(TapP2Base);
              base_q    <= PhaseW'(3) * step3;
              angle_q   <= PhaseW'(3) * step3;
              spacing_q <= step3;
            end else begin
              phase_q <= phase_q + 1'b1;
              base_q  <= base_q + key_q.ramp_step;
              angle_q <= base_q + key_q.ramp_step;
            end
          end
          if (issue_last) begin
            state_q <= SEQ_DRAIN;
          end
        end
        default: begin
          if (copy_last) begin
            state_q <= SEQ_IDLE;
          end
        end
      endcase

      // first phase, the angle of tap 0 is (0 + 3 S) u
      if (state_q == SEQ_IDLE) begin
        base_q    <= PhaseW'(3) * first_spacing;
        angle_q   <= PhaseW'(3) * first_spacing;
        spacing_q <= first_spacing;
      end
    end
  end

  assign host_rd = rd_i || (issue && !half_q);
  assign host_rd_addr = issue ? {key_q.bank, phase_q, step_q} :
      {sym_i.desc.bank, rd_phase_i, rd_step_i};

  // The word read at the even half stays on the RAM output for the odd half,
  // because no other read is made in between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q       <= 1'b0;
      feed_half_q  <= 1'b0;
      feed_angle_q <= '0;
    end else begin
      feed_q       <= issue;
      feed_half_q  <= half_q;
      feed_angle_q <= angle_q;
    end
  end

  assign rot_valid_o = feed_q;
  assign rot_o = feed_half_q ? host_odd : host_even;
  assign rot_phase_o = feed_angle_q;

  // ===========================================================================
  // Copy
  // ===========================================================================

  assign copy_wr = (state_q != SEQ_IDLE) && rot_valid_i && wr_half_q;
  assign copy_last = copy_wr && (wr_phase_q == TapPhaseW'(TapP2Base + P2Phases - 1)) &&
      (wr_step_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_phase_q    <= '0;
      wr_step_q     <= '0;
      wr_half_q     <= 1'b0;
      even_result_q <= '0;
      key_valid_q   <= 1'b0;
      dirty_q       <= 1'b0;
    end else begin
      if (need) begin
        wr_phase_q  <= '0;
        wr_step_q   <= '0;
        wr_half_q   <= 1'b0;
        key_valid_q <= 1'b0;
        dirty_q     <= 1'b0;
      end else if ((state_q != SEQ_IDLE) && rot_valid_i) begin
        wr_half_q <= !wr_half_q;
        if (!wr_half_q) begin
          even_result_q <= rot_i;
        end else begin
          wr_step_q <= wr_step_q + 1'b1;
          if (wr_step_q == 2'd3) begin
            wr_phase_q <= (wr_phase_q == data_last) ? TapPhaseW'(TapP2Base) : wr_phase_q + 1'b1;
          end
        end
      end
      if (tap_wr) begin
        key_valid_q <= 1'b0;
        dirty_q     <= state_q != SEQ_IDLE;
      end else if (copy_last && !dirty_q) begin
        key_valid_q <= 1'b1;
      end else if (copy_last) begin
        dirty_q <= 1'b0;
      end
    end
  end

  assign copy_word = {rot_i, even_result_q};

  logic [2*32-1:0] copy_rdata;

  zb_ram_2p #(
      .Depth(CopyDepth),
      .Width(2 * 32)
  ) u_copy (
      .clk_i    (clk_i),
      .wr_en_i  (copy_wr),
      .wr_addr_i({1'b0, wr_phase_q, wr_step_q}),
      .wr_data_i(copy_word),
      .rd_en_i  (rd_i),
      .rd_addr_i({1'b0, rd_phase_i, rd_step_i}),
      .rd_data_o(copy_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_copy_q <= 1'b0;
    end else if (rd_i) begin
      use_copy_q <= sym_i.ramp_step != '0;
    end
  end

  assign even_o = use_copy_q ? copy_rdata[31:0] : host_even;
  assign odd_o  = use_copy_q ? copy_rdata[63:32] : host_odd;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(taps_no_read_in_sequence, (state_q != SEQ_IDLE) |-> !rd_i)
  `ZB_ASSERT(taps_ready_before_read, rd_i |-> ready_o)
  `ZB_ASSERT_KNOWN(taps_rot_valid_known, rot_valid_o)

endmodule
