#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed unit checks from the flow's reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"corner\s+(\S+)\s+setup_ws\s+(\S+)\s+setup_tns\s+(\S+)\s+hold_ws\s+(\S+)\s+hold_tns\s+(\S+)")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec")
HOLD_BUFFERS = re.compile(r"RSZ-0032\] Inserted (\d+) hold buffers")
LATENCY_LINE = re.compile(r"([\d.]+)\s+([\d.]+)\s+latency")
ARRIVAL_LINE = re.compile(
    r"corner (\S+) register (\d+) early (\S+) late (\S+) macro (\d+)(?: early (\S+) late (\S+))?")


class ReportError(Exception):
    pass


def number(text, where):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"{where}: cannot parse '{text}'") from error


def metrics(path):
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name}: {error}") from error


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"{path.name}: no {key}")
    return number(str(values[key]), f"{path.name} {key}")


def corners(path):
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        match = CORNER_LINE.fullmatch(line.strip())
        if match:
            slack[match.group(1)] = [number(value, path.name) for value in match.groups()[1:]]
        elif line.startswith("unrouted_nets "):
            unrouted = int(number(line.split()[1], path.name))
        elif line.strip():
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for corner in ("WC", "BC"):
        if corner not in slack:
            raise ReportError(f"{path.name}: no corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path.name}: no unrouted net count")
    return slack, unrouted


def clock_arrival(path):
    # Earliest and latest register clock arrival, rising edge, by corner
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    arrival = {}
    corner = None
    edge = None
    for line in path.read_text().splitlines():
        text = line.strip()
        if text.startswith("corner "):
            corner = text.split()[1]
            edge = None
        elif text.startswith("error:"):
            raise ReportError(f"{path.name}: {text}")
        elif "->" in text:
            edge = text
        elif edge == "rise -> rise" and corner and corner not in arrival:
            match = LATENCY_LINE.fullmatch(text)
            if match:
                arrival[corner] = (number(match.group(1), path.name),
                                   number(match.group(2), path.name))
    for corner in ("WC", "BC"):
        if corner not in arrival:
            raise ReportError(f"{path.name}: no rising clock latency at {corner}")
    return arrival


def sink_arrival(path):
    # Earliest and latest clock arrival of the register and of the macro clock pins
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    arrival = {}
    for line in path.read_text().splitlines():
        match = ARRIVAL_LINE.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        corner, _, reg_early, reg_late, macros, macro_early, macro_late = match.groups()
        if int(macros) and macro_early is None:
            raise ReportError(f"{path.name}: no macro arrival at {corner}")
        arrival[corner] = {
            "register": (number(reg_early, path.name), number(reg_late, path.name)),
            "macro": (number(macro_early, path.name), number(macro_late, path.name))
                     if int(macros) else None}
    for corner in ("WC", "BC"):
        if corner not in arrival:
            raise ReportError(f"{path.name}: no corner {corner}")
    return arrival


def run_seconds(logs):
    seconds = 0.0
    for log in logs.glob("*.log"):
        for match in ELAPSED.finditer(log.read_text(errors="replace")):
            hours, minutes, rest = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
    return seconds


def hold_buffers(logs):
    # Hold repair runs after CTS and again after global routing
    count = 0
    for stage in ("4_1_cts.log", "5_1_grt.log"):
        path = logs / stage
        if not path.exists():
            raise ReportError(f"missing log {stage}")
        count += sum(int(m.group(1)) for m in HOLD_BUFFERS.finditer(path.read_text(errors="replace")))
    return count


def design_dir(work, kind):
    # A piece such as sgb_tree_array.rest is built in its own WORK_HOME under the
    # name of its top module
    folders = sorted((work / kind / "asap7").glob("*/base"))
    if len(folders) != 1:
        raise ReportError(f"expected one design under {kind}/asap7, found {len(folders)}")
    return folders[0]


