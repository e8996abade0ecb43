// =============================================================================
// zb_p1_decode.sv : P1 DBPSK demodulation and S1/S2 decode
// =============================================================================

module zb_p1_decode
  import zb_pkg::*;
#(
    localparam int Log2N = 10,
    localparam int SmpW = 16,
    localparam int MssBits = 384,
    localparam int S1Count = 8,
    localparam int S1Bits = 64,
    localparam int S2Count = 16,
    localparam int S2Bits = 256,
    localparam int WordW = 32,
    localparam int GroupW = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic                                 flush_i,
    input  logic signed [        7:0]            shift_i,
    // carrier distribution stream
    output logic                                 cds_start_o,
    output logic                                 cds_pop_o,
    input  logic                                 cds_valid_i,
    input  logic                                 cds_bit_i,
    // scrambling and pattern words of the next group of active carriers
    output logic                                 group_start_o,
    output logic                                 group_take_o,
    input  logic                                 group_valid_i,
    input  logic        [ GroupW-1:0]            group_idx_i,
    input  logic        [  WordW-1:0]            group_mss_i,
    input  logic        [S2Count-1:0][WordW-1:0] group_pattern_i,
    // bin reads
    output logic                                 rd_valid_o,
    output logic        [  Log2N-1:0]            rd_bin_o,
    input  logic                                 rd_valid_i,
    input  logic signed [   SmpW-1:0]            rd_re_i,
    input  logic signed [   SmpW-1:0]            rd_im_i,
    // result
    output logic                                 done_o,
    output logic        [        2:0]            s1_o,
    output logic        [        3:0]            s2_o,
    output logic        [MetricW-1:0]            s1_metric_o,
    output logic        [MetricW-1:0]            s2_metric_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int Carriers = 853;
  localparam int CenterBin = 426;
  localparam int CarCountW = $clog2(Carriers + 1);
  localparam int ActiveW = $clog2(MssBits + 1);
  localparam int S2First = S1Bits;
  localparam int S1Second = S1Bits + S2Bits;
  localparam int ProdW = 2 * SmpW;
  localparam int DotW = ProdW + 1;
  localparam int SoftW = DotW - 8;
  localparam int AccW = 36;
  localparam int QuotW = MetricW + 1;
  localparam int DivSteps = QuotW;
  localparam int DivCountW = $clog2(DivSteps + 1);
  localparam int PickCountW = $clog2(S2Count + 1);

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_STREAM,
    DEC_PICK,
    DEC_DIVIDE,
    DEC_DONE
  } decode_state_e;

  decode_state_e state_q;

  // ===========================================================================
  // Active carrier walk
  // ===========================================================================
  logic [CarCountW-1:0] car_q;
  logic [Log2N-1:0] bin_q;
  logic [ActiveW-1:0] issued_q;
  logic group_ready;
  logic walking;
  logic walk_done;

  logic [1:0] flight_q;

  // The first active carrier of a group is read only once its words are
  // loaded, so every bin finds its pattern bits at the return.
  assign group_ready = !cds_bit_i || (issued_q[4:0] != '0) || (issued_q >= ActiveW'(MssBits)) ||
      (group_valid_i && group_idx_i == GroupW'(issued_q >> 5));
  assign walk_done = (car_q == CarCountW'(Carriers));
  assign walking = (state_q == DEC_STREAM) && !walk_done && cds_valid_i && group_ready;
  assign rd_valid_o = walking && cds_bit_i;
  assign rd_bin_o = bin_q;
  assign cds_start_o = start_i;
  assign cds_pop_o = walking;
  assign group_start_o = start_i;

  // ===========================================================================
  // Differential demodulation
  // ===========================================================================
  logic [ActiveW-1:0] active_q;
  logic signed [SmpW-1:0] prev_re_q;
  logic signed [SmpW-1:0] prev_im_q;
  logic prod_valid_q;
  logic signed [ProdW-1:0] prod_rr_q;
  logic signed [ProdW-1:0] prod_ii_q;
  logic [ActiveW-1:0] prod_active_q;
  logic soft_valid_q;
  logic signed [SoftW-1:0] soft_q;
  logic signed [DotW-1:0] dot;
  logic signed [SoftW-1:0] demod;
  logic field_s1;
  logic field_s2;
  logic field_s1_q;
  logic field_s2_q;
  logic [S1Count-1:0] s1_bit_q;
  logic [S2Count-1:0] s2_bit_q;

  // ===========================================================================
  // Pattern bits, shifted out one per active carrier
  // ===========================================================================
  logic group_first;
  logic [WordW-1:0] mss_word;
  logic [S2Count-1:0][WordW-1:0] pattern_word;
  logic [WordW-1:0] mss_q;
  logic [S2Count-1:0][WordW-1:0] pattern_q;
  logic prod_mss_q;
  logic [S2Count-1:0] prod_pattern_q;

  assign group_first  = rd_valid_i && (active_q[4:0] == '0) && (active_q < ActiveW'(MssBits));
  assign group_take_o = group_first;
  assign mss_word     = group_first ? group_mss_i : mss_q;
  assign pattern_word = group_first ? group_pattern_i : pattern_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      mss_q      <= mss_word >> 1;
      prod_mss_q <= mss_word[0] && (active_q < ActiveW'(MssBits));
      for (int p = 0; p < S2Count; p++) begin
        pattern_q[p]      <= pattern_word[p] >> 1;
        prod_pattern_q[p] <= pattern_word[p][0];
      end
    end
  end

  assign dot   = DotW'(prod_rr_q) + DotW'(prod_ii_q);
  assign demod = SoftW'((dot + DotW'(1 <<< 7)) >>> 8);

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      prev_re_q     <= rd_re_i;
      prev_im_q     <= rd_im_i;
      prod_rr_q     <= rd_re_i * prev_re_q;
      prod_ii_q     <= rd_im_i * prev_im_q;
      prod_active_q <= active_q;
    end
    if (prod_valid_q) begin
      soft_q     <= prod_mss_q ? -demod : demod;
      field_s1_q <= field_s1;
      field_s2_q <= field_s2;
      s1_bit_q   <= prod_pattern_q[S1Count-1:0];
      s2_bit_q   <= prod_pattern_q;
    end
  end

  // ===========================================================================
  // Pattern correlation
  // ===========================================================================
  logic signed [AccW-1:0] corr1_q[S1Count];
  logic signed [AccW-1:0] corr2_q[S2Count];
  logic [AccW-1:0] den1_q;
  logic [AccW-1:0] den2_q;
  logic signed [AccW-1:0] soft_ext;
  logic [AccW-1:0] soft_abs;

  assign field_s2 = (prod_active_q >= ActiveW'(S2First)) && (prod_active_q < ActiveW'(S1Second));
  assign field_s1 = !field_s2 && (prod_active_q < ActiveW'(MssBits));
  assign soft_ext = AccW'(soft_q);
  assign soft_abs = soft_q[SoftW-1] ? $unsigned(-soft_ext) : $unsigned(soft_ext);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int p = 0; p < S1Count; p++) begin
        corr1_q[p] <= '0;
      end
      for (int p = 0; p < S2Count; p++) begin
        corr2_q[p] <= '0;
      end
      den1_q <= '0;
      den2_q <= '0;
    end else if (soft_valid_q) begin
      if (field_s1_q) begin
        for (int p = 0; p < S1Count; p++) begin
          corr1_q[p] <= s1_bit_q[p] ? corr1_q[p] - soft_ext : corr1_q[p] + soft_ext;
        end
        den1_q <= den1_q + soft_abs;
      end
      if (field_s2_q) begin
        for (int p = 0; p < S2Count; p++) begin
          corr2_q[p] <= s2_bit_q[p] ? corr2_q[p] - soft_ext : corr2_q[p] + soft_ext;
        end
        den2_q <= den2_q + soft_abs;
      end
    end
  end

  // ===========================================================================
  // Best patterns and metrics
  // ===========================================================================
  logic [PickCountW-1:0] pick_q;
  logic [2:0] best1_q;
  logic [3:0] best2_q;
  logic signed [AccW-1:0] best1_corr_q;
  logic signed [AccW-1:0] best2_corr_q;
  logic [DivCountW-1:0] div_q;
  logic [AccW:0] rem1_q;
  logic [AccW:0] rem2_q;
  logic [QuotW-1:0] quot1_q;
  logic [QuotW-1:0] quot2_q;
  logic [AccW:0] rem1_shift;
  logic [AccW:0] rem2_shift;

  function automatic logic [MetricW-1:0] clamp_metric(
      input logic [QuotW-1:0] quot, input logic signed [AccW-1:0] corr, input logic [AccW-1:0] den);
    if (corr <= 0 || den == '0) begin
      return '0;
    end else if (quot[QuotW-1]) begin
      return '1;
    end
    return quot[MetricW-1:0];
  endfunction

  // step 1 compares the numerator itself, later steps the doubled rest
  assign rem1_shift = (div_q <= DivCountW'(1)) ? rem1_q : rem1_q << 1;
  assign rem2_shift = (div_q <= DivCountW'(1)) ? rem2_q : rem2_q << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= DEC_IDLE;
      flight_q     <= '0;
      car_q        <= '0;
      issued_q     <= '0;
      bin_q        <= '0;
      active_q     <= '0;
      prod_valid_q <= 1'b0;
      soft_valid_q <= 1'b0;
      pick_q       <= '0;
      best1_q      <= '0;
      best2_q      <= '0;
      best1_corr_q <= '0;
      best2_corr_q <= '0;
      div_q        <= '0;
      rem1_q       <= '0;
      rem2_q       <= '0;
      quot1_q      <= '0;
      quot2_q      <= '0;
    end else begin
      flight_q     <= {flight_q[0], rd_valid_o};
      prod_valid_q <= rd_valid_i && (active_q != '0);
      soft_valid_q <= prod_valid_q;
      if (rd_valid_i && active_q != ActiveW'(MssBits)) begin
        active_q <= active_q + 1'b1;
      end
      case (state_q)
        DEC_IDLE: begin
          if (start_i) begin
            state_q  <= DEC_STREAM;
            car_q    <= '0;
            bin_q    <= Log2N'(shift_i) - Log2N'(CenterBin);
            active_q <= '0;
            issued_q <= '0;
          end
        end
        DEC_STREAM: begin
          if (walking) begin
            car_q <= car_q + 1'b1;
            bin_q <= bin_q + 1'b1;
            if (cds_bit_i && issued_q != ActiveW'(MssBits)) begin
              issued_q <= issued_q + 1'b1;
            end
          end else if (walk_done && flight_q == '0 && !rd_valid_i && !prod_valid_q &&
                       !soft_valid_q) begin
            state_q <= DEC_PICK;
            pick_q  <= '0;
          end
        end
        DEC_PICK: begin
          if (pick_q < PickCountW'(S1Count)) begin
            if (pick_q == '0 || corr1_q[pick_q[2:0]] > best1_corr_q) begin
              best1_q      <= pick_q[2:0];
              best1_corr_q <= corr1_q[pick_q[2:0]];
            end
          end
          if (pick_q == '0 || corr2_q[pick_q[3:0]] > best2_corr_q) begin
            best2_q      <= pick_q[3:0];
            best2_corr_q <= corr2_q[pick_q[3:0]];
          end
          pick_q <= pick_q + 1'b1;
          if (pick_q == PickCountW'(S2Count - 1)) begin
            state_q <= DEC_DIVIDE;
            div_q   <= '0;
          end
        end
        DEC_DIVIDE: begin
          if (div_q == '0) begin
            rem1_q  <= (AccW + 1)'(best1_corr_q[AccW-1] ? '0 : best1_corr_q);
            rem2_q  <= (AccW + 1)'(best2_corr_q[AccW-1] ? '0 : best2_corr_q);
            quot1_q <= '0;
            quot2_q <= '0;
          end
          div_q <= div_q + 1'b1;
          if (div_q != '0) begin
            if (rem1_shift >= (AccW + 1)'(den1_q)) begin
              rem1_q  <= rem1_shift - (AccW + 1)'(den1_q);
              quot1_q <= {quot1_q[QuotW-2:0], 1'b1};
            end else begin
              rem1_q  <= rem1_shift;
              quot1_q <= {quot1_q[QuotW-2:0], 1'b0};
            end
            if (rem2_shift >= (AccW + 1)'(den2_q)) begin
              rem2_q  <= rem2_shift - (AccW + 1)'(den2_q);
              quot2_q <= {quot2_q[QuotW-2:0], 1'b1};
            end else begin
              rem2_q  <= rem2_shift;
              quot2_q <= {quot2_q[QuotW-2:0], 1'b0};
            end
          end
          if (div_q == DivCountW'(DivSteps)) begin
            state_q <= DEC_DONE;
          end
        end
        default: begin
          state_q <= DEC_IDLE;
        end
      endcase
      if (flush_i) begin
        state_q <= DEC_IDLE;
      end
    end
  end

  assign done_o      = (state_q == DEC_DONE);
  assign s1_o        = best1_q;
  assign s2_o        = best2_q;
  assign s1_metric_o = clamp_metric(quot1_q, best1_corr_q, den1_q);
  assign s2_metric_o = clamp_metric(quot2_q, best2_corr_q, den2_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(start_when_idle, start_i |-> state_q == DEC_IDLE)
  `ZB_ASSERT(returns_only_while_streaming, rd_valid_i |-> state_q == DEC_STREAM)
  `ZB_ASSERT_KNOWN(done_known, done_o)

endmodule
