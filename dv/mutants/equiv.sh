#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a planted fault equivalent with Yosys
# =============================================================================

set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <mutant id>" >&2
  exit 2
fi

id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cd "$root"

# Mutated copy of the file, and the unit's RTL file list
python3 - "$id" "$work" <<'EOF'
import csv
import sys
from pathlib import Path

ident, work = sys.argv[1], Path(sys.argv[2])
table = Path("dv/mutants/mutants.tsv")
with table.open() as handle:
    rows = [r for r in csv.DictReader((line for line in handle if not line.startswith("#")),
                                      delimiter="\t") if r["id"] == ident]
if len(rows) != 1:
    sys.exit(f"equiv: no mutant {ident}")
row = rows[0]

# The line is found by its text, nearest to the recorded number, as run_mutants.py does
source = Path(row["file"])
lines = source.read_text().splitlines(keepends=True)
matches = [i for i, text in enumerate(lines) if "".join(text.split()) == "".join(row["old"].split())]
if not matches:
    sys.exit(f"equiv: line of {ident} gone from {source}")
index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + row["new"] + "\n"
mutated = work / source.name
mutated.write_text("".join(lines))

kind, name = row["test"].split(":", 1)
listing = Path("dv/unit") / name / "files.f" if kind == "unit" else Path("rtl/sgb.f")
files = [entry.split("#", 1)[0].strip() for entry in listing.read_text().splitlines()]
files = [entry for entry in files if entry.startswith("rtl/")]
if str(source) not in files:
    sys.exit(f"equiv: {source} not in {listing}")
gate = [str(mutated) if entry == str(source) else entry for entry in files]
(work / "gold.f").write_text("\n".join(files) + "\n")
(work / "gate.f").write_text("\n".join(gate) + "\n")
(work / "top").write_text(source.stem + "\n")
print(f"equiv: {ident} {source}:{index + 1}")
EOF

top=$(cat "$work/top")

# A mutant with its own miter is proved by k-induction on that miter, for faults
# whose equivalence rests on an input protocol or on an invariant of the state.
# Bitwuzla closes the M06 induction step in under a minute, where Boolector
# needed about ten minutes of CPU time.
miter=$root/dv/mutants/equiv_$id.sv
if [ -f "$miter" ]; then
  sed "s/^module $top\b/module ${top}_gate/" "$work/$top.sv" > "$work/${top}_gate.sv"
  cat > "$work/equiv.sby" <<EOF
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I$root/rtl $(sed "s|^|$root/|" "$work/gold.f" | tr '\n' ' ') ${top}_gate.sv equiv_$id.sv --top equiv_miter
prep -top equiv_miter
async2sync

[files]
$work/${top}_gate.sv
$miter
EOF
  if sby -f "$work/equiv.sby" > "$work/sby.log" 2>&1 && grep -q "DONE (PASS" "$work/sby.log"; then
    echo "equiv: $id proved equivalent under the constraints of its miter"
    exit 0
  fi
  grep -E "summary|DONE|Assert failed" "$work/sby.log" | head -20
  echo "equiv: $id not proved, log in build/equiv/$id/sby.log"
  exit 1
fi

# Registers and memories are matched by name, so induction covers the state
cat > "$work/equiv.ys" <<EOF
read_slang -Irtl $(tr '\n' ' ' < "$work/gold.f") --top $top
hierarchy -top $top
proc
flatten
memory -nomap
opt_clean
rename $top gold
design -stash gold

read_slang -Irtl $(tr '\n' ' ' < "$work/gate.f") --top $top
hierarchy -top $top
proc
flatten
memory -nomap
opt_clean
rename $top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
EOF

if yosys -q -l "$work/yosys.log" "$work/equiv.ys" > /dev/null 2>&1; then
  grep -E "Found [0-9]+ \\\$equiv cells|proven|unproven" "$work/yosys.log" | tail -3
  echo "equiv: $id proved equivalent"
  exit 0
fi
grep -E "unproven|ERROR" "$work/yosys.log" | head -20
echo "equiv: $id not proved, log in build/equiv/$id/yosys.log"
exit 1
