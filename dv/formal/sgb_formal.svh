// =============================================================================
// sgb_formal.svh : property and environment macros
// =============================================================================

`ifndef SGB_FORMAL_SVH
`define SGB_FORMAL_SVH

// One clocked expression per property, because the proof front end takes no
// implication or sequence operators. An implication is written as !a || b.
`define SGB_PROVE(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: property %s failed", `"name`");

// Checked in reset too
`define SGB_PROVE_IN_RESET(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
    else $error("%m: property %s failed", `"name`");

// Environment rules are assumptions in the proof and checks of the stimulus in
// simulation
`define SGB_ENV(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: environment rule %s broken", `"name`");

// States that the bound of a proof must reach
`define SGB_REACH(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Held in reset during the first cycle of a proof. Only the proof relies on
// this initial value, and the simulation drives its own reset.
`ifdef FORMAL
`define SGB_FORMAL_START \
  logic formal_started_q = 1'b0; \
  always_ff @(posedge clk_i) formal_started_q <= 1'b1; \
  always_comb if (!formal_started_q) assume (!rst_ni);
`else
`define SGB_FORMAL_START
`endif

`endif
