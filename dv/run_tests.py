#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run unit and top-level tests
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-O2", "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O1", "-Irtl", "rtl/sgb_lint.vlt",
]
CONFIGS = {"full": (16, 1024), "reduced": (4, 256)}


def known_failures():
    listed = set()
    path = ROOT / "doc" / "known_issues.rst"
    for match in re.finditer(r"test:([A-Za-z0-9_]+)", path.read_text()):
        listed.add(match.group(1))
    return listed


def read_list(path):
    items = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            items.append(line)
    return items


def run(cmd, cwd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(str(c) for c in cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock time-out after {timeout} s\n")
            return 124
    return proc.returncode


def verilate(top, files, outdir, params, log, jobs):
    outdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "--Mdir", str(outdir),
           "-j", str(jobs), "--build-jobs", str(jobs), "-o", "sim"]
    cmd += [f"-G{name}={value}" for name, value in params.items()]
    cmd += ["-f", str(files)] if isinstance(files, Path) else files
    return run(cmd, ROOT, log, 1800)


def passed(log):
    return "TEST PASSED" in Path(log).read_text(errors="replace")


def unit_test(name, jobs):
    folder = ROOT / "dv" / "unit" / name
    outdir = BUILD / "unit" / name
    rundir = outdir / "run"
    rundir.mkdir(parents=True, exist_ok=True)
    log = outdir / "test.log"
    log.write_text("")
    if (folder / "gen.py").exists():
        if run([sys.executable, str(folder / "gen.py"), str(rundir)], ROOT, log, 600):
            return False, log
    files = []
    for entry in read_list(folder / "files.f"):
        files.append(entry if entry.startswith(("-", "+")) else str(ROOT / entry))
    if verilate(f"tb_{name}", files, outdir / "obj", {}, log, jobs):
        return False, log
    status = run([str(outdir / "obj" / "sim")], rundir, log, 900)
    return status == 0 and passed(log), log


def top_build(config, jobs):
    lanes, instruments = CONFIGS[config]
    outdir = BUILD / "top" / config
    log = outdir / "build.log"
    outdir.mkdir(parents=True, exist_ok=True)
    log.write_text("")
    files = ["-f", str(ROOT / "rtl" / "sgb.f"), "-f", str(ROOT / "dv" / "tb" / "files.f")]
    status = verilate("tb_top", files, outdir / "obj",
                      {"LANES": lanes, "INSTRUMENTS": instruments}, log, jobs)
    return status == 0, log


def top_test(name, config):
    lanes, instruments = CONFIGS[config]
    outdir = BUILD / "top" / config
    rundir = outdir / name
    rundir.mkdir(parents=True, exist_ok=True)
    log = rundir / "test.log"
    log.write_text("")
    gen = [sys.executable, str(ROOT / "dv" / "model" / "gen_test.py"), "--test", name,
           "--out", str(rundir), "--lanes", str(lanes), "--instruments", str(instruments)]
    if run(gen, ROOT, log, 900):
        return False, log
    status = run([str(outdir / "obj" / "sim")], rundir, log, 1800)
    return status == 0 and passed(log), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", nargs="*", help="unit tests to run (default all)")
    parser.add_argument("--top", nargs="*", help="top-level tests to run (default all)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    units = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir()
                   if (p / "files.f").exists())
    if args.unit:
        units = [u for u in units if u in args.unit]
    top_list = ROOT / "dv" / "tests" / "top_tests.txt"
    tops = []
    if top_list.exists():
        for entry in read_list(top_list):
            name, config = entry.split()
            tops.append((name, config))
    if args.top is not None:
        tops = [t for t in tops if t[0] in args.top] if args.top else tops
    elif args.unit:
        tops = []

    known = known_failures()
    results = {}
    start = time.time()
    build_jobs = max(1, args.jobs // 4)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // build_jobs)) as pool:
        futures = {pool.submit(unit_test, u, build_jobs): u for u in units}
        configs = sorted({c for _, c in tops})
        builds = {c: pool.submit(top_build, c, build_jobs) for c in configs}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()
        built = {c: builds[c].result() for c in configs}
        top_futures = {}
        for name, config in tops:
            ok, log = built[config]
            if not ok:
                results[f"{name}[{config}]"] = (False, log)
                continue
            top_futures[pool.submit(top_test, name, config)] = f"{name}[{config}]"
        for future in concurrent.futures.as_completed(top_futures):
            results[top_futures[future]] = future.result()

    npass = nfail = nknown = 0
    for key in sorted(results):
        ok, log = results[key]
        base = key.split("[")[0]
        if ok:
            npass += 1
            note = " (listed as known issue, now passes)" if base in known else ""
            print(f"PASS  {key}{note}")
        elif base in known:
            nknown += 1
            print(f"KNOWN {key}  log: {log.relative_to(ROOT)}")
        else:
            nfail += 1
            print(f"FAIL  {key}  log: {log.relative_to(ROOT)}")
    print(f"elapsed {time.time() - start:.0f} s, {nknown} known failures")
    print(f"test: {npass} passed, {nfail} failed")
    if npass + nfail + nknown == 0:
        print("no test ran")
        return 1
    return 1 if nfail else 0


if __name__ == "__main__":
    sys.exit(main())
