// =============================================================================
// zb_input_cond.sv : Farrow resampler and NCO derotator
// =============================================================================

module zb_input_cond
  import zb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // down-converter samples
    input  logic                   in_valid_i,
    input  zb_in_sample_t          in_sample_i,
    // steering, taken on the load strobes only
    input  logic [RatioW-1:0]      ratio_i,
    input  logic                   ratio_load_i,
    input  logic signed [NcoW-1:0] nco_freq_i,
    input  logic                   nco_load_i,
    // time-domain stream
    output logic                   td_valid_o,
    output zb_td_t                 td_o
);

`include "zb_assert.svh"

  assign td_valid_o = 1'b0;
  assign td_o = '0;

endmodule
