// =============================================================================
// zb_fft.sv : memory-based radix-4 FFT, collect, compute and unload
// =============================================================================

module zb_fft
  import zb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        td_valid_i,
    input  zb_td_t      td_i,
    input  logic        win_valid_i,
    input  zb_win_cmd_t win_i,
    // compute of collected symbols waits while hold is set
    input  logic        hold_i,
    // discard collected symbols not yet computed
    input  logic        drop_i,
    // frame ended early, an end-of-frame marker follows the last symbol
    input  logic        eof_i,
    // carrier stream
    output logic        fd_valid_o,
    input  logic        fd_ready_i,
    output zb_fd_beat_t fd_o,
    // events
    output logic        overflow_o,
    output logic        sat_o
);

`include "zb_assert.svh"

  assign fd_valid_o = 1'b0;
  assign fd_o = '0;
  assign overflow_o = 1'b0;
  assign sat_o = 1'b0;

endmodule
