// =============================================================================
// zb_out_stage_formal.sv : beat hold and termination harness of zb_out_stage
// =============================================================================

module zb_out_stage_formal
  import zb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         dp_rst_i,
    input logic         in_valid_i,
    input zb_out_data_t in_data_i,
    input zb_out_user_t in_user_i,
    input logic         in_last_i,
    input logic         out_ready_i
);

  localparam int BeatW = $bits(zb_out_data_t) + $bits(zb_out_user_t) + 1;

  logic         in_ready;
  logic         out_valid;
  zb_out_data_t out_data;
  zb_out_user_t out_user;
  logic         out_last;

  zb_out_stage u_out_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dp_rst_i   (dp_rst_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .in_user_i  (in_user_i),
      .in_last_i  (in_last_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .out_user_o (out_user),
      .out_last_o (out_last)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Previous clock
  // ===========================================================================
  logic [BeatW-1:0] beat;
  logic [BeatW-1:0] beat_q;
  logic             stall_q;
  logic             dp_rst_q;
  logic             new_beat;
  logic             closed_q;

  assign beat     = {out_data, out_user, out_last};
  assign new_beat = out_valid && !stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q  <= 1'b0;
      dp_rst_q <= 1'b0;
      beat_q   <= '0;
      closed_q <= 1'b0;
    end else begin
      stall_q  <= out_valid && !out_ready_i;
      dp_rst_q <= dp_rst_i;
      beat_q   <= beat;
      // a last beat taken in soft reset ends the old traffic
      if (!dp_rst_i) begin
        closed_q <= 1'b0;
      end else if (out_valid && out_ready_i && out_last) begin
        closed_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_hold :
  assert property (@(posedge clk_i) !rst_ni || !stall_q || (out_valid && beat == beat_q));
  a_no_take_in_reset :
  assert property (@(posedge clk_i) !rst_ni || !(dp_rst_i && in_valid_i && in_ready));
  a_soft_term_only :
  assert property (@(posedge clk_i) !rst_ni || !(dp_rst_q && dp_rst_i && new_beat) ||
                   (out_last && out_user.aborted));
  a_quiet_after_term :
  assert property (@(posedge clk_i) !rst_ni || !(closed_q && dp_rst_i && out_valid));

  // a presented last beat closes its symbol, and once closed in soft reset no
  // symbol is open and no terminating beat is owed
  a_last_not_open :
  assert property (@(posedge clk_i) !rst_ni || !(out_valid && out_last) || !u_out_stage.open_q);
  a_term_not_open :
  assert property (@(posedge clk_i) !rst_ni || !u_out_stage.term_q ||
                   (!u_out_stage.open_q && !(out_valid && out_last)));
  a_closed_state :
  assert property (@(posedge clk_i) !rst_ni || !closed_q ||
                   (!u_out_stage.term_q && !u_out_stage.open_q));

endmodule
