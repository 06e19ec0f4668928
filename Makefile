# =============================================================================
# Makefile : lint, test, elab, model, synth, pnr
# =============================================================================

SHELL        := /bin/bash
RTL_F        := rtl/sgb.f
TOP          := sgb_top
FULL_PARAMS  := -GLANES=16 -GINSTRUMENTS=1024
REDUCED_PARAMS := -GLANES=4 -GINSTRUMENTS=256
JOBS         ?= $(shell nproc)
BUILD        := build

.PHONY: all lint lint-verilator lint-slang test test-unit test-top coverage elab formal synth synth-unit pnr pnr-unit gls gls-part model mutants mutants-ci format clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/sgb_lint.vlt --top-module $(TOP) $(FULL_PARAMS) -f $(RTL_F)
	verilator --lint-only -Wall -Irtl rtl/sgb_lint.vlt --top-module $(TOP) $(REDUCED_PARAMS) -f $(RTL_F)

lint-slang:
	slang -Irtl --top $(TOP) -f $(RTL_F) -G LANES=16 -G INSTRUMENTS=1024
	slang -Irtl --top $(TOP) -f $(RTL_F) -G LANES=4 -G INSTRUMENTS=256

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	python3 dv/run_tests.py --jobs $(JOBS)

test-unit:
	python3 dv/run_tests.py --jobs $(JOBS) --unit $(UNITS)

test-top:
	python3 dv/run_tests.py --jobs $(JOBS) --top $(TESTS)

# Every test again with line, branch and cover property coverage. The report is
# written even when a test fails, and either fails the target.
coverage:
	python3 dv/run_tests.py --coverage --jobs $(JOBS) --build-dir $(BUILD)/coverage; \
	status=$$?; \
	python3 dv/coverage/report.py --build-dir $(BUILD)/coverage || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Proofs at small sizes, and the same properties in Verilator
# -----------------------------------------------------------------------------

formal:
	bash dv/formal/run.sh $(BUILD)/formal

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing of the full instance (outside CI)
# -----------------------------------------------------------------------------

SYNTH_LANES       ?= 16
SYNTH_INSTRUMENTS ?= 1024

synth:
	SGB_LANES=$(SYNTH_LANES) SGB_INSTRUMENTS=$(SYNTH_INSTRUMENTS) bash syn/synth.sh $(BUILD)/synth

# A unit above about 60,000 cells at reduced size is laid out in pieces: each
# module in cut_UNIT alone, and UNIT.rest, which is the unit with every instance
# of those modules cut out (syn/cut.tcl)
cut_sgb_tree_array      := sgb_tree_lane sgb_eval_queue
cut_sgb_tree_lane       := sgb_tree_level
cut_sgb_eval_queue      := sgb_ram_1r1w
cut_sgb_feature_unit    := sgb_feature_lane sgb_fp_mul_bf16 sgb_feature_tables sgb_feature_update \
                           sgb_feature_results
cut_sgb_feature_update  := sgb_fp_fma_bf16
cut_sgb_field_extractor := sgb_field_lane
cut_sgb_context_mgr     := sgb_context_ring
cut_sgb_error_mgr       := sgb_ram_1r1w

# Top module and cut modules of a unit or piece: $(call unit_design,UNIT)
unit_design = $(firstword $(subst ., ,$(1)))
unit_cut    = $(if $(filter %.rest,$(1)),$(cut_$(call unit_design,$(1))))

# Size parameters of a unit alone: $(call unit_params,UNIT,LANES,INSTRUMENTS). The
# level piece is the deepest level, which has the largest node banks, and the RAM
# piece is the evaluation queue's storage (4 words of 2,190 bits in flops), the
# widest instance of the module, which also stands for the 16 fault queue banks
# of the error manager (4 words of 72 bits).
trees_per_lane = $(shell echo $$((128 / $(1))))
unit_params = $(strip \
  $(if $(filter sgb_model_store sgb_tree_array sgb_leaf_reduce,$(1)),LANES $(2)) \
  $(if $(filter sgb_tree_lane,$(1)),TREES_PER_LANE $(call trees_per_lane,$(2))) \
  $(if $(filter sgb_tree_level,$(1)),TREES_PER_LANE $(call trees_per_lane,$(2)) LEVEL 5) \
  $(if $(filter sgb_ram_1r1w,$(1)),WIDTH 2190 DEPTH 4) \
  $(if $(filter sgb_context_mgr sgb_context_ring sgb_decision,$(1)),INSTRUMENTS $(3)))

