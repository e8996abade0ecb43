// =============================================================================
// zb_p1_detect.sv : P1 correlator, aux transform and S1/S2 decoder
// =============================================================================

module zb_p1_detect
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  zb_cfg_t                  cfg_i,
    input  logic                     tbl_wr_valid_i,
    input  zb_tbl_wr_t               tbl_wr_i,
    input  logic                     td_valid_i,
    input  zb_td_t                   td_i,
    // correlator armed by the frame controller
    input  logic                     search_en_i,
    // fractional offset at the correlation peak
    output logic                     frac_valid_o,
    output logic signed [PhaseW-1:0] frac_o,
    // decode result, one per detected peak
    output logic                     p1_valid_o,
    output zb_p1_res_t               p1_o
);

`include "zb_assert.svh"

  assign frac_valid_o = 1'b0;
  assign frac_o = '0;
  assign p1_valid_o = 1'b0;
  assign p1_o = '0;

endmodule