def check(work):
    unit = work.name
    row = {"unit": unit, "problems": []}
    try:
        logs = design_dir(work, "logs")
        reports = design_dir(work, "reports")
        route_path = logs / "5_2_route.json"
        finish_path = logs / "6_report.json"
        # Cells and utilization after timing repair, before filler cells are placed
        grt_path = logs / "5_1_grt.json"
        route = metrics(route_path)
        finish = metrics(finish_path)
        grt = metrics(grt_path)
        row["cells"] = int(metric(grt, "globalroute__design__instance__count__stdcell",
                                  grt_path))
        row["area"] = metric(finish, "finish__design__instance__area", finish_path)
        row["buffers"] = int(metric(
            finish, "finish__design__instance__count__class:timing_repair_buffer", finish_path))
        row["macros"] = int(metric(finish, "finish__design__instance__count__macros",
                                   finish_path))
        row["utilization"] = 100 * metric(
            grt, "globalroute__design__instance__utilization", grt_path)
        row["drc"] = int(metric(route, "detailedroute__route__drc_errors", route_path))
        row["hold_buffers"] = hold_buffers(logs)
        row["slack"], row["unrouted"] = corners(reports / "6_corners.rpt")
        row["arrival"] = clock_arrival(reports / "6_clock_latency.rpt")
        row["sinks"] = {"CTS": sink_arrival(reports / "4_clock_arrival.rpt"),
                        "route": sink_arrival(reports / "6_clock_arrival.rpt")}
    except ReportError as error:
        row["problems"].append(str(error))
        return row
    row["seconds"] = run_seconds(logs)

    # Checks
    if row["unrouted"]:
        row["problems"].append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        row["problems"].append(f"{row['drc']} router DRC violations")
    for corner, (setup_ws, _, hold_ws, _) in sorted(row["slack"].items()):
        if setup_ws < 0:
            row["problems"].append(f"setup slack {setup_ws:.1f} ps at {corner}")
        if hold_ws < 0:
            row["problems"].append(f"hold slack {hold_ws:.1f} ps at {corner}")

    # Macro clock pins within the register clock arrivals
    for stage, by_corner in row["sinks"].items():
        for corner, sinks in sorted(by_corner.items()):
            if sinks["macro"] is None:
                continue
            (reg_early, reg_late), (macro_early, macro_late) = sinks["register"], sinks["macro"]
            if macro_early < reg_early or macro_late > reg_late:
                row["problems"].append(
                    f"macro clock arrival {macro_early:.1f} to {macro_late:.1f} ps outside the "
                    f"register arrival {reg_early:.1f} to {reg_late:.1f} ps at {corner} after {stage}")

    return row


def print_table(rows):
    print(f"{'unit':<26}{'cells':>8}{'buffers':>8}{'hold':>8}{'macros':>8}{'area um2':>11}{'util %':>8}"
          f"{'WC WNS':>9}{'WC TNS':>9}{'BC hold':>9}{'WC hold':>9}{'DRC':>6}{'clk min':>9}{'clk max':>9}"
          f"{'min':>6}  result")
    for row in rows:
        if "seconds" not in row:
            print(f"{row['unit']:<26}{'':>126}FAIL")
            continue
        wc_setup, wc_tns, wc_hold, _ = row["slack"]["WC"]
        bc_hold = row["slack"]["BC"][2]
        print(f"{row['unit']:<26}{row['cells']:>8}{row['buffers']:>8}{row['hold_buffers']:>8}"
              f"{row['macros']:>8}"
              f"{row['area']:>11.1f}{row['utilization']:>8.1f}{wc_setup:>9.1f}{wc_tns:>9.1f}{bc_hold:>9.1f}"
              f"{wc_hold:>9.1f}{row['drc']:>6}{row['arrival']['BC'][0]:>9.1f}"
              f"{row['arrival']['WC'][1]:>9.1f}{row['seconds'] / 60:>6.0f}  "
              f"{'FAIL' if row['problems'] else 'pass'}")
    print()
    print(f"{'unit':<26}{'stage':>6}{'corner':>7}{'reg early':>10}{'reg late':>10}"
          f"{'mac early':>10}{'mac late':>10}")
    for row in rows:
        for stage, by_corner in row.get("sinks", {}).items():
            for corner in ("WC", "BC"):
                sinks = by_corner[corner]
                macro = (f"{sinks['macro'][0]:>10.1f}{sinks['macro'][1]:>10.1f}"
                         if sinks["macro"] else f"{'none':>10}{'':>10}")
                print(f"{row['unit']:<26}{stage:>6}{corner:>7}{sinks['register'][0]:>10.1f}"
                      f"{sinks['register'][1]:>10.1f}{macro}")
    for row in rows:
        for problem in row["problems"]:
            print(f"pnr: {row['unit']}: {problem}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, nargs="+", help="flow WORK_HOME of each unit")
    args = parser.parse_args()

    rows = [check(work) for work in args.work]
    print_table(rows)
    sys.exit(1 if any(row["problems"] for row in rows) else 0)


if __name__ == "__main__":
    main()
