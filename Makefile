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

.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab synth model mutants mutants-ci format clean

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

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing of the full instance (outside CI)
# -----------------------------------------------------------------------------

SYNTH_LANES       ?= 16
SYNTH_INSTRUMENTS ?= 1024

synth:
	SGB_LANES=$(SYNTH_LANES) SGB_INSTRUMENTS=$(SYNTH_INSTRUMENTS) bash syn/synth.sh $(BUILD)/synth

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
