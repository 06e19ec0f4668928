// =============================================================================
// sgb_assert.svh : assertion macros
// =============================================================================

`ifndef SGB_ASSERT_SVH
`define SGB_ASSERT_SVH

// Clocked concurrent assertion, disabled in reset. Synthesis drops them.
`ifndef SYNTHESIS
`define SGB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SGB_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define SGB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Clocked assertion that also holds in reset, for reset values of outputs. It
// starts at the second clock edge, because a reset that is already low when
// simulation starts reaches the flops only at the first edge.
`define SGB_ASSERT_ALWAYS(name, prop) \
  name : assert property (@(posedge clk_i) 1'b1 |=> (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`else
`define SGB_ASSERT(name, prop)
`define SGB_ASSERT_KNOWN(name, sig)
`define SGB_COVER(name, prop)
`define SGB_ASSERT_ALWAYS(name, prop)
`endif

`endif
