// =============================================================================
// zb_frame_ctrl.sv : registers, tables, frame state machine and MER
// =============================================================================

module zb_frame_ctrl
  import zb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,     // register file and tables
    input  logic                dp_rst_ni,  // state machine, cleared by soft reset too
    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [3:0]          pstrb_i,
    input  logic [2:0]          pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,
    // configuration and tables
    output zb_cfg_t             cfg_o,
    output logic                tbl_wr_valid_o,
    output zb_tbl_wr_t          tbl_wr_o,
    output logic                soft_rst_o,
    // P1 detector
    output logic                search_en_o,
    input  logic                p1_valid_i,
    input  zb_p1_res_t          p1_i,
    // window control
    output logic                acq_start_o,
    output zb_p1_res_t          acq_p1_o,
    output logic                timer_stop_o,
    input  logic                guard_valid_i,
    input  zb_guard_res_t       guard_i,
    output logic                plan_valid_o,
    input  logic                plan_ready_i,
    output zb_sym_desc_t        plan_o,
    input  logic                tick_valid_i,
    input  zb_tick_t            tick_i,
    // pilot tracking
    output logic                int_valid_o,
    output logic signed [7:0]   int_off_o,
    // FFT
    output logic                fft_hold_o,
    output logic                fft_drop_o,
    output logic                fft_eof_o,
    input  logic                overflow_i,
    input  logic                sat_i,
    // equalizer
    input  logic                err_valid_i,
    input  zb_err_t             err_i
);

`include "zb_assert.svh"

  assign pready_o = 1'b1;
  assign prdata_o = '0;
  assign pslverr_o = 1'b0;
  assign irq_o = 1'b0;
  assign cfg_o = '0;
  assign tbl_wr_valid_o = 1'b0;
  assign tbl_wr_o = '0;
  assign soft_rst_o = 1'b0;
  assign search_en_o = 1'b0;
  assign acq_start_o = 1'b0;
  assign acq_p1_o = '0;
  assign timer_stop_o = 1'b0;
  assign plan_valid_o = 1'b0;
  assign plan_o = '0;
  assign int_valid_o = 1'b0;
  assign int_off_o = '0;
  assign fft_hold_o = 1'b0;
  assign fft_drop_o = 1'b0;
  assign fft_eof_o = 1'b0;

endmodule
