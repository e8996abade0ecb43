// =============================================================================
// zb_out_stage.sv : m_axis register slice with soft-reset termination
// =============================================================================

module zb_out_stage
  import zb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // datapath held in soft reset
    input  logic         dp_rst_i,
    // from the equalizer
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  zb_out_data_t in_data_i,
    input  zb_out_user_t in_user_i,
    input  logic         in_last_i,
    // m_axis
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output zb_out_data_t out_data_o,
    output zb_out_user_t out_user_o,
    output logic         out_last_o
);

  `include "zb_assert.svh"

  logic         valid_q;
  zb_out_data_t data_q;
  zb_out_user_t user_q;
  logic         last_q;
  logic         open_q;  // a symbol has beats out but no tlast yet
  logic         term_q;  // terminating beat owed
  logic         take;
  logic         give;

  assign give = out_valid_o && out_ready_i;
  assign take = in_valid_i && in_ready_o;
  assign in_ready_o = !dp_rst_i && (!valid_q || out_ready_i) && !term_q;

  // beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      user_q  <= '0;
      last_q  <= 1'b0;
    end else if (take) begin
      valid_q <= 1'b1;
      data_q  <= in_data_i;
      user_q  <= in_user_i;
      last_q  <= in_last_i;
    end else if (term_q && (!valid_q || give)) begin
      // terminating beat repeats the tags of the symbol it closes
      valid_q            <= 1'b1;
      data_q             <= '0;
      user_q.aborted     <= 1'b1;
      user_q.csi         <= '0;
      user_q.csi_default <= 1'b0;
      last_q             <= 1'b1;
    end else if (give) begin
      valid_q <= 1'b0;
    end
  end

  // open symbol and owed terminating beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      term_q <= 1'b0;
    end else begin
      if (take) begin
        open_q <= !in_last_i;
      end
      if (dp_rst_i && (open_q || (valid_q && !last_q)) && !term_q && !(valid_q && user_q.aborted)) begin
        term_q <= 1'b1;
        open_q <= 1'b0;
      end else if (term_q && (!valid_q || give)) begin
        term_q <= 1'b0;
      end
    end
  end

  assign out_valid_o = valid_q;
  assign out_data_o  = data_q;
  assign out_user_o  = user_q;
  assign out_last_o  = last_q;

  `ZB_ASSERT_HOLD(out_stage_hold, out_valid_o, out_ready_i, {out_data_o, out_user_o, out_last_o})
  `ZB_ASSERT_NEVER(out_stage_take_in_reset, take && dp_rst_i)

endmodule
