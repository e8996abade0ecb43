// =============================================================================
// zb_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef ZB_ASSERT_SVH
`define ZB_ASSERT_SVH

// Every macro samples on clk_i and, except ZB_ASSERT_RESET_LOW, is disabled
// while rst_ni is low, so a module that includes this file must have ports
// with exactly those names.
`ifdef SYNTHESIS

`define ZB_ASSERT(name, prop)
`define ZB_ASSERT_KNOWN(name, sig)
`define ZB_ASSERT_HOLD(name, valid, ready, data)
`define ZB_ASSERT_NEVER(name, cond)
`define ZB_ASSERT_RESET_LOW(name, sig)
`define ZB_COVER(name, prop)

`else

`define ZB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

`define ZB_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("assertion %m failed");

// a presented beat stays, unchanged, until it is accepted
`define ZB_ASSERT_HOLD(name, valid, ready, data) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> (valid) && $stable(data))) \
    else $error("assertion %m failed");

`define ZB_ASSERT_NEVER(name, cond) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!(cond))) \
    else $error("assertion %m failed");

// Low from the clock after rst_ni is sampled low until the synchronizer has
// released, two clocks after rst_ni. The first clock of a reset is skipped
// because a flop behind a synchronizer that powers up at 0 sees no reset edge
// in simulation.
`define ZB_ASSERT_RESET_LOW(name, sig) \
  name : assert property (@(posedge clk_i) !rst_ni |=> !(sig) ##1 !(sig)) \
    else $error("assertion %m failed");

`define ZB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`endif

`endif
