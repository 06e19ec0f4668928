#!/usr/bin/env bash
# =============================================================================
# run_gls.sh : gate-level runs of the synthesized netlist
# =============================================================================
set -euo pipefail

usage="usage: run_gls.sh NETLIST BUILD_DIR [PART]"
root="$(cd "$(dirname "$0")/../.." && pwd)"
netlist="$(realpath -m "${1:?$usage}")"
work="$(mkdir -p "${2:?$usage}" && cd "$2" && pwd)"
part="${3:-}"
test_name="${SGB_GLS_TEST:-test_basic}"
jobs="${SGB_GLS_JOBS:-2}"
part_cycles="${SGB_GLS_PART_CYCLES:-2000}"
part_simulators="${SGB_GLS_PART_SIMULATORS:-icarus verilator}"
cd "$root"

# Virtual memory limit of each step in GB. A step that needs more stops with an
# error instead of starving the machine.
limit_models="${SGB_GLS_MODELS_GB:-2}"
limit_icarus="${SGB_GLS_ICARUS_GB:-8}"
limit_vvp="${SGB_GLS_VVP_GB:-4}"
limit_verilator="${SGB_GLS_VERILATOR_GB:-8}"

# Units whose every instance is verilated and compiled apart, as a library
blocks="${SGB_GLS_BLOCKS:-sgb_tree_lane sgb_eval_queue sgb_feature_update sgb_feature_tables \
  sgb_feature_lane sgb_feature_results sgb_field_extractor sgb_context_mgr sgb_error_mgr \
  sgb_leaf_reduce}"

fail() {
  echo "gls: $*"
  exit 1
}

# Runs one step under its memory limit and reports time and peak resident
# memory: step NAME LIMIT_GB LOG COMMAND...
step() {
  local name="$1" limit="$2" log="$3" start=$SECONDS peak failed=0
  shift 3
  rm -f "$work/$name.mem"
  (
    ulimit -v $((limit * 1024 * 1024))
    exec /usr/bin/time -f "%M" -o "$work/$name.mem" "$@"
  ) >"$log" 2>&1 || failed=1
  peak="$(tail -1 "$work/$name.mem" 2>/dev/null | tr -cd 0-9)"
  peak=$((${peak:-0} / 1024))
  if [ "$failed" = 0 ]; then
    echo "gls: $name $((SECONDS - start)) s, peak $peak MB, limit ${limit} GB"
    return 0
  fi
  echo "gls: $name FAILED after $((SECONDS - start)) s, peak $peak MB, limit ${limit} GB," \
    "log $log"
  tail -5 "$log"
  return 1
}

# =============================================================================
# Tools, netlist and libraries
# =============================================================================

for tool in verilator iverilog vvp python3 make; do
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

# Standard cell Liberty files of the flow. The macros keep their own models.
libs="$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" SGB_ROOT="$root" \
  WORK_HOME="$work/flow" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
cell_libs=()
for lib in $libs; do
  [ -f "$lib" ] || fail "no Liberty file $lib"
  case "$(basename "$lib")" in
    fake*) ;;
    *) cell_libs+=("$lib") ;;
  esac
done
[ "${#cell_libs[@]}" -gt 0 ] || fail "no standard cell Liberty files from the flow"

models=()
macros=()
while read -r line; do
  line="${line%%#*}"
  line="${line// /}"
  [ -n "$line" ] || continue
  [ -f "$line" ] || fail "no macro model $line"
  models+=("$line")
  macros+=("$(basename "$line" .sv)")
done <rtl/common/asap7/asap7_models.f

# =============================================================================
# Part of the netlist
# =============================================================================

# A unit's module tree alone, with idle inputs after a reset, measures each step
# at a size that fits beside other jobs
if [ -n "$part" ]; then
  work="$work/$(echo "$part" | tr -c 'A-Za-z0-9_.\n' '_')"
  mkdir -p "$work"
  python3 dv/gls/netlist_part.py "$netlist" "$part" "$work/netlist.v" --cycles "$part_cycles" ||
    fail "cannot cut $part from the netlist"
  netlist="$work/netlist.v"
fi

# =============================================================================
# Cell models
# =============================================================================

# Icarus takes the cells as user-defined primitives, one table for each cell
# type, at about a quarter of the memory of cell modules. Verilator expands a
# table in every instance, so it takes the combinational cells as assignments
# and the flops as always blocks in place, because a module instance for each
# flop made the inlining its slowest step.
step models "$limit_models" "$work/models.log" python3 dv/gls/cell_models.py \
  --liberty "${cell_libs[@]}" --netlist "$netlist" --macros "${macros[@]}" \
  --modules "$work/cells.v" --assign-netlist "$work/netlist_assign.v" --flops-in-place \
  --primitives "$work/cells_udp.v" --primitive-netlist "$work/netlist_udp.v" ||
  fail "no cell models"
