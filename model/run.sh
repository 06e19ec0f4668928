#!/usr/bin/env bash
# =============================================================================
# run.sh : check the context protocol models with rumur
# =============================================================================

set -euo pipefail

out=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

if ! command -v rumur > /dev/null; then
  apt-get update -qq && apt-get install -y -qq rumur
fi

status=0
for model in sgb_ctx_messages sgb_ctx_pipeline; do
  rumur --threads 2 --deadlock-detection stuck --output "$out/$model.c" "$here/$model.m"
  gcc -O2 -mcx16 -pthread -o "$out/$model" "$out/$model.c"
  # A run past five minutes counts as a failure
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1 \
      && grep -q "No error found" "$out/$model.log"; then
    echo "PASS  $model  $(grep -A2 'State Space Explored' "$out/$model.log" | tail -1 | xargs)"
  else
    echo "FAIL  $model  log: $out/$model.log"
    status=1
  fi
done
exit $status
