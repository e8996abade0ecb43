// =============================================================================
// zb_chan_est.sv : pilots, cell store, time and frequency interpolation
// =============================================================================

module zb_chan_est
  import zb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zb_cfg_t       cfg_i,
    input  logic          tbl_wr_valid_i,
    input  zb_tbl_wr_t    tbl_wr_i,
    // carrier stream
    input  logic          fd_valid_i,
    output logic          fd_ready_o,
    input  zb_fd_beat_t   fd_i,
    // differential sums for symbols without continual pilots
    output logic          diff_valid_o,
    output zb_diff_t      diff_o,
    // common phase per symbol
    input  logic          cpe_valid_i,
    input  zb_cpe_t       cpe_i,
    // cell stream
    output logic          cell_valid_o,
    input  logic          cell_ready_i,
    output zb_cell_beat_t cell_o
);

`include "zb_assert.svh"

  assign fd_ready_o = 1'b1;
  assign diff_valid_o = 1'b0;
  assign diff_o = '0;
  assign cell_valid_o = 1'b0;
  assign cell_o = '0;

endmodule
