// =============================================================================
// zb_pilot_track.sv : common phase, sampling offset and loop steering
// =============================================================================

module zb_pilot_track
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  zb_cfg_t                  cfg_i,
    input  logic                     tbl_wr_valid_i,
    input  zb_tbl_wr_t               tbl_wr_i,
    // carrier stream tap, never stalls the stream
    input  logic                     fd_valid_i,
    input  logic                     fd_ready_i,
    input  zb_fd_beat_t              fd_i,
    // differential sums of symbols without continual pilots
    input  logic                     diff_valid_i,
    input  zb_diff_t                 diff_i,
    // common phase per symbol
    output logic                     cpe_valid_o,
    output zb_cpe_t                  cpe_o,
    // acquisition offsets from the P1 detector
    input  logic                     frac_valid_i,
    input  logic signed [PhaseW-1:0] frac_i,
    input  logic                     int_valid_i,
    input  logic signed [7:0]        int_off_i,
    // slot boundaries
    input  logic                     tick_valid_i,
    input  zb_tick_t                 tick_i,
    // steering of input conditioning
    output logic [RatioW-1:0]        ratio_o,
    output logic                     ratio_load_o,
    output logic signed [NcoW-1:0]   nco_freq_o,
    output logic                     nco_load_o
);

`include "zb_assert.svh"

  assign cpe_valid_o = 1'b0;
  assign cpe_o = '0;
  assign ratio_o = '0;
  assign ratio_load_o = 1'b0;
  assign nco_freq_o = '0;
  assign nco_load_o = 1'b0;

endmodule
