// =============================================================================
// zb_loop_steer.sv : NCO frequency word and resampler ratio
// =============================================================================

module zb_loop_steer
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     run_i,
    input  logic signed [  NcoW-1:0] cfg_nco_freq_i,
    input  logic        [RatioW-1:0] cfg_ratio_i,
    input  logic                     frac_valid_i,
    input  logic signed [PhaseW-1:0] frac_i,
    input  logic                     int_valid_i,
    input  logic signed [       7:0] int_off_i,
    input  logic                     slip_apply_i,
    input  logic signed [  NcoW-1:0] slip_step_i,
    input  logic                     tick_valid_i,
    input  logic signed [  NcoW-1:0] carrier_i,
    input  logic signed [RatioW-1:0] timing_i,
    output logic        [RatioW-1:0] ratio_o,
    output logic                     ratio_load_o,
    output logic signed [  NcoW-1:0] nco_freq_o,
    output logic                     nco_load_o
);

  `include "zb_assert.svh"

  localparam int FracShift = 6;
  localparam int IntShift = 22;

  // ===========================================================================
  // Run edge
  // ===========================================================================
  // Host words also load when the receiver starts, so a host need not pulse
  // the soft reset after writing them.
  logic run_q;
  logic run_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_i;
    end
  end

  assign run_rise = run_i && !run_q;

  // ===========================================================================
  // Corrections
  // ===========================================================================
  logic                   init_q;
  logic signed [NcoW-1:0] frac_acc_q;
  logic signed [NcoW-1:0] int_acc_q;
  logic                   int_pend_q;
  logic signed [     7:0] int_val_q;
  logic signed [NcoW-1:0] cfg_nco_q;
  logic signed [NcoW-1:0] carrier_used_q;
  logic                   loop_event;
  logic                   frac_event;
  logic                   int_event;
  logic                   cfg_event;
  logic                   nco_event;
  logic signed [NcoW-1:0] frac_next;
  logic signed [NcoW-1:0] int_next;

  assign frac_event = frac_valid_i;
  assign int_event = (tick_valid_i && int_pend_q) || slip_apply_i;
  assign cfg_event = tick_valid_i && (cfg_nco_freq_i != cfg_nco_q);
  assign loop_event = tick_valid_i && (carrier_i != carrier_used_q);
  assign nco_event = init_q || run_rise || frac_event || int_event || cfg_event || loop_event;
  assign frac_next = frac_acc_q + (frac_event ? (NcoW'(frac_i) <<< FracShift) : '0);
  assign int_next   = int_acc_q + ((tick_valid_i && int_pend_q) ? (NcoW'(int_val_q) <<< IntShift) : '0)
      + (slip_apply_i ? slip_step_i : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q         <= 1'b1;
      frac_acc_q     <= '0;
      int_acc_q      <= '0;
      int_pend_q     <= 1'b0;
      int_val_q      <= '0;
      cfg_nco_q      <= '0;
      carrier_used_q <= '0;
    end else begin
      init_q     <= 1'b0;
      frac_acc_q <= frac_next;
      int_acc_q  <= int_next;
      if (nco_event) begin
        cfg_nco_q      <= cfg_nco_freq_i;
        carrier_used_q <= carrier_i;
      end
      // an offset that arrives with a tick waits for the next one
      if (int_valid_i) begin
        int_pend_q <= 1'b1;
        int_val_q  <= int_off_i;
      end else if (tick_valid_i) begin
        int_pend_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic signed [  NcoW-1:0] nco_q;
  logic                     nco_load_q;
  logic        [RatioW-1:0] ratio_q;
  logic                     ratio_load_q;
  logic                     ratio_event;
  logic        [RatioW-1:0] ratio_target;

  assign ratio_target = cfg_ratio_i + timing_i;
  assign ratio_event  = init_q || run_rise || (tick_valid_i && (ratio_target != ratio_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q        <= '0;
      nco_load_q   <= 1'b0;
      ratio_q      <= '0;
      ratio_load_q <= 1'b0;
    end else begin
      nco_load_q   <= nco_event;
      ratio_load_q <= ratio_event;
      if (nco_event) begin
        nco_q <= cfg_nco_freq_i + frac_next + int_next + carrier_i;
      end
      if (ratio_event) begin
        ratio_q <= ratio_target;
      end
    end
  end

  assign nco_freq_o = nco_q;
  assign nco_load_o = nco_load_q;
  assign ratio_o = ratio_q;
  assign ratio_load_o = ratio_load_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(nco_stable, !nco_load_o |-> $stable(nco_freq_o))
  `ZB_ASSERT(ratio_stable, !ratio_load_o |-> $stable(ratio_o))
  `ZB_ASSERT_KNOWN(nco_load_known, nco_load_o)
  `ZB_ASSERT_KNOWN(ratio_load_known, ratio_load_o)
  `ZB_ASSERT(slip_at_tick, slip_apply_i |-> tick_valid_i)

endmodule
