#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs and Verilator runs of the property modules
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)"
cd "$root"

# Harness names after the build folder limit the run to those harnesses
[ $# -gt 0 ] && shift
chosen_list=("$@")

# -----------------------------------------------------------------------------
# Harnesses
# -----------------------------------------------------------------------------

declare -A sources=(
  [fifo]="rtl/common/sgb_fifo.sv"
  [scrub]="rtl/sgb_pkg.sv rtl/common/sgb_scrub_walker.sv"
  [axil]="rtl/sgb_pkg.sv rtl/host/sgb_host_pkg.sv rtl/host/sgb_regfile.sv"
  [fault_queue]="rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_secded_enc.sv
                 rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
                 rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_read_hold.sv
                 rtl/common/sgb_ram_1r1w_macro.sv rtl/common/sgb_ram_1r1w_tile.sv
                 rtl/host/sgb_error_mgr.sv"
  [output_fifo]="rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_secded_enc.sv
                 rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
                 rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_read_hold.sv
                 rtl/common/sgb_ram_1r1w_macro.sv rtl/common/sgb_ram_1r1w_tile.sv
                 rtl/score/sgb_output_fifo.sv"
  [decision]="rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_fifo.sv
              rtl/common/sgb_scrub_walker.sv rtl/common/sgb_secded_enc.sv
              rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
              rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1rw.sv
              rtl/common/sgb_ram_1rw_macro.sv rtl/common/sgb_ram_1rw_tile.sv
              rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_1r1w_macro.sv
              rtl/common/sgb_ram_1r1w_tile.sv rtl/score/sgb_output_fifo.sv
              rtl/score/sgb_decision.sv dv/formal/sgb_output_fifo_props.sv"
  [ring]="rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_ram_pkg.sv
          rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
          rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_read_hold.sv
          rtl/common/sgb_ram_1r1w_macro.sv rtl/common/sgb_ram_1r1w_tile.sv
          rtl/context/sgb_context_row_enc.sv rtl/context/sgb_context_row_dec.sv
          rtl/context/sgb_context_drain.sv rtl/context/sgb_context_ring.sv"
  [map]="rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_ram_pkg.sv
         rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
         rtl/common/sgb_scrub_walker.sv rtl/common/sgb_ram_1r1w.sv
         rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1r1w_macro.sv
         rtl/common/sgb_ram_1r1w_tile.sv rtl/context/sgb_context_init.sv
         rtl/context/sgb_context_map.sv"
  [ctx]="rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_ram_pkg.sv
         rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
         rtl/common/sgb_scrub_walker.sv rtl/common/sgb_ram_1r1w.sv
         rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1r1w_macro.sv
         rtl/common/sgb_ram_1r1w_tile.sv rtl/common/sgb_ram_1rw.sv rtl/common/sgb_ram_1rw_macro.sv
         rtl/common/sgb_ram_1rw_tile.sv rtl/context/sgb_context_row_enc.sv
         rtl/context/sgb_context_row_dec.sv rtl/context/sgb_context_init.sv
         rtl/context/sgb_context_symtab.sv
         rtl/context/sgb_context_state.sv rtl/context/sgb_context_drain.sv
         rtl/context/sgb_context_regs.sv rtl/context/sgb_context_faults.sv
         rtl/context/sgb_context_map.sv rtl/context/sgb_context_ring.sv
         rtl/context/sgb_context_lookup.sv rtl/context/sgb_context_mgr.sv
         dv/formal/sgb_context_map_props.sv"
  [leaf_token]="rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_fifo.sv
                rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv
                rtl/common/sgb_scrub_walker.sv rtl/common/sgb_ram_read_hold.sv
                rtl/common/sgb_ram_1rw.sv rtl/common/sgb_ram_1rw_macro.sv rtl/common/sgb_ram_1rw_tile.sv
                rtl/fp/sgb_fp_lzc.sv rtl/fp/sgb_fp_round.sv rtl/fp/sgb_fp_add.sv
                rtl/score/sgb_reduce_add.sv rtl/score/sgb_leaf_banks.sv rtl/score/sgb_leaf_reduce.sv"
  [tree_token]="rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/tree/sgb_tree_pkg.sv
                  rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_fifo.sv
                  rtl/common/sgb_ecc_inject.sv rtl/common/sgb_scrub_walker.sv
                  rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1rw.sv
                  rtl/common/sgb_ram_1rw_macro.sv rtl/common/sgb_ram_1rw_tile.sv
                  rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_1r1w_macro.sv
                  rtl/common/sgb_ram_1r1w_tile.sv rtl/fp/sgb_fp_lt_total.sv rtl/tree/sgb_eval_queue.sv
                  rtl/tree/sgb_tree_level.sv rtl/tree/sgb_tree_lane.sv rtl/tree/sgb_tree_maint.sv
                  rtl/tree/sgb_tree_faults.sv rtl/tree/sgb_tree_array.sv"
)
declare -A props=(
  [fifo]=sgb_fifo_props
  [scrub]=sgb_scrub_props
  [axil]=sgb_axil_props
  [fault_queue]=sgb_fault_queue_props
  [output_fifo]=sgb_output_fifo_props
  [decision]=sgb_decision_props
  [ring]=sgb_context_ring_props
  [map]=sgb_context_map_props
  [ctx]=sgb_context_props
  [leaf_token]=sgb_leaf_token_props
  [tree_token]=sgb_tree_token_props
)
declare -A seeds=(
  [fifo]=1301
  [fault_queue]=1302
  [axil]=1303
  [scrub]=1304
  [output_fifo]=1305
  [decision]=1306
  [ring]=1307
  [map]=1308
  [ctx]=1309
  [leaf_token]=1310
  [tree_token]=1311
)

chosen() {
  local name
  [ ${#chosen_list[@]} -eq 0 ] && return 0
  for name in "${chosen_list[@]}"; do
    [ "$name" = "$1" ] && return 0
  done
  return 1
}

for name in "${chosen_list[@]}"; do
  if [ -z "${props[$name]:-}" ]; then
    echo "formal: no harness $name (${!props[*]})"
    exit 1
  fi
done

for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2 verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Proofs and simulations
# -----------------------------------------------------------------------------

# One task of a harness, or all of them when none is named
prove() {
  local harness=$1 task=${2:-} start=$SECONDS log="$build/$1.log"
  if [ "$task" = cover ]; then
    log="$build/${harness}_cover.log"
  fi
  # shellcheck disable=SC2086
  if sby -f --prefix "$build/$harness" "dv/formal/$harness.sby" $task > "$log" 2>&1; then
    echo "proof $harness${task:+ $task}: PASS ($((SECONDS - start)) s)"
  else
    # An undecided induction ends as UNKNOWN, which is no pass either
    local result
    result=$(grep -ao "DONE ([A-Z]*" "$log" | tail -1 | cut -c7-)
    echo "proof $harness${task:+ $task}: FAIL ${result:-ERROR} ($((SECONDS - start)) s, $log)"
    return 1
  fi
}

# Every harness build compiles the same Verilator run-time library, so a
# compiler cache compiles it once
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi

simulate() {
  local harness=$1 start=$SECONDS
  local obj="$build/sim/$harness" log="$build/sim_$harness.log"
  mkdir -p "$obj"
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
       --x-assign unique --x-initial unique -Irtl -Idv/formal rtl/sgb_lint.vlt \
       -CFLAGS -O1 --top-module "tb_${props[$harness]#sgb_}" --Mdir "$obj" -j 2 \
       --build-jobs 1 -o sim ${sources[$harness]} "dv/formal/${props[$harness]}.sv" \
       "dv/formal/tb_${props[$harness]#sgb_}.sv" > "$log" 2>&1 \
     && (cd "$obj" && ./sim "+verilator+rand+reset+2" "+verilator+seed+${seeds[$harness]}") >> "$log" 2>&1 \
     && grep -q "TEST PASSED" "$log"; then
    echo "simulation $harness: PASS ($((SECONDS - start)) s)"
  else
    echo "simulation $harness: FAIL ($((SECONDS - start)) s, $log)"
    return 1
  fi
}

# The fault queue proof must pass by k-induction, because a bounded result
# proves nothing past its depth.
prove_queue() {
  local line
  line="$(prove fault_queue prove)" || {
    echo "$line"
    return 1
  }
  if grep -q "successful proof by k-induction" "$build/fault_queue.log"; then
    echo "${line/PASS/PASS, unbounded}"
  else
    echo "proof fault_queue prove: FAIL (not proved unbounded, $build/fault_queue.log)"
    return 1
  fi
}

# The context manager proof must pass by k-induction. While a known issue lists
# it (proof:ctx), a failure is reported as KNOWN, never as a pass, and a pass is
# reported too.
prove_known() {
  local harness=$1 line
  if line="$(prove "$harness" prove)" && grep -q "successful proof by k-induction" "$build/$harness.log"; then
    line="${line/PASS/PASS, unbounded}"
    if grep -q "proof:$harness\b" doc/known_issues.rst; then
      echo "$line (listed as known issue, now passes)"
    else
      echo "$line"
    fi
  elif grep -q "proof:$harness\b" doc/known_issues.rst; then
    echo "${line/FAIL/KNOWN} (known issue, not a pass)"
  else
    echo "${line/PASS/FAIL, not proved unbounded}"
    return 1
  fi
}

# The cover run shows that a run from reset reaches the states the properties
# are about, and sby fails it when a cover is not reached within the depth. It
# proves nothing, so it is reported as REACHED, never as a pass.
reach() {
  local harness=$1 line depth covers
  depth=$(sed -n 's/^cover: depth \([0-9]*\)$/\1/p' "dv/formal/$harness.sby")
  line="$(prove "$harness" cover)" || {
    echo "$line"
    return 1
  }
  covers=$(grep -ac "Reached cover statement" "$build/${harness}_cover.log")
  echo "${line/PASS/REACHED $covers covers within depth $depth, not a proof}"
}

# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------

# Every proof, cover run and simulation is a job of its own, and FORMAL_JOBS of
# them run at once, the longest first. The context manager's cover run follows
# its induction in the same job, so that the two are never held together.
limit=${FORMAL_JOBS:-3}

ctx_both() {
  local result=0
  prove_known ctx || result=1
  reach ctx || result=1
  return $result
}

declare -a order=(
  "fault_queue prove_queue"
  "output_fifo prove output_fifo"
  "ring prove ring"
  "ctx ctx_both"
  "axil prove axil"
  "decision prove decision"
  "tree_token prove tree_token"
  "fault_queue reach fault_queue"
  "ctx simulate ctx"
  "fault_queue simulate fault_queue"
  "tree_token simulate tree_token"
  "map prove map prove"
  "map reach map"
  "decision simulate decision"
  "leaf_token simulate leaf_token"
  "ring simulate ring"
  "fifo simulate fifo"
  "scrub simulate scrub"
  "output_fifo simulate output_fifo"
  "map simulate map"
  "axil simulate axil"
  "scrub prove scrub"
  "fifo prove fifo"
  "leaf_token reach leaf_token"
  "leaf_token prove leaf_token prove"
)

start=$SECONDS
rm -f "$build"/*.status "$build"/*.rc
declare -a started=()
for entry in "${order[@]}"; do
  read -r harness command <<< "$entry"
  chosen "$harness" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
    wait -n
  done
  name="${command// /_}"
  { $command > "$build/$name.status"; echo $? > "$build/$name.rc"; } &
  started+=("$name")
done
wait

# Results in the order of the list above, and a job without a result fails
status=0
for name in "${started[@]}"; do
  cat "$build/$name.status"
  [ "$(cat "$build/$name.rc" 2> /dev/null)" = 0 ] || status=1
done

known=$(cat "$build"/*.status 2> /dev/null | grep -c KNOWN)
echo "formal: $([ $status -eq 0 ] && echo PASS || echo FAIL), $known known failures ($((SECONDS - start)) s)"
exit $status
