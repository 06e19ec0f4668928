#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and add rows to the mutant table
# =============================================================================

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is one planted fault, applied only to a copy of the RTL\n"
          "# by run_mutants.py and run against the test named in the row. Never part of the design.\n")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|stall|busy|full|empty|commit|abort|count")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|typedef|"
                  r"assert|cover|\w+\s*:\s*assert)")


def mutate(text):
    for old, new in OPERATORS:
        if old == "!" and ("!=" in text or "!" not in text):
            continue
        if old in text and "<=" not in old:
            index = text.index(old)
            if old in (" < ", " > ") and text[index:index + 4] in (" <= ", " >= "):
                continue
            return old, new
    return None


def candidates(pattern):
    found = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl").glob(pattern)):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or "SGB_ASSERT" in text or not mutate(text):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            found[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return found


def shuffle(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    seedfile = ROOT / "build" / "mutants" / "seed.bin"
    seedfile.parent.mkdir(parents=True, exist_ok=True)
    seedfile.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seedfile}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name")
    parser.add_argument("--files", required=True, help="glob under rtl/")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", default="sutherlin")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                      delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)

    found = candidates(args.files)
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = [c for c in found[kind] if tuple(c.rsplit(":", 1)) not in taken]
        for pick in shuffle(pool, count, f"{args.seed}-{args.unit}-{kind}"):
            file, line = pick.rsplit(":", 1)
            text = (ROOT / file).read_text().splitlines()[int(line) - 1]
            old, new = mutate(text)
            rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": file,
                         "line": line, "old": text.strip(),
                         "new": text.replace(old, new, 1).strip(), "test": args.test})
            next_id += 1

    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