# One unit or piece alone at full size, its ports timed by the same SDC: make synth-unit UNIT=sgb_decision
synth-unit:
	SGB_DESIGN=$(call unit_design,$(UNIT)) SGB_CUT="$(call unit_cut,$(UNIT))" \
	  SGB_PARAMS="$(call unit_params,$(call unit_design,$(UNIT)),$(SYNTH_LANES),$(SYNTH_INSTRUMENTS))" \
	  bash syn/synth.sh $(BUILD)/synth-$(UNIT)

# -----------------------------------------------------------------------------
# Place and route unit by unit at reduced size (outside CI)
# -----------------------------------------------------------------------------

PNR_LANES       ?= 4
PNR_INSTRUMENTS ?= 256
PNR_CORES       ?= 3
PNR_DIR         ?= $(BUILD)/pnr
# Last flow stage of make pnr-unit (finish, or for example cts to look at the clock tree)
PNR_STAGE       ?= finish
# Riskiest first
PNR_UNITS       ?= sgb_tree_level sgb_leaf_reduce sgb_context_mgr.rest sgb_feature_lane \
                   sgb_fp_fma_bf16 sgb_field_extractor.rest sgb_eval_queue.rest sgb_tree_array.rest \
                   sgb_tree_lane.rest sgb_ram_1r1w sgb_feature_tables sgb_feature_update.rest \
                   sgb_feature_results sgb_feature_unit.rest sgb_field_lane sgb_context_ring \
                   sgb_fp_mul_bf16 sgb_error_mgr.rest sgb_regfile sgb_msg_framer sgb_ingress_parser \
                   sgb_ingress_buffer sgb_model_store sgb_decision

# Every unit is run and checked, and the target fails at the end if any unit did
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	python3 syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)); \
	[ -z "$$failed" ] || { echo "pnr: failed:$$failed"; exit 1; }

# Per-unit settings of syn/pnr_unit.tcl: a hold buffer limit above the resizer's
# default of 20% of the instances (hold_percent_UNIT), and a global routing derate
# below the platform's 25% (routing_adjustment_UNIT). The tree level has about 4,800
# pins, and with a pin on every track its global routing ended with 23 overflowing
# edges at 20%, all at the die edge beside the feature_i pins.
routing_adjustment_sgb_tree_level := 0.05
# sgb_tree_array.rest ended global routing at 25% with 10 overflowing edges, all in a
# strip along the die edge beside the pins of the feature vectors it sends to the levels.
routing_adjustment_sgb_tree_array.rest := 0.10
# The cell library has no enable flop, so a register with an enable holds its value
# through a mux from its own output, and that loop is shorter than the 50 ps hold
# uncertainty. Most of sgb_regfile's registers are such counter and snapshot words
# (1,280 snapshot and 768 counter bits), and each loop takes hold buffers.
hold_percent_sgb_regfile := 40
# sgb_ingress_buffer, sgb_tree_array.rest, sgb_eval_queue.rest, sgb_feature_unit.rest and
# sgb_ram_1r1w load wide registers straight from their input ports (the queue RAM write
# data, the feature vector registers, the queue head and token entries, the evaluation
# output register, the words of the RAM), and every such bit takes hold buffers, so they
# are allowed 40 %.
hold_percent_sgb_ingress_buffer := 40
hold_percent_sgb_tree_array.rest := 40
hold_percent_sgb_eval_queue.rest := 40
hold_percent_sgb_feature_unit.rest := 40
hold_percent_sgb_ram_1r1w := 40

