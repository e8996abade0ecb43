// =============================================================================
// zb_eq_err_power.sv : symbol error power and noise variance
// =============================================================================

module zb_eq_err_power
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [     StepW-1:0] step_i,
    input  logic                         hold_noise_i,
    input  logic        [      PowW-1:0] cfg_noise_var_i,
    // no symbol open and no cell presented
    input  logic                         quiet_i,
    // marker taken that does not enter the pipeline
    input  logic                         forget_i,
    // equalized cell
    input  logic                         in_valid_i,
    input  zb_const_e                    in_cons_i,
    input  logic                         in_close_i,       // last cell or closing beat
    input  logic                         in_empty_i,       // marker beat, no cell
    input  logic        [      SymW-1:0] in_sym_idx_i,
    input  logic        [      FrmW-1:0] in_frame_idx_i,
    input  logic signed [        YW-1:0] in_y_re_i,
    input  logic signed [        YW-1:0] in_y_im_i,
    input  logic signed [    LevelW-1:0] in_level_re_i,
    input  logic signed [    LevelW-1:0] in_level_im_i,
    input  logic signed [      RotW-1:0] in_re_i,
    input  logic signed [      RotW-1:0] in_im_i,
    input  logic signed [        HW-1:0] in_h_re_i,
    input  logic signed [        HW-1:0] in_h_im_i,
    // symbol report
    output logic                         err_valid_o,
    output zb_err_t                      err_o,
    // noise for the next symbol
    output logic        [      PowW-1:0] noise_var_o,
    output logic        [RecipMantW-1:0] noise_mant_o,
    output logic        [ RecipExpW-1:0] noise_exp_o,
    output logic                         measured_o,
    // shared reciprocal, owned while busy
    output logic                         recip_valid_o,
    output logic        [  RecipInW-1:0] recip_value_o,
    input  logic                         recip_valid_i,
    input  logic        [RecipMantW-1:0] recip_mant_i,
    input  logic        [ RecipExpW-1:0] recip_exp_i,
    output logic                         busy_o,
    output logic                         done_o
);

  `include "zb_assert.svh"

  localparam int YAlign = XhFracW - YFracW;
  localparam int DyW = YW + YAlign + 1;
  localparam int PowerShift = 2 * XhFracW - PowerTermFracW;
  localparam int TermW = 2 * DyW + 1 - PowerShift;
  localparam int HxFullW = HW + XhW + 1;
  localparam int HxShift = XhFracW - RotFracW;
  localparam int HxW = HxFullW - HxShift;
  localparam int DiffW = HxW + 1;
  localparam int SquareW = 2 * DiffW + 1;
  localparam int NoiseShift = 2 * RotFracW;
  localparam int NoiseTermW = SquareW - NoiseShift;
  localparam int MeanFullW = NoiseAccW + RecipMantW;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SELECT = 3'd1,
    ST_COUNT  = 3'd2,
    ST_MEAN   = 3'd3,
    ST_START  = 3'd4,
    ST_NOISE  = 3'd5
  } state_e;

  typedef struct packed {
    logic            decided;
    logic            close;
    logic            marker;
    logic [SymW-1:0] sym_idx;
    logic [FrmW-1:0] frame_idx;
  } mark_t;

  logic tick;
  logic channel_zero;

  assign tick = (step_i == StepLast);

  // A cell flagged by the channel estimator has H = 0 and holds no decision.
  assign channel_zero = (in_h_re_i == '0) && (in_h_im_i == '0);

  // ===========================================================================
  // Shared multipliers
  // ===========================================================================
  // The channel product takes window 1 steps 1 to 3 and window 2 step 0. The
  // two squarers take window 1 steps 1 and 2 and window 2 step 3.
  logic signed [     HW-1:0] chan_left;
  logic signed [    XhW-1:0] chan_right;
  logic signed [HxFullW-1:0] chan;
  logic signed [  DiffW-1:0] square_a_in;
  logic signed [  DiffW-1:0] square_b_in;
  logic signed [SquareW-1:0] square_a;
  logic signed [SquareW-1:0] square_b;

  // one row per magnitude bit with only the bits below it, half a multiply
  function automatic logic [SquareW-1:0] square(input logic signed [DiffW-1:0] value);
    logic [  DiffW-1:0] magnitude;
    logic [SquareW-1:0] sum;
    magnitude = value[DiffW-1] ? $unsigned(-value) : $unsigned(value);
    sum = '0;
    for (int i = 0; i < DiffW; i++) begin
      sum[2*i] = magnitude[i];
    end
    for (int i = 1; i < DiffW; i++) begin
      sum = sum + ((SquareW'(magnitude & DiffW'((1 << i) - 1)) << (i + 1))
                & {SquareW{magnitude[i]}});
    end
    return sum;
  endfunction

  assign chan     = HxFullW'(chan_left) * HxFullW'(chan_right);
  assign square_a = square(square_a_in);
  assign square_b = square(square_b_in);

  // ===========================================================================
  // Window 1: hard point, error and signal terms, channel times hard point
  // ===========================================================================
  logic        [LevelStepW-1:0] level_step_value;
  logic signed [       XhW-1:0] xh_re_q;
  logic signed [       XhW-1:0] xh_im_q;
  logic signed [       DyW-1:0] dy_re;
  logic signed [       DyW-1:0] dy_im;
  logic        [       2*DyW:0] pair_power;
  logic        [     TermW-1:0] err_term_early_q;
  logic        [     TermW-1:0] sig_term_early_q;
  logic signed [   HxFullW-1:0] chan_first_q;
  logic signed [   HxFullW-1:0] hx_re_full;
  logic signed [       HxW-1:0] hx_re_early_q;

  assign level_step_value = level_step(in_cons_i);
  assign dy_re = (DyW'(in_y_re_i) <<< YAlign) - DyW'(xh_re_q);
  assign dy_im = (DyW'(in_y_im_i) <<< YAlign) - DyW'(xh_im_q);
  assign pair_power = (2 * DyW + 1)'(square_a + square_b);
  assign hx_re_full = chan_first_q - chan + HxFullW'(1 << (HxShift - 1));

  always_ff @(posedge clk_i) begin
    case (step_i)
      2'd0: begin
        xh_re_q <= XhW'(in_level_re_i) * $signed(XhW'(level_step_value));
        xh_im_q <= XhW'(in_level_im_i) * $signed(XhW'(level_step_value));
      end
      2'd1: begin
        chan_first_q <= chan;
        err_term_early_q <= TermW'((pair_power + (2 * DyW + 1)'(1 << (PowerShift - 1))) >> PowerShift);
      end
      2'd2: begin
        hx_re_early_q <= HxW'(hx_re_full >>> HxShift);
        sig_term_early_q <= TermW'((pair_power + (2 * DyW + 1)'(1 << (PowerShift - 1))) >> PowerShift);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Window 2: channel times hard point (imaginary part) and noise term
  // ===========================================================================
  logic                      w2_valid_q;
  mark_t                     w2_mark_q;
  logic        [  TermW-1:0] w2_err_term_q;
  logic        [  TermW-1:0] w2_sig_term_q;
  logic signed [    XhW-1:0] w2_xh_re_q;
  logic signed [     HW-1:0] w2_h_im_q;
  logic signed [   RotW-1:0] w2_re_q;
  logic signed [   RotW-1:0] w2_im_q;
  logic signed [    HxW-1:0] w2_hx_re_q;
  logic signed [HxFullW-1:0] w2_chan_first_q;
  logic signed [HxFullW-1:0] hx_im_full;
  logic signed [    HxW-1:0] hx_im_q;
  logic signed [  DiffW-1:0] d_re;
  logic signed [  DiffW-1:0] d_im;
  logic        [SquareW-1:0] d_square;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_valid_q <= 1'b0;
    end else if (tick) begin
      w2_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      w2_mark_q <= '{
          decided: decided(in_cons_i) && !in_empty_i && !channel_zero,
          close: in_close_i,
          marker: in_empty_i,
          sym_idx: in_sym_idx_i,
          frame_idx: in_frame_idx_i
      };
      w2_err_term_q <= err_term_early_q;
      w2_sig_term_q <= sig_term_early_q;
      w2_xh_re_q <= xh_re_q;
      w2_h_im_q <= in_h_im_i;
      w2_re_q <= in_re_i;
      w2_im_q <= in_im_i;
      w2_hx_re_q <= hx_re_early_q;
      w2_chan_first_q <= chan;
    end
  end

  assign hx_im_full = w2_chan_first_q + chan + HxFullW'(1 << (HxShift - 1));

  always_ff @(posedge clk_i) begin
    if (step_i == 2'd0) begin
      hx_im_q <= HxW'(hx_im_full >>> HxShift);
    end
  end

  assign d_re = DiffW'(w2_re_q) - DiffW'(w2_hx_re_q);
  assign d_im = DiffW'(w2_im_q) - DiffW'(hx_im_q);
  assign d_square = square_a + square_b + SquareW'(1 << (NoiseShift - 1));

  always_comb begin
    case (step_i)
      2'd0: begin
        chan_left  = w2_h_im_q;
        chan_right = w2_xh_re_q;
      end
      2'd1: begin
        chan_left  = in_h_re_i;
        chan_right = xh_re_q;
      end
      2'd2: begin
        chan_left  = in_h_im_i;
        chan_right = xh_im_q;
      end
      default: begin
        chan_left  = in_h_re_i;
        chan_right = xh_im_q;
      end
    endcase
  end

  always_comb begin
    case (step_i)
      2'd1: begin
        square_a_in = DiffW'(dy_re);
        square_b_in = DiffW'(dy_im);
      end
      2'd2: begin
        square_a_in = DiffW'(xh_re_q);
        square_b_in = DiffW'(xh_im_q);
      end
      default: begin
        square_a_in = d_re;
        square_b_in = d_im;
      end
    endcase
  end

  // ===========================================================================
  // Window 3: terms of one cell, one clock
  // ===========================================================================
  logic                   term_valid_q;
  mark_t                  term_mark_q;
  logic  [     TermW-1:0] err_term_q;
  logic  [     TermW-1:0] sig_term_q;
  logic  [NoiseTermW-1:0] noise_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= tick && w2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick) begin
      term_mark_q  <= w2_mark_q;
      err_term_q   <= w2_err_term_q;
      sig_term_q   <= w2_sig_term_q;
      noise_term_q <= NoiseTermW'(d_square >> NoiseShift);
    end
  end

  // stage 4, sums
  logic   [        PowW:0] err_next;
  logic   [        PowW:0] sig_next;
  logic   [   NoiseAccW:0] noise_next;
  logic   [    CountW-1:0] count_next;
  logic   [      PowW-1:0] err_acc_q;
  logic   [      PowW-1:0] sig_acc_q;
  logic   [ NoiseAccW-1:0] noise_acc_q;
  logic   [    CountW-1:0] count_acc_q;

  // noise sequencer
  state_e                  state_q;
  logic   [ NoiseAccW-1:0] noise_total_q;
  logic   [    CountW-1:0] count_total_q;
  logic                    measured_q;
  logic   [      PowW-1:0] noise_var_q;
  logic   [RecipMantW-1:0] noise_mant_q;
  logic   [ RecipExpW-1:0] noise_exp_q;
  logic   [ MeanFullW-1:0] mean_full_q;
  logic   [ RecipExpW-1:0] mean_exp_q;
  logic   [   MeanFullW:0] mean_shifted;
  logic                    recip_valid;
  logic   [RecipMantW-1:0] recip_mant;
  logic   [ RecipExpW-1:0] recip_exp;
  logic                    use_count;
  logic                    close;
  logic                    forget;
  logic                    reselect;

  // ===========================================================================
  // Symbol sums
  // ===========================================================================
  assign close  = term_valid_q && term_mark_q.close;

  // A marker ends the frame early, and the cells after it can come from a new
  // acquisition, so the noise variance returns to the host value.
  assign forget = forget_i || (term_valid_q && term_mark_q.marker);

  always_comb begin
    err_next   = (PowW + 1)'(err_acc_q);
    sig_next   = (PowW + 1)'(sig_acc_q);
    noise_next = (NoiseAccW + 1)'(noise_acc_q);
    count_next = count_acc_q;
    if (term_valid_q && term_mark_q.decided) begin
      err_next   = err_next + (PowW + 1)'(err_term_q);
      sig_next   = sig_next + (PowW + 1)'(sig_term_q);
      noise_next = noise_next + (NoiseAccW + 1)'(noise_term_q);
      count_next = count_next + 1'b1;
    end
    if (err_next[PowW]) begin
      err_next = {1'b0, {PowW{1'b1}}};
    end
    if (sig_next[PowW]) begin
      sig_next = {1'b0, {PowW{1'b1}}};
    end
    if (noise_next[NoiseAccW]) begin
      noise_next = {1'b0, {NoiseAccW{1'b1}}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q     <= '0;
      sig_acc_q     <= '0;
      noise_acc_q   <= '0;
      count_acc_q   <= '0;
      err_valid_o   <= 1'b0;
      err_o         <= '0;
      noise_total_q <= '0;
      count_total_q <= '0;
    end else begin
      err_valid_o <= close;
      if (close) begin
        err_acc_q       <= '0;
        sig_acc_q       <= '0;
        noise_acc_q     <= '0;
        count_acc_q     <= '0;
        err_o.err       <= err_next[PowW-1:0];
        err_o.sig       <= sig_next[PowW-1:0];
        err_o.cells     <= count_next;
        err_o.sym_idx   <= term_mark_q.sym_idx;
        err_o.frame_idx <= term_mark_q.frame_idx;
        noise_total_q   <= noise_next[NoiseAccW-1:0];
        count_total_q   <= forget ? '0 : count_next;
      end else begin
        err_acc_q   <= err_next[PowW-1:0];
        sig_acc_q   <= sig_next[PowW-1:0];
        noise_acc_q <= noise_next[NoiseAccW-1:0];
        count_acc_q <= count_next;
      end
      if (forget && !close) begin
        count_total_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Noise sequencer
  // ===========================================================================
  // Between symbols a changed host value is taken at once while the host
  // value is in use, so the first symbol never runs on a stale register.
  assign reselect = quiet_i && (hold_noise_i || !measured_q) && (cfg_noise_var_i != noise_var_q);
  assign use_count = !hold_noise_i && (count_total_q != '0);
  assign recip_valid_o = (state_q == ST_SELECT && use_count) || (state_q == ST_START);
  assign recip_value_o = (state_q == ST_SELECT) ? RecipInW'(count_total_q) : noise_var_q;
  assign recip_valid = recip_valid_i;
  assign recip_mant = recip_mant_i;
  assign recip_exp = recip_exp_i;


  assign mean_shifted = ((MeanFullW + 1)'(mean_full_q)
                      + ((MeanFullW + 1)'(1) << (RecipMantW + int'(mean_exp_q) - 1)))
                      >> (RecipMantW + int'(mean_exp_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_SELECT;
      measured_q   <= 1'b0;
      noise_var_q  <= '0;
      noise_mant_q <= '0;
      noise_exp_q  <= '0;
      mean_full_q  <= '0;
      mean_exp_q   <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (close || forget || reselect) begin
            state_q <= ST_SELECT;
          end
          if (forget) begin
            measured_q <= 1'b0;
          end
        end
        ST_SELECT: begin
          if (use_count) begin
            state_q <= ST_COUNT;
          end else begin
            if (hold_noise_i || !measured_q) begin
              noise_var_q <= cfg_noise_var_i;
            end
            state_q <= ST_START;
          end
        end
        ST_COUNT: begin
          if (recip_valid) begin
            mean_full_q <= MeanFullW'(noise_total_q) * MeanFullW'(recip_mant);
            mean_exp_q  <= recip_exp;
            state_q     <= ST_MEAN;
          end
        end
        ST_MEAN: begin
          noise_var_q <= (mean_shifted > (MeanFullW + 1)'({PowW{1'b1}})) ? {PowW{1'b1}} :
              mean_shifted[PowW-1:0];
          measured_q <= 1'b1;
          state_q <= ST_START;
        end
        ST_START: begin
          state_q <= ST_NOISE;
        end
        ST_NOISE: begin
          if (recip_valid) begin
            noise_mant_q <= recip_mant;
            noise_exp_q  <= recip_exp;
            done_o       <= 1'b1;
            state_q      <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy_o       = (state_q != ST_IDLE);
  assign measured_o   = measured_q;
  assign noise_var_o  = noise_var_q;
  assign noise_mant_o = noise_mant_q;
  assign noise_exp_o  = noise_exp_q;

  `ZB_ASSERT_NEVER(err_power_close_busy, close && busy_o)
  `ZB_ASSERT_NEVER(err_power_forget_busy, forget && busy_o)
  `ZB_ASSERT_NEVER(err_power_forget_in_flight, forget_i && (w2_valid_q || term_valid_q))
  `ZB_ASSERT_NEVER(err_power_cell_busy, in_valid_i && state_q inside {ST_COUNT, ST_MEAN})
  `ZB_ASSERT_KNOWN(err_power_valid_known, err_valid_o)

endmodule
