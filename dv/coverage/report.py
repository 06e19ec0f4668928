#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage data and check the coverage goals
# =============================================================================

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

EXCLUSIONS = HERE / "exclusions.txt"
COVER_POINTS = HERE / "cover_points.txt"
PORT_TESTBENCH = "dv/tb/tb_top.sv"
GOAL = 90.0
KINDS = ("line", "branch")


# =============================================================================
# Inputs
# =============================================================================

def expected_runs(build):
    """Every simulation of the test list and its run folder."""
    runs = []
    for entry in run_tests.read_list(run_tests.TOP_LIST):
        name, config = entry.split()[:2]
        runs.append((f"{name}[{config}]", name, build / "top" / config / name, True))
    for unit in sorted(p.name for p in (ROOT / "dv" / "unit").iterdir()
                       if (p / "files.f").exists()):
        runs.append((unit, unit, build / "unit" / unit / "run", False))
    return runs


def read_dat(path, errors):
    """Points of a coverage data file as (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    for number, line in enumerate(lines, 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            errors.append(f"{path.name}:{number}: unparsed line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            errors.append(f"{path.name}:{number}: point without file, line or type")
            continue
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(errors):
    """Rows of FILE | TEXT | REASON. TEXT is matched against the source line
    on which a point starts, ignoring whitespace. A TEXT that opens a function
    or a `ifndef block covers the lines up to its end."""
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        head, sep1, rest = line.partition(" | ")
        text, sep2, reason = rest.rpartition(" | ")
        if not sep1 or not sep2 or not head.strip() or not text.strip():
            errors.append(f"exclusions.txt:{number}: expected FILE | TEXT | REASON")
            continue
        if len(reason.split()) < 3:
            errors.append(f"exclusions.txt:{number}: exclusion without a reason")
            continue
        rows.append({"line": number, "file": head.strip(), "text": squash(text),
                     "reason": reason.strip(), "points": 0, "hit": 0})
    return rows


def read_cover_points(errors):
    """Rows of KIND NAME, and rtl MODULE PROPERTY for an RTL cover property. An RTL
    property is returned with the name MODULE.PROPERTY."""
    points = []
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if fields[0] == "rtl" and len(fields) == 3:
            points.append(("rtl", f"{fields[1]}.{fields[2]}"))
        elif len(fields) == 2 and fields[0] in ("model", "port", "optional"):
            points.append((fields[0], fields[1]))
        else:
            errors.append(f"cover_points.txt:{number}: expected model|port|optional NAME "
                          f"or rtl MODULE PROPERTY")
    return points


def rtl_module(fields):
    """Module of an RTL cover property. Verilator names it in the page field
    (v_user/MODULE), and the file of a module carries its name."""
    page = fields.get("page", "")
    if page.startswith("v_user/"):
        return page[len("v_user/"):]
    return Path(fields["f"]).stem


BLOCKS = {"function": ("function", "endfunction"), "`ifndef": ("`if", "`endif")}


def excluded_lines(source, row):
    """Line numbers of a source file that an exclusion row covers."""
    lines = set()
    opener = next((pair for key, pair in BLOCKS.items() if row["text"].startswith(key)), None)
    for number, text in enumerate(source, 1):
        if row["text"] not in squash(text):
            continue
        lines.add(number)
        depth = 0
        for inner, following in enumerate(source[number - 1:], number):
            if not opener:
                break
            word = squash(following)
            if word.startswith(opener[1]):
                depth -= 1
            elif word.startswith(opener[0]) or " " + opener[0] + " " in " " + following + " ":
                depth += 1
            lines.add(inner)
            if depth == 0:
                break
    return lines


