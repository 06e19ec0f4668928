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

// Handshake, result and flag checks of an FP unit (valid_i, valid_o, result_o, flags_o)
`define SGB_ASSERT_FP_RESULT(latency) \
  `SGB_ASSERT_KNOWN(a_valid_known, valid_i) \
  `SGB_ASSERT(a_result_known, valid_o |-> !$isunknown({result_o, flags_o})) \
  `SGB_ASSERT(a_latency, valid_o |-> $past(valid_i, latency)) \
  `SGB_ASSERT(a_issue_completes, valid_i |-> ##latency valid_o) \
  `SGB_ASSERT(a_default_nan, \
              valid_o && (result_o[30:23] == 8'hFF) && (result_o[22:0] != '0) \
              |-> (result_o == FP_QNAN)) \
  `SGB_ASSERT(a_invalid_gives_nan, valid_o && flags_o[4] |-> (result_o == FP_QNAN)) \
  `SGB_ASSERT(a_no_infinite_flag, valid_o |-> !flags_o[3]) \
  `SGB_ASSERT(a_overflow_inexact, valid_o && flags_o[2] |-> flags_o[0]) \
  `SGB_ASSERT(a_underflow_inexact, valid_o && flags_o[1] |-> flags_o[0])
`else
`define SGB_ASSERT(name, prop)
`define SGB_ASSERT_KNOWN(name, sig)
`define SGB_COVER(name, prop)
`define SGB_ASSERT_ALWAYS(name, prop)
`define SGB_ASSERT_FP_RESULT(latency)
`endif

`endif
