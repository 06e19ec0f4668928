// =============================================================================
// sgb_lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The assertion macros disable on the reset that also clears the flops
// asynchronously (the port reset in the top level and the reset synchronizer,
// the synchronized reset everywhere else). Only the assertions use it
// synchronously.
lint_off -rule SYNCASYNCNET
