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

  localparam int SlotW = 17;

  // ===========================================================================
  // Guard search
  // ===========================================================================
  logic                      search_start;
  logic                      search_abort;
  logic                      guard_done;
  zb_guard_res_t             guard_res;
  logic          [SidxW-1:0] first_start;
  logic          [SlotW-1:0] symbol_len;

  // a stop in the cycle of a start wins
  assign search_start = acq_start_i && !timer_stop_i;
  assign search_abort = timer_stop_i;

  zb_guard_corr u_guard_corr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .td_valid_i   (td_valid_i),
      .td_i         (td_i),
      .start_i      (search_start),
      .abort_i      (search_abort),
      .guard_syms_i (cfg_i.guard_syms),
      .p1_i         (acq_p1_i),
      .done_o       (guard_done),
      .result_o     (guard_res),
      .first_start_o(first_start),
      .symbol_len_o (symbol_len)
  );

  assign guard_valid_o = guard_done;
  assign guard_o = guard_res;

  // ===========================================================================
  // Symbol timer
  // ===========================================================================
  zb_symbol_timer u_symbol_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .td_valid_i   (td_valid_i),
      .td_idx_i     (td_i.idx),
      .start_i      (guard_done && guard_res.found),
      .first_start_i(first_start),
      .symbol_len_i (symbol_len),
      .stop_i       (timer_stop_i || acq_start_i),
      .plan_valid_i (plan_valid_i),
      .plan_ready_o (plan_ready_o),
      .plan_i       (plan_i),
      .tick_valid_o (tick_valid_o),
      .tick_o       (tick_o),
      .win_valid_o  (win_valid_o),
      .win_o        (win_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic             td_seen_q;
  logic [SidxW-1:0] td_last_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_seen_q     <= 1'b0;
      td_last_idx_q <= '0;
    end else if (td_valid_i) begin
      td_seen_q     <= 1'b1;
      td_last_idx_q <= td_i.idx;
    end
  end

  `ZB_ASSERT(td_idx_step, td_valid_i && td_seen_q |-> td_i.idx == td_last_idx_q + 1'b1)
`endif

  `ZB_ASSERT(td_spacing, td_valid_i |=> !td_valid_i [* 4])
  // a stop or a new acquisition may withdraw the offered descriptor
  `ZB_ASSERT(
      plan_hold,
      plan_valid_i && !plan_ready_o && !timer_stop_i && !acq_start_i |=> plan_valid_i && $stable
      (plan_i))
  `ZB_ASSERT_KNOWN(guard_valid_known, guard_valid_o)
  `ZB_ASSERT_KNOWN(plan_ready_known, plan_ready_o)

endmodule
