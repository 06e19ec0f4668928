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
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$netlist" ] || fail "no netlist at $netlist"
cell_models="$FLOW_HOME/platforms/asap7/verilog/stdcell"
ls "$cell_models"/*RVT*.v >/dev/null || fail "no standard cell models in $cell_models"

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

status=0

# =============================================================================
# Reset from unknown state in Icarus
# =============================================================================

start=$SECONDS
mkdir -p "$work/icarus"
models=()
while read -r line; do
  line="${line%%#*}"
  [ -n "${line// /}" ] && models+=("$line")
done <rtl/common/asap7/asap7_models.f

# Icarus takes the netlist as synthesized, with the ASAP7 cell models
if iverilog -g2012 -o "$work/icarus/sim" -s tb_gls_reset dv/gls/tb_gls_reset.sv "$netlist" \
  "$cell_models"/*RVT*.v "$cell_models/empty.v" "${models[@]}" >"$work/icarus/build.log" 2>&1; then
  (cd "$work/icarus" && vvp -n sim >run.log 2>&1) || true
  tail -4 "$work/icarus/run.log"
  grep -q "TEST PASSED" "$work/icarus/run.log" || status=1
else
  tail -20 "$work/icarus/build.log"
  status=1
fi
echo "gls: Icarus reset run in $((SECONDS - start)) s, log $work/icarus/run.log"

# =============================================================================
# Cell functions
# =============================================================================

# Verilator does not take the UDP tables of the cell models, so every cell is
# replaced by its Liberty function. Yosys does this one part of the netlist at a
# time, because the whole netlist needs more memory than it can get. A part ends
# at a module boundary.
start=$SECONDS
rm -rf "$work/parts" "$work/cells"
mkdir -p "$work/parts" "$work/cells"
awk -v dir="$work/parts" -v limit=400000 '
  /^\(\* keep_hierarchy/ { if (lines > limit) { part++; lines = 0 } }
  { print > (dir "/part_" sprintf("%03d", part + 0) ".v"); lines++ }' "$netlist"
export SGB_LIBS="$libs"
ls "$work/parts" | xargs -P "$jobs" -I{} env SGB_PART="$work/parts/{}" SGB_OUT="$work/cells/{}" \
  yosys -q -l "$work/cells/{}.log" -c dv/gls/cells.tcl || fail "cell functions failed, see $work/cells"
cat "$work/cells"/part_*.v >"$work/netlist_cells.v"
grep -q '^module sgb_top(' "$work/netlist_cells.v" || fail "no sgb_top in the converted netlist"
echo "gls: cell functions in $((SECONDS - start)) s"

# =============================================================================
# Top-level test in Verilator
# =============================================================================

# The netlist top is renamed for the shim that takes the RTL parameters
start=$SECONDS
sed 's/^module sgb_top(/module sgb_top_netlist(/' "$work/netlist_cells.v" >"$work/netlist_verilator.v"
python3 dv/run_tests.py --netlist "$work/netlist_verilator.v" --top "$test_name" --jobs "$jobs" \
  --build-dir "$work/verilator" || status=1
echo "gls: Verilator $test_name in $((SECONDS - start)) s"

[ "$status" = 0 ] && echo "gls: passed" || echo "gls: FAILED"
exit "$status"