def squash(text):
    return re.sub(r"\s+", "", text)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "coverage"))
    args = parser.parse_args()
    build = Path(args.build_dir).resolve()
    errors = []
    notes = []
    known = run_tests.known_failures()

    # Data files of every test
    data = []
    model_hits = collections.Counter()
    model_tests = collections.defaultdict(set)
    for key, name, rundir, top in expected_runs(build):
        dat = rundir / "coverage.dat"
        cover = rundir / "cover.txt"
        missing = [p.name for p in ([dat, cover] if top else [dat]) if not p.exists()]
        if missing:
            text = f"{key}: no {' or '.join(missing)}"
            if name in known:
                notes.append(text + " (known failure)")
            else:
                errors.append(text)
        if dat.exists():
            data.append(dat)
        if top and cover.exists():
            for number, line in enumerate(cover.read_text().splitlines(), 1):
                fields = line.split()
                if len(fields) != 2 or not fields[1].isdigit():
                    errors.append(f"{key} cover.txt:{number}: unparsed line")
                    continue
                model_hits[fields[0]] += int(fields[1])
                if int(fields[1]):
                    model_tests[fields[0]].add(key)
    if not data:
        errors.append("no coverage data file")
        return finish(build, [], errors, notes)

    # Merge
    merged = build / "merged.dat"
    proc = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode or not merged.exists():
        errors.append("verilator_coverage failed to merge:\n" + proc.stdout)
        return finish(build, [], errors, notes)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)

    # Source points of rtl/, each counted once over its instances
    sources = {}
    rtl = collections.defaultdict(int)
    port_hits = collections.Counter()
    rtl_covers = collections.Counter()
    for fields, count in read_dat(merged, errors):
        name = fields["f"]
        if fields["t"] == "user" and name == PORT_TESTBENCH:
            port_hits[fields.get("o", "")] += count
        if fields["t"] == "user" and name.startswith("rtl/"):
            rtl_covers[f"{rtl_module(fields)}.{fields.get('o', '')}"] += count
        if not name.startswith("rtl/") or fields["t"] not in KINDS:
            continue
        point = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        rtl[point] += count

    # Exclusions
    exclusions = read_exclusions(errors)
    excluded = {}
    for name in {point[0] for point in rtl} | {row["file"] for row in exclusions}:
        path = ROOT / name
        sources[name] = path.read_text().splitlines() if path.exists() else []
    covered = [(row, excluded_lines(sources[row["file"]], row)) for row in exclusions]

    # An edit after the run moves lines under the data
    oldest = min(path.stat().st_mtime for path in data)
    for name in sorted(sources):
        path = ROOT / name
        if path.exists() and path.stat().st_mtime > oldest:
            notes.append(f"{name} changed after the first simulation, so its lines may not match")
    for point in rtl:
        for row, lines in covered:
            if row["file"] == point[0] and point[1] in lines:
                row["points"] += 1
                row["hit"] += 1 if rtl[point] else 0
                excluded[point] = row
                break
    for row in exclusions:
        if not row["points"]:
            errors.append(f"exclusions.txt:{row['line']}: matches no point of {row['file']}")

    # Per file
    table = collections.defaultdict(lambda: {k: [0, 0] for k in KINDS + ("excluded",)})
    holes = []
    raw = {k: [0, 0] for k in KINDS}
    for point, count in sorted(rtl.items()):
        name, line, _, kind, comment = point
        raw[kind][0] += 1 if count else 0
        raw[kind][1] += 1
        if point in excluded:
            table[name]["excluded"][1] += 1
            continue
        table[name][kind][1] += 1
        if count:
            table[name][kind][0] += 1
        else:
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            holes.append(f"{name}:{line} {kind} {comment}: {text}")
    (build / "holes.txt").write_text("\n".join(holes) + "\n")

    # Cover points
    listed = read_cover_points(errors)
    optional = {name for source, name in listed if source == "optional"}
    listed = [(source, name) for source, name in listed if source != "optional"]
    hits_of = {"model": model_hits, "port": port_hits, "rtl": rtl_covers}
    missed = []
    for source, name in listed:
        # A required RTL property that the merged data does not hold cannot be checked
        if source == "rtl" and name not in rtl_covers:
            errors.append(f"cover point rtl {name} is not in the merged coverage data")
        elif not hits_of[source][name]:
            missed.append(f"{source} {name}")
    known_names = {name for source, name in listed if source != "rtl"} | optional
    for name in sorted(set(model_hits) | set(port_hits)):
        if name not in known_names:
            errors.append(f"cover point {name} is hit but not in cover_points.txt")
    for name in missed:
        errors.append(f"cover point missed: {name}")
    for name in sorted(optional):
        if model_hits[name]:
            notes.append(f"optional cover point {name} is hit by "
                         f"{', '.join(sorted(model_tests[name]))}, so it can be required")

    lines = per_file_lines(table, exclusions, raw)
    lines.append("")
    lines.append(f"Cover points: {len(listed) - len(missed)} of {len(listed)} hit")
    for source, name in listed:
        hits = hits_of[source].get(name, 0)
        where = {"model": ", ".join(sorted(model_tests[name])[:3]), "port": "tb_top",
                 "rtl": "RTL"}[source]
        more = len(model_tests[name]) - 3 if source == "model" else 0
        where += f" and {more} more" if more > 0 else ""
        lines.append(f"  {source:<5} {name:<40} {hits:>9}  {where if hits else 'MISSED'}")
    lines.append(f"Optional cover points: {sum(1 for n in optional if model_hits[n])} "
                 f"of {len(optional)} hit")
    for name in sorted(optional):
        lines.append(f"  {'opt':<5} {name:<40} {model_hits[name]:>9}")
    lines.append("")
    required = {name for source, name in listed if source == "rtl"}
    lines.append(f"RTL cover properties: {sum(1 for c in rtl_covers.values() if c)} of "
                 f"{len(rtl_covers)} hit, {len(required)} of them goals (marked goal)")
    for name, hits in sorted(rtl_covers.items()):
        goal = "  goal" if name in required else ""
        lines.append(f"  {name:<56} {hits:>9}{'' if hits else '  MISSED'}{goal}")
    lines.append("")
    lines.append(f"Data files merged: {len(data)}")

    totals = {k: [sum(t[k][0] for t in table.values()), sum(t[k][1] for t in table.values())]
              for k in KINDS}
    for kind in KINDS:
        hit, total = totals[kind]
        if percent(hit, total) < GOAL:
            errors.append(f"{kind} coverage {percent(hit, total):.1f}% is below {GOAL:.0f}%")
    return finish(build, lines, errors, notes)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def per_file_lines(table, exclusions, raw):
    lines = ["RTL coverage (points hit / points, each source point once over its instances)", ""]
    lines.append(f"{'File':<44} {'Lines':>15} {'Branches':>15} {'All':>17} {'Excl':>5}")
    sums = {k: [0, 0] for k in KINDS + ("excluded",)}

    def row(name, entry):
        hit = entry["line"][0] + entry["branch"][0]
        total = entry["line"][1] + entry["branch"][1]
        cells = [f"{entry[k][0]:>6}/{entry[k][1]:<6} " for k in KINDS]
        return (f"{name:<44} {cells[0]:>15} {cells[1]:>15} {hit:>6}/{total:<6}"
                f"{percent(hit, total):5.1f}% {entry['excluded'][1]:>4}")

    for name in sorted(table):
        lines.append(row(name, table[name]))
        for key in sums:
            sums[key][0] += table[name][key][0]
            sums[key][1] += table[name][key][1]
    lines.append(row("Total", sums))
    lines.append("")
    for kind in KINDS:
        lines.append(f"{kind.capitalize() + ' coverage':<18} {percent(*sums[kind]):5.1f}%"
                     f" (goal {GOAL:.0f}%)")
    lines.append("Before exclusions: " + ", ".join(
        f"{kind} {percent(*raw[kind]):.1f}% ({raw[kind][0]}/{raw[kind][1]})" for kind in KINDS))
    lines.append("")
    lines.append(f"Exclusions: {len(exclusions)} rows, {sums['excluded'][1]} points")
    for entry in exclusions:
        lines.append(f"  {entry['file']} ({entry['points']} points, {entry['hit']} hit): "
                     f"{entry['reason']}")
    return lines


def finish(build, lines, errors, notes):
    lines = list(lines)
    lines.append("")
    for note in notes:
        lines.append(f"NOTE  {note}")
    for error in errors:
        lines.append(f"FAIL  {error}")
    lines.append("coverage: " + ("FAILED" if errors else "PASSED"))
    text = "\n".join(lines) + "\n"
    build.mkdir(parents=True, exist_ok=True)
    (build / "report.txt").write_text(text)
    print(text, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
