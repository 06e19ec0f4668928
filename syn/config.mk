# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# =============================================================================

# The project root is taken when this file is first read, before the flow includes others
ifeq ($(SGB_ROOT),)
SGB_ROOT                  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export SGB_ROOT

export PLATFORM            = asap7
export DESIGN_NAME        ?= sgb_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export SGB_LANES          ?= 4
export SGB_INSTRUMENTS    ?= 256

export VERILOG_FILES       = $(shell sed -e '/^\s*\#/d' -e '/^\s*$$/d' -e 's|^|$(SGB_ROOT)/|' \
                               $(SGB_ROOT)/rtl/sgb.f)
export VERILOG_INCLUDE_DIRS = $(SGB_ROOT)/rtl
export VERILOG_TOP_PARAMS  = LANES $(SGB_LANES) INSTRUMENTS $(SGB_INSTRUMENTS)
export SDC_FILE            = $(SGB_ROOT)/syn/constraints.sdc

# A layout piece reads the modules in SGB_CUT as black boxes and cuts their instances
# out of the top module
export SGB_CUT            ?=
ifneq ($(strip $(SGB_CUT)),)
export SYNTH_BLACKBOXES       = $(SGB_CUT)
export SYNTH_CANONICALIZE_TCL = $(SGB_ROOT)/syn/cut.tcl
endif

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
# Every module keeps its hierarchy, so that syn/report.py can give cells, area and
# paths by unit. The platform's default keeps only modules above 1,000 gates, and with
# the decoders flattened into them the program tables did not map within 30 minutes.
export SYNTH_HIERARCHICAL  = 1
export SYNTH_MINIMUM_KEEP_SIZE =
export ADDER_MAP_FILE      :=

export MACRO_NAMES         = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 \
                             fakeram_32x46 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The macro placer keeps this distance (x, y) between macros and from the die edge,
# and standard cells are kept out of a narrower ring around each macro. With 2 um
# for both, the four node-bank macros of sgb_tree_level lay side by side against the
# die edge with no free column between them, and hold buffers on the pins behind them
# found no site in CTS (DPL-0036). The vertical distance stays at 2 um, because the
# 84 um tall node and threshold macros with 5 um above and below do not fit the core
# of sgb_decision.
export MACRO_PLACE_HALO    = 5 2
export MACRO_BLOCKAGE_HALO = 2
export GDS_ALLOW_EMPTY     = fake.*

# CTS builds the macro clock pins a tree of their own and then balances it with the
# register tree (insertion delay on, the tool's default). With -no_insertion_delay the
# balancing step is skipped, and the register clock arrivals of sgb_tree_level spread
# further apart.
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets

# Pins go on two layer pairs at every track, so that cells and macros size the die
# and not the pins. On M4 and M5 alone at two tracks, sgb_feature_unit.rest needed a
# die of 4 % utilization for its 10,832 pins.
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# Detailed routing stops after 40 iterations instead of 64. The eight layouts of revisions
# 6f558cc and 44a5a65 that routed without violations did so within ten. With a pin on
# every track, sgb_feature_unit.rest kept one short beside its edge pins from the 15th
# iteration on and then spent more than ten minutes on one thread in the 53rd; with the
# limit such a layout ends with its violations in the DRC report and its timing read
# after routing.
export DETAILED_ROUTE_END_ITERATION = 40

export CORE_UTILIZATION   ?= 40
export PLACE_DENSITY      ?= 0.55

# Hold is repaired after CTS and again after global routing, to this target (ps).
# The checks of make pnr are the SDC's.
export HOLD_SLACK_MARGIN       = 10
export SGB_HOLD_BUFFER_PERCENT ?=
export SGB_ROUTING_ADJUSTMENT  ?=
export PRE_CTS_TCL             = $(SGB_ROOT)/syn/pnr_unit.tcl
export PRE_GLOBAL_ROUTE_TCL    = $(SGB_ROOT)/syn/pnr_unit.tcl

# Register and macro clock arrival after CTS, for syn/pnr_report.py
export POST_CTS_TCL            = $(SGB_ROOT)/syn/pnr_cts.tcl

# Slack by corner and unrouted nets, for syn/pnr_report.py
export POST_FINAL_REPORT_TCL   = $(SGB_ROOT)/syn/pnr_final.tcl
