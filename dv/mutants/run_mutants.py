#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each planted fault to a copy and run its test
# =============================================================================

import argparse
import concurrent.futures
import csv
import json
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
CI_UNITS = Path(__file__).resolve().parent / "ci_units.txt"
SURVIVORS = Path(__file__).resolve().parent / "survivors.tsv"
WORK = ROOT / "build" / "mutants"


def squeeze(text):
    return "".join(text.split())


def apply(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, copy / folder)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    # The line is found by its text, whitespace aside, nearest to the recorded
    # number, so edits elsewhere in the file and reformatting do not lose it
    matches = [i for i, text in enumerate(lines) if squeeze(text) == squeeze(row["old"])]
    if not matches:
        return copy, "line gone"
    index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy, None


def verdicts():
    with SURVIVORS.open() as handle:
        rows = csv.DictReader((line for line in handle if not line.startswith("#")),
                              delimiter="\t")
        return {r["id"]: r for r in rows}


def run(row, jobs):
    verdict = verdicts().get(row["id"])
    if verdict and verdict["verdict"] == "waived":
        return row, "waived"
    if verdict and verdict["verdict"] == "equivalent":
        # The M06 proof needs about 5 minutes of CPU time, and at low priority beside the
        # coverage run it took 28 minutes of wall time
        proc = subprocess.run(["bash", "dv/mutants/equiv.sh", row["id"]], cwd=ROOT,
                              capture_output=True, text=True, timeout=3600)
        return row, "equivalent" if proc.returncode == 0 else "not proved"
    copy, problem = apply(row)
    if problem:
        return row, problem
    kind, name = row["test"].split(":", 1)
    option = "--unit" if kind == "unit" else "--top"
    proc = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", str(jobs), option, name],
                          cwd=copy, capture_output=True, text=True, timeout=3600)
    output = proc.stdout + proc.stderr
    (copy / "result.log").write_text(output)
    logs = list((copy / "build").rglob("test.log")) + list((copy / "build").rglob("build.log"))
    text = "".join(p.read_text(errors="replace") for p in logs)
    if not any((copy / "build").rglob("obj/sim")):
        return row, "build error"
    if "wall-clock time-out" in text:
        return row, "time-out"
    if "FAIL " in output:
        return row, "killed"
    if "PASS " in output:
        return row, "survived"
    return row, "no result"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    parser.add_argument("--unit", nargs="*", help="only these units")
    parser.add_argument("--id", nargs="*", help="only these rows (M31 ...)")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                      delimiter="\t"))
    if args.ci:
        units = set(CI_UNITS.read_text().split())
        rows = [r for r in rows if r["unit"] in units]
    if args.unit:
        rows = [r for r in rows if r["unit"] in args.unit]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        print("mutants: no mutant selected")
        return 1

    # Equivalence proofs have no recorded run time and need no build, so they
    # start first rather than last. The longest tests follow, by the run times
    # of the last test run.
    durations = WORK.parent / "durations.json"
    seconds = json.loads(durations.read_text()) if durations.exists() else {}
    proved = {key for key, entry in verdicts().items() if entry["verdict"] == "equivalent"}

    def expected(row):
        kind, name = row["test"].split(":", 1)
        return (row["id"] in proved, seconds.get(name if kind == "unit" else f"{name}[full]", 0))

    per_job = 2
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // per_job)) as pool:
        for row, verdict in pool.map(lambda r: run(r, per_job), sorted(rows, key=expected,
                                                                         reverse=True)):
            results.append((row, verdict))
    for row, verdict in sorted(results, key=lambda item: item[0]["id"]):
        print(f"{row['id']}  {row['unit']:<10} {verdict:<11} {row['file']}:{row['line']}")

    good = ("killed", "equivalent", "waived")
    killed = sum(1 for _, v in results if v in good)
    failed = len(results) - killed
    waived = sum(1 for _, v in results if v == "waived")
    if waived > 2:
        print(f"mutants: {waived} waivers, at most two are allowed")
        failed += waived - 2
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
