// =============================================================================
// zb_window_ctrl.sv : guard correlator, symbol timer and FFT windows
// =============================================================================

module zb_window_ctrl
  import zb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zb_cfg_t       cfg_i,
    input  logic          td_valid_i,
    input  zb_td_t        td_i,
    // acquisition from a decoded P1
    input  logic          acq_start_i,
    input  zb_p1_res_t    acq_p1_i,
    input  logic          timer_stop_i,
    output logic          guard_valid_o,
    output zb_guard_res_t guard_o,
    // symbol plan from the frame controller, one descriptor per slot
    input  logic          plan_valid_i,
    output logic          plan_ready_o,
    input  zb_sym_desc_t  plan_i,
    // slot boundaries
    output logic          tick_valid_o,
    output zb_tick_t      tick_o,
    // FFT windows
    output logic          win_valid_o,
    output zb_win_cmd_t   win_o
);

`include "zb_assert.svh"

  assign guard_valid_o = 1'b0;
  assign guard_o = '0;
  assign plan_ready_o = 1'b0;
  assign tick_valid_o = 1'b0;
  assign tick_o = '0;
  assign win_valid_o = 1'b0;
  assign win_o = '0;

endmodule
