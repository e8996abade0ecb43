// =============================================================================
// zb_guard_prefix.sv : mean path delay from the tracking bins
// =============================================================================

module zb_guard_prefix
  import zb_pkg::*;
  import zb_guard_pkg::*;
#(
    localparam int BinW = TermW + 7
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // sums cleared, window in evaluation voided
    input  logic                        clear_i,
    input  logic                        void_i,
    // bin reads of the tracking evaluation
    input  logic                        busy_i,
    input  logic        [TrackBinW-1:0] bin_i,
    input  logic signed [     BinW-1:0] re_i,
    input  logic signed [     BinW-1:0] im_i,
    input  logic        [GuardLenW-1:0] glen_i,
    // prefix mean against the slot boundary
    output logic                        valid_o,
    output logic signed [    MoveW-1:0] mean_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int Bins = 16;
  localparam int SumW = BinW + 4;
  localparam int RampW = SumW + 4;
  localparam int CentreW = SumW + 5;
  localparam int WeightW = SumW + 1;
  localparam int MomentW = CentreW + 1;
  localparam int LeakShift = 4;
  localparam int Weight0W = WeightW + LeakShift;
  localparam int Weight1W = MomentW + LeakShift;
  localparam int QuotW = 9;
  localparam int RemW = Weight1W + 4;
  localparam int ProdW = GuardLenW + QuotW;
  localparam int WindowsW = 5;
  localparam logic [WindowsW-1:0] NeedWindows = 5'd16;

  typedef enum logic [1:0] {
    PREFIX_IDLE,
    PREFIX_FOLD,
    PREFIX_DIV
  } prefix_state_e;

  // ===========================================================================
  // Bin sums of one window
  // ===========================================================================
  // Every bin is read first in bin order. The ramp sums the running totals,
  // so that sum (2i + 1) R(i) = 31 A - 2 ramp without a multiplier.
  logic        [ Bins-1:0] seen_q;
  logic                    busy_q;
  logic                    first;
  logic                    take;
  logic                    publish;
  logic        [ Bins-1:0] seen_base;
  logic signed [ SumW-1:0] total_re_q;
  logic signed [ SumW-1:0] total_im_q;
  logic signed [RampW-1:0] ramp_re_q;
  logic signed [RampW-1:0] ramp_im_q;
  logic signed [ SumW-1:0] total_re_next;
  logic signed [ SumW-1:0] total_im_next;
  logic signed [RampW-1:0] ramp_re_base;
  logic signed [RampW-1:0] ramp_im_base;

  // the sums of a window are kept until the next window begins
  assign first = busy_i && !busy_q;
  assign seen_base = first ? '0 : seen_q;
  assign take = busy_i && !seen_base[bin_i];
  assign publish = busy_q && !busy_i;
  assign total_re_next = (first ? '0 : total_re_q) + SumW'(re_i);
  assign total_im_next = (first ? '0 : total_im_q) + SumW'(im_i);
  assign ramp_re_base = first ? '0 : ramp_re_q;
  assign ramp_im_base = first ? '0 : ramp_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= '0;
      busy_q     <= 1'b0;
      total_re_q <= '0;
      total_im_q <= '0;
      ramp_re_q  <= '0;
      ramp_im_q  <= '0;
    end else begin
      busy_q <= busy_i && !void_i;
      if (take) begin
        seen_q     <= seen_base | (Bins'(1) << bin_i);
        total_re_q <= total_re_next;
        total_im_q <= total_im_next;
        ramp_re_q  <= ramp_re_base;
        ramp_im_q  <= ramp_im_base;
        if (bin_i != TrackBinW'(Bins - 1)) begin
          ramp_re_q <= ramp_re_base + RampW'(total_re_next);
          ramp_im_q <= ramp_im_base + RampW'(total_im_next);
        end
      end
    end
  end

  // ===========================================================================
  // Leaky sums and mean
  // ===========================================================================
  // One adder serves the fold of a window into the sums and the division,
  // a step a clock, because a window leaves hundreds of clocks before the
  // next. The moment uses sr Br + si Bi = 31 w0 - 2 (sr ramp_re + si ramp_im).
  localparam int AccW = RemW + 2;
  localparam int FoldW = 4;

  typedef enum logic [FoldW-1:0] {
    FOLD_RE,
    FOLD_IM,
    FOLD_LEAK0,
    FOLD_ADD0,
    FOLD_RAMP_RE,
    FOLD_RAMP_IM,
    FOLD_SCALE,
    FOLD_MOMENT,
    FOLD_LEAK1,
    FOLD_ADD1
  } fold_e;

  prefix_state_e                 state_q;
  fold_e                         fold_q;
  logic          [ Weight0W-1:0] sum0_q;
  logic signed   [ Weight1W-1:0] sum1_q;
  logic signed   [     AccW-1:0] acc_q;
  logic signed   [     AccW-1:0] hold0_q;
  logic signed   [     AccW-1:0] hold1_q;
  logic          [ WindowsW-1:0] windows_q;
  logic          [GuardLenW-1:0] glen_q;
  logic          [     RemW-1:0] rem_q;
  logic          [       RemW:0] den_q;
  logic          [          3:0] step_q;
  logic          [    ProdW-1:0] prod_q;
  logic          [    ProdW-1:0] part_q;
  logic                          valid_q;
  logic signed   [    MoveW-1:0] mean_q;
  logic signed   [     AccW-1:0] add_a;
  logic signed   [     AccW-1:0] add_b;
  logic                          add_sub;
  logic signed   [     AccW-1:0] add_sum;
  logic                          neg_re;
  logic                          neg_im;
  logic                          fit;

  assign neg_re = total_re_q[SumW-1];
  assign neg_im = total_im_q[SumW-1];

  always_comb begin
    add_a   = acc_q;
    add_b   = '0;
    add_sub = 1'b0;
    if (state_q == PREFIX_DIV) begin
      add_a   = $signed(AccW'(rem_q));
      add_b   = $signed(AccW'(den_q));
      add_sub = 1'b1;
    end else begin
      case (fold_q)
        FOLD_RE: begin
          add_a   = '0;
          add_b   = AccW'(total_re_q);
          add_sub = neg_re;
        end
        FOLD_IM: begin
          add_b   = AccW'(total_im_q);
          add_sub = neg_im;
        end
        FOLD_LEAK0: begin
          add_a   = $signed(AccW'(sum0_q));
          add_b   = $signed(AccW'(sum0_q >> LeakShift));
          add_sub = 1'b1;
        end
        FOLD_ADD0: begin
          add_b = hold0_q;
        end
        FOLD_RAMP_RE: begin
          add_a   = '0;
          add_b   = AccW'(ramp_re_q);
          add_sub = neg_re;
        end
        FOLD_RAMP_IM: begin
          add_b   = AccW'(ramp_im_q);
          add_sub = neg_im;
        end
        FOLD_SCALE: begin
          add_a   = hold0_q <<< 5;
          add_b   = hold0_q;
          add_sub = 1'b1;
        end
        FOLD_MOMENT: begin
          add_b   = hold1_q <<< 1;
          add_sub = 1'b1;
        end
        FOLD_LEAK1: begin
          add_a   = AccW'(sum1_q);
          add_b   = AccW'(sum1_q >>> LeakShift);
          add_sub = 1'b1;
        end
        default: begin
          add_b = hold1_q;
        end
      endcase
    end
  end

  assign add_sum = add_sub ? add_a - add_b : add_a + add_b;
  // the divisor fits the remainder while the difference is not negative
  assign fit = !add_sum[AccW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= PREFIX_IDLE;
      fold_q    <= FOLD_RE;
      sum0_q    <= '0;
      sum1_q    <= '0;
      acc_q     <= '0;
      hold0_q   <= '0;
      hold1_q   <= '0;
      windows_q <= '0;
      glen_q    <= '0;
      rem_q     <= '0;
      den_q     <= '0;
      step_q    <= '0;
      prod_q    <= '0;
      part_q    <= '0;
      valid_q   <= 1'b0;
      mean_q    <= '0;
    end else if (clear_i) begin
      state_q   <= PREFIX_IDLE;
      sum0_q    <= '0;
      sum1_q    <= '0;
      windows_q <= '0;
      valid_q   <= 1'b0;
    end else begin
      case (state_q)
        PREFIX_IDLE: begin
          fold_q <= FOLD_RE;
          if (publish) begin
            state_q <= PREFIX_FOLD;
            glen_q  <= glen_i;
          end
        end
        PREFIX_FOLD: begin
          acc_q  <= add_sum;
          fold_q <= fold_e'(fold_q + 1'b1);
          case (fold_q)
            FOLD_LEAK0: begin
              hold0_q <= acc_q;
            end
            FOLD_ADD0: begin
              sum0_q <= Weight0W'(add_sum);
            end
            FOLD_SCALE: begin
              hold1_q <= acc_q;
            end
            FOLD_LEAK1: begin
              hold1_q <= acc_q;
            end
            FOLD_ADD1: begin
              // The first quotient step tests 16 W1 against 512 W0, and a
              // quotient of 512 or more reads as 511.
              sum1_q  <= Weight1W'(add_sum);
              rem_q   <= add_sum[AccW-1] ? '0 : RemW'(add_sum) << 4;
              den_q   <= (RemW + 1)'(sum0_q) << QuotW;
              prod_q  <= '0;
              part_q  <= ProdW'(glen_q) << (QuotW - 1);
              step_q  <= '0;
              state_q <= PREFIX_DIV;
              if (windows_q != NeedWindows) begin
                windows_q <= windows_q + 1'b1;
              end
            end
            default: begin
            end
          endcase
        end
        default: begin
          // restoring division, one quotient bit a clock, with k * G formed
          // alongside from the same bits
          if (step_q == '0 && (den_q == '0 || fit)) begin
            prod_q <= (den_q == '0) ? '0 : (ProdW'(glen_q) << QuotW) - ProdW'(glen_q);
            step_q <= 4'(QuotW + 1);
          end else if (step_q == 4'(QuotW + 1)) begin
            state_q <= PREFIX_IDLE;
            mean_q  <= MoveW'(prod_q >> (QuotW - 1)) - MoveW'(glen_q);
            valid_q <= (windows_q == NeedWindows);
          end else begin
            if (step_q != '0 && fit) begin
              rem_q  <= RemW'(add_sum);
              prod_q <= prod_q + part_q;
            end
            if (step_q != '0) begin
              part_q <= part_q >> 1;
            end
            den_q  <= den_q >> 1;
            step_q <= step_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign valid_o = valid_q;
  assign mean_o  = mean_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(prefix_bins_in_order, take && !first |-> bin_i != '0)
  `ZB_ASSERT(prefix_windows_counted, windows_q <= NeedWindows)
  `ZB_ASSERT_KNOWN(prefix_valid_known, valid_o)

endmodule