for file in cells.v netlist_assign.v cells_udp.v netlist_udp.v; do
  [ -s "$work/$file" ] || fail "no $work/$file"
done

status=0

# =============================================================================
# Parts in Icarus and Verilator
# =============================================================================

if [ -n "$part" ] && [[ " $part_simulators " == *" icarus "* ]]; then
  if step icarus_build "$limit_icarus" "$work/icarus_build.log" iverilog -g2012 \
    -o "$work/sim_icarus" -s tb_gls_part "$work/tb_gls_part.v" "$work/netlist_udp.v" \
    "$work/cells_udp.v" "${models[@]}"; then
    step icarus_run "$limit_vvp" "$work/icarus_run.log" vvp -n "$work/sim_icarus" || status=1
    grep -q "^cycles $part_cycles " "$work/icarus_run.log" || status=1
  else
    status=1
  fi
fi

if [ -n "$part" ] && [[ " $part_simulators " == *" verilator "* ]]; then
  if step verilator_build "$limit_verilator" "$work/verilator_build.log" verilator --binary \
    --timing -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique \
    --top-module tb_gls_part --Mdir "$work/verilator" -j "$jobs" --build-jobs "$jobs" \
    -CFLAGS -O1 -o sim "$work/tb_gls_part.v" "$work/netlist_assign.v" "$work/cells.v" \
    "${models[@]}"; then
    step verilator_run "$limit_vvp" "$work/verilator_run.log" "$work/verilator/sim" || status=1
    grep -q "^cycles $part_cycles " "$work/verilator_run.log" || status=1
    grep "Verilator: Walltime" "$work/verilator_build.log" || true
  else
    status=1
  fi
fi

if [ -n "$part" ]; then
  [ "$status" = 0 ] && echo "gls: part $part passed" || echo "gls: part $part FAILED"
  exit "$status"
fi

# =============================================================================
# Reset from unknown state in Icarus
# =============================================================================

if step icarus_build "$limit_icarus" "$work/icarus_build.log" iverilog -g2012 \
  -o "$work/sim_icarus" -s tb_gls_reset dv/gls/tb_gls_reset.sv "$work/netlist_udp.v" \
  "$work/cells_udp.v" "${models[@]}"; then
  step icarus_run "$limit_vvp" "$work/icarus_run.log" vvp -n "$work/sim_icarus" || status=1
  tail -4 "$work/icarus_run.log"
  grep -q "TEST PASSED" "$work/icarus_run.log" || status=1
else
  status=1
fi

# =============================================================================
# Top-level test in Verilator
# =============================================================================

# The netlist top is renamed for the shim that takes the RTL parameters
sed -i 's/^module sgb_top(/module sgb_top_netlist(/' "$work/netlist_assign.v"
grep -q '^module sgb_top_netlist(' "$work/netlist_assign.v" || fail "no sgb_top in the netlist"

# Verilator's front end slows far more than in proportion to the netlist, and
# it was stopped unfinished at 11 GB on the whole one, so the largest units are
# verilated apart, each into a library behind a wrapper module, and the rest is
# built with the testbench. Every C++ file of a block is compiled alone,
# because gcc took 3.5 GB on the one joined file of the evaluation queue.
rm -rf "$work/blocks"
step blocks_split "$limit_models" "$work/blocks_split.log" python3 dv/gls/netlist_blocks.py \
  "$work/netlist_assign.v" "$work/blocks" --blocks $blocks || fail "cannot split the netlist"
mapfile -t names <"$work/blocks/blocks.txt"
step blocks "$limit_verilator" "$work/blocks.log" xargs -a "$work/blocks/blocks.txt" \
  -P "$jobs" -I{} verilator --cc --lib-create {} --top-module {} --Mdir "$work/blocks/{}" \
  --build --build-jobs 1 -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique \
  --x-initial unique --output-groups 0 --output-split-cfuncs 3000 -CFLAGS -O1 \
  "$work/blocks/{}.v" "${models[@]}" || fail "a block failed"

libraries=()
for name in "${names[@]}"; do
  libraries+=("$work/blocks/$name/$name.sv" "$work/blocks/$name/lib$name.a")
done
step verilator "$limit_verilator" "$work/verilator.log" python3 dv/run_tests.py \
  --netlist "$work/blocks/rest.v" "${libraries[@]}" --top "$test_name" --jobs "$jobs" \
  --build-dir "$work/verilator" || status=1
tail -3 "$work/verilator.log"

[ "$status" = 0 ] && echo "gls: passed" || echo "gls: FAILED"
exit "$status"
