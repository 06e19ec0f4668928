# =============================================================================
# pnr_cts.tcl : clock arrival after CTS
# =============================================================================

source $::env(SGB_ROOT)/syn/clock_arrival.tcl
sgb_clock_arrival $::env(REPORTS_DIR)/4_clock_arrival.rpt
