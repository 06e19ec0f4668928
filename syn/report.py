#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and timing figures by unit
# =============================================================================

import argparse
import collections
import re
import sys
from pathlib import Path

MACRO = re.compile(r"^fake(ram|regfile)")


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


def read_lines(path, keyword):
    if not path.exists():
        fail(f"missing report {path.name}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        fields = line.split()
        if fields[0] != keyword:
            fail(f"{path.name}:{number}: cannot parse '{line}'")
        rows.append(fields[1:])
    if not rows:
        fail(f"empty report {path.name}")
    return rows


def unit_of(name):
    parts = name.split("/")
    return parts[0] if len(parts) > 1 else "(top)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("timing", type=Path, help="folder written by sta.tcl")
    args = parser.parse_args()

    # Summary
    summary = {}
    for line in (args.timing / "summary.txt").read_text().splitlines() if (
            args.timing / "summary.txt").exists() else fail("missing report summary.txt"):
        match = re.fullmatch(r"(worst_slack|tns) (-?[0-9.eE+-]+)", line.strip())
        if not match:
            fail(f"summary.txt: cannot parse '{line}'")
        summary[match.group(1)] = float(match.group(2))
    for key in ("worst_slack", "tns"):
        if key not in summary:
            fail(f"summary.txt: no {key}")

    # Cells by unit
    cells = collections.Counter()
    flops = collections.Counter()
    macros = collections.Counter()
    area = collections.Counter()
    for fields in read_lines(args.timing / "cells.txt", "cell"):
        if len(fields) != 4:
            fail(f"cells.txt: cannot parse '{' '.join(fields)}'")
        name, lib_cell, cell_area, register = fields
        unit = unit_of(name)
        if MACRO.match(lib_cell):
            macros[unit] += 1
        else:
            cells[unit] += 1
            flops[unit] += register == "1"
        area[unit] += float(cell_area)

    print(f"{'unit':<24}{'cells':>10}{'flops':>10}{'macros':>8}{'area um2':>14}")
    for unit in sorted(area, key=lambda u: -area[u]):
        print(f"{unit:<24}{cells[unit]:>10}{flops[unit]:>10}{macros[unit]:>8}{area[unit]:>14.1f}")
    print(f"{'total':<24}{sum(cells.values()):>10}{sum(flops.values()):>10}"
          f"{sum(macros.values()):>8}{sum(area.values()):>14.1f}")
    print()
    print(f"worst setup slack {summary['worst_slack']:.1f} ps, "
          f"total negative slack {summary['tns']:.1f} ps")
    print()

    # Worst endpoints
    print(f"{'slack ps':>10}{'depth':>7}  {'unit':<20}endpoint (startpoint)")
    for fields in read_lines(args.timing / "paths.txt", "path"):
        if len(fields) != 4:
            fail(f"paths.txt: cannot parse '{' '.join(fields)}'")
        endpoint, slack, depth, start = fields
        try:
            slack_value = float(slack)
        except ValueError:
            fail(f"paths.txt: slack '{slack}' of {endpoint}")
        print(f"{slack_value:>10.1f}{int(depth):>7}  {unit_of(endpoint):<20}{endpoint} ({start})")

    if summary["worst_slack"] < 0:
        fail(f"negative setup slack {summary['worst_slack']:.1f} ps")


if __name__ == "__main__":
    main()
