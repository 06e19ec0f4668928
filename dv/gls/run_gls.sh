#!/usr/bin/env bash
# =============================================================================
# run_gls.sh : gate-level runs of the synthesized netlist
# =============================================================================
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
netlist="$(realpath -m "${1:?usage: run_gls.sh NETLIST BUILD_DIR}")"
work="$(mkdir -p "${2:?usage: run_gls.sh NETLIST BUILD_DIR}" && cd "$2" && pwd)"
test_name="${SGB_GLS_TEST:-test_basic}"
jobs="${SGB_GLS_JOBS:-2}"
# Virtual memory limit of each step, so that a run too large for the machine
# stops with an error instead of starving other jobs
limit_gb="${SGB_GLS_LIMIT_GB:-12}"
cd "$root"

fail() {
  echo "gls: $*"
  exit 1
}

# =============================================================================
# Tools and netlist
# =============================================================================

for tool in yosys verilator iverilog vvp python3 make; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -x /usr/bin/time ] || fail "/usr/bin/time not found"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$netlist" ] || fail "no netlist at $netlist"

# The shim and the expected records assume the reduced size. Every instance has
# its own module in the netlist, so the tree lanes are counted by module.
lanes="$(grep -cE '^module \\?sgb_tree_lane\$' "$netlist" || true)"
[ "$lanes" = 4 ] || fail "netlist has $lanes tree lanes, expected the reduced size of 4"

newer="$(find rtl -name '*.sv' -newer "$netlist" | head -3)"
[ -z "$newer" ] || echo "gls: warning: RTL is newer than the netlist ($(echo $newer))"

# Liberty files of the flow, for the cell functions
libs="$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" SGB_ROOT="$root" \
  WORK_HOME="$work/flow" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
[ -n "$libs" ] || fail "no Liberty files from the flow"

models=()
while read -r line; do
  line="${line%%#*}"
  [ -n "${line// /}" ] && models+=("$line")
done <rtl/common/asap7/asap7_models.f

status=0

# =============================================================================
# Flat netlist of gate primitives
# =============================================================================

# Both simulators take one module in which every standard cell is replaced by
# its Liberty function. The macros keep their instances and simulation models.
start=$SECONDS
flat="$work/netlist_flat.v"
rm -f "$flat"
(
  ulimit -v $((limit_gb * 1024 * 1024))
  SGB_LIBS="$libs" SGB_NETLIST="$netlist" SGB_OUT="$flat" \
    /usr/bin/time -f "%M" -o "$work/flatten.mem" \
    yosys -q -l "$work/flatten.log" -c dv/gls/flatten.tcl >/dev/null
) || fail "flattening failed within ${limit_gb} GB, see $work/flatten.log"
grep -q '^module sgb_top(' "$flat" || fail "no sgb_top in the flat netlist"
echo "gls: flat netlist in $((SECONDS - start)) s, $(($(cat "$work/flatten.mem") / 1024)) MB," \
  "$(sed -n 's/^ *\([0-9]*\) cells$/\1/p' "$work/flatten.log" | tail -1) gates and macros"

# =============================================================================
# Reset from unknown state in Icarus
# =============================================================================

start=$SECONDS
mkdir -p "$work/icarus"
if (
  ulimit -v $((limit_gb * 1024 * 1024))
  /usr/bin/time -f "%M" -o "$work/icarus/build.mem" iverilog -g2012 -o "$work/icarus/sim" \
    -s tb_gls_reset dv/gls/tb_gls_reset.sv "$flat" "${models[@]}"
) >"$work/icarus/build.log" 2>&1; then
  (
    ulimit -v $((limit_gb * 1024 * 1024))
    cd "$work/icarus" && /usr/bin/time -f "%M" -o run.mem vvp -n sim >run.log 2>&1
  ) || true
  tail -4 "$work/icarus/run.log"
  grep -q "TEST PASSED" "$work/icarus/run.log" || status=1
else
  tail -20 "$work/icarus/build.log"
  status=1
fi
echo "gls: Icarus reset run in $((SECONDS - start)) s, peak $(cat "$work/icarus/build.mem" 2>/dev/null) KB" \
  "compiling and $(cat "$work/icarus/run.mem" 2>/dev/null) KB running, log $work/icarus/run.log"

# =============================================================================
# Top-level test in Verilator
# =============================================================================

# The netlist top is renamed for the shim that takes the RTL parameters
start=$SECONDS
sed 's/^module sgb_top(/module sgb_top_netlist(/' "$flat" >"$work/netlist_verilator.v"
(
  ulimit -v $((limit_gb * 1024 * 1024))
  python3 dv/run_tests.py --netlist "$work/netlist_verilator.v" --top "$test_name" --jobs "$jobs" \
    --build-dir "$work/verilator"
) || status=1
echo "gls: Verilator $test_name in $((SECONDS - start)) s"

[ "$status" = 0 ] && echo "gls: passed" || echo "gls: FAILED"
exit "$status"