# A unit whose hold slack at BC fell below zero in detailed routing with the repair
# target HOLD_SLACK_MARGIN of syn/config.mk takes a larger target of its own
# (hold_margin_UNIT, in ps). sgb_ingress_buffer kept -2.3 ps at 20 ps: a clock wire
# to one leaf buffer came out of detailed routing slower, and a path from the read
# hold register of the queue RAM to fault_o lost about 22 ps.
hold_margin_sgb_ingress_buffer := 30
# sgb_leaf_reduce kept -9.1 ps at BC at 10 ps, on a path between two registers of its
# temporal metadata chain.
hold_margin_sgb_leaf_reduce := 30

# The macro placer found no place for the 18 program table macros of sgb_feature_tables
# at 40 % (MPL-0040): its standard cells at the placement density of 0.55 and the
# macros with their halos filled 85 % of the core. At 30 % they fill about 63 %.
core_utilization_sgb_feature_tables      := 30
# The four queue RAM macros of sgb_ingress_buffer form a cluster 75.2 um wide, which with
# its halos does not fit the die of 68 um that 40 % gives (MPL-0004). At 20 % the die is
# about 96 um wide.
core_utilization_sgb_ingress_buffer      := 20
# sgb_feature_unit.rest with a hold buffer limit of 40 % took 7,703 hold buffers in CTS,
# and its global routing at 40 % kept 125 or more overflowing edges through 25 extra
# iterations, in strips along the die edge beside its 10,832 pins. At 30 % the die
# edge is about 15 % longer, and global routing ends without overflow.
core_utilization_sgb_feature_unit.rest   := 30

pnr-unit:
	mkdir -p $(PNR_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk SGB_ROOT=$(CURDIR) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(UNIT)) DESIGN_NAME=$(call unit_design,$(UNIT)) \
	  SGB_CUT="$(call unit_cut,$(UNIT))" \
	  VERILOG_TOP_PARAMS="$(call unit_params,$(call unit_design,$(UNIT)),$(PNR_LANES),$(PNR_INSTRUMENTS))" \
	  SGB_HOLD_BUFFER_PERCENT="$(hold_percent_$(UNIT))" \
	  SGB_ROUTING_ADJUSTMENT="$(routing_adjustment_$(UNIT))" \
	  $(if $(hold_margin_$(UNIT)),HOLD_SLACK_MARGIN=$(hold_margin_$(UNIT))) \
	  $(if $(core_utilization_$(UNIT)),CORE_UTILIZATION=$(core_utilization_$(UNIT))) \
	  NUM_CORES=$(PNR_CORES) TMPDIR=/tmp $(PNR_STAGE) 2>&1 | tee $(PNR_DIR)/$(UNIT).log; \
	  status=$${PIPESTATUS[0]}; \
	  python3 syn/pnr_report.py $(PNR_DIR)/$(UNIT) && exit $$status

# -----------------------------------------------------------------------------
# Gate-level simulation of the reduced-size netlist (outside CI)
# -----------------------------------------------------------------------------

GLS_BUILD   ?= $(BUILD)/gls
GLS_NETLIST ?= $(GLS_BUILD)/synth/results/asap7/sgb_top/base/1_2_yosys.v

# The netlist of an earlier make synth at this size is reused. It is not rebuilt
# when the RTL changes, so delete it to test new RTL.
$(GLS_NETLIST):
	$(MAKE) synth SYNTH_LANES=4 SYNTH_INSTRUMENTS=256 BUILD=$(GLS_BUILD)

gls: $(GLS_NETLIST)
	bash dv/gls/run_gls.sh $(GLS_NETLIST) $(GLS_BUILD)

# One unit's module tree alone in both simulators, idle after a reset, to measure
# each step: make gls-part GLS_PART=sgb_decision (or an instance path such as
# sgb_top.u_tree_array.g_lane[0].u_lane)
gls-part: $(GLS_NETLIST)
	@[ -n "$(GLS_PART)" ] || { echo "gls-part: GLS_PART is not set"; exit 1; }
	bash dv/gls/run_gls.sh $(GLS_NETLIST) $(GLS_BUILD)/part '$(GLS_PART)'

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------

model:
	bash model/run.sh $(BUILD)/model

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

mutants-ci:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --ci

# -----------------------------------------------------------------------------
# Formatting
# -----------------------------------------------------------------------------

format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $$(find rtl -name '*.sv')
