// =============================================================================
// zb_eq_demap.sv : MMSE equalizer, CSI and max-log demapper
// =============================================================================

module zb_eq_demap
  import zb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zb_cfg_t       cfg_i,
    // cell stream
    input  logic          cell_valid_i,
    output logic          cell_ready_o,
    input  zb_cell_beat_t cell_i,
    // soft bits
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output zb_out_data_t  out_data_o,
    output zb_out_user_t  out_user_o,
    output logic          out_last_o,
    // per-symbol error power
    output logic          err_valid_o,
    output zb_err_t       err_o
);

`include "zb_assert.svh"

  assign cell_ready_o = 1'b1;
  assign out_valid_o = 1'b0;
  assign out_data_o = '0;
  assign out_user_o = '0;
  assign out_last_o = 1'b0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;

endmodule
