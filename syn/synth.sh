#!/usr/bin/env bash
# =============================================================================
# synth.sh : OpenROAD flow synthesis and slow-corner timing
# =============================================================================
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
lanes="${SGB_LANES:-16}"
instruments="${SGB_INSTRUMENTS:-1024}"
# One unit alone: SGB_DESIGN names its module and SGB_PARAMS its parameters ("LANES 16")
design="${SGB_DESIGN:-sgb_top}"
params="${SGB_PARAMS-LANES $lanes INSTRUMENTS $instruments}"
work="$(mkdir -p "${1:-build/synth}" && cd "${1:-build/synth}" && pwd)"
results="$work/results/asap7/$design/base"

: "${FLOW_HOME:?FLOW_HOME is not set}"
export TMPDIR=/tmp

# Synthesis
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" SGB_ROOT="$root" WORK_HOME="$work" \
  DESIGN_NAME="$design" VERILOG_TOP_PARAMS="$params" NUM_CORES="$(nproc)" \
  "$results/1_2_yosys.v"

# Timing at the slow corner, data pins only
SGB_LIBS="$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" SGB_ROOT="$root" \
  WORK_HOME="$work" DESIGN_NAME="$design" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
[ -n "$SGB_LIBS" ] || { echo "synth: no slow-corner libraries"; exit 1; }
SGB_LIBS="$SGB_LIBS" SGB_NETLIST="$results/1_2_yosys.v" SGB_TOP="$design" \
  SGB_SDC="$root/syn/constraints.sdc" SGB_TIMING_DIR="$work/timing" \
  sta -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1 \
  || { tail -20 "$work/sta.log"; exit 1; }

python3 "$root/syn/report.py" "$work/timing" | tee "$work/report.txt"
