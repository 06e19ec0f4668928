// =============================================================================
// sgb_lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The assertion macros disable on the synchronized reset, which is also the
// asynchronous reset of every flop. Only the assertions use it synchronously.
lint_off -rule SYNCASYNCNET

// The package lists every register window and format constant of the
// specification, and not every one of them is used by the RTL.
lint_off -rule UNUSEDPARAM -file "*/sgb_pkg.sv"
