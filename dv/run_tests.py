#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run unit and top-level tests
# =============================================================================

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("SGB_BUILD", ROOT / "build")).resolve()
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-O2", "--x-assign", "unique", "--x-initial", "unique",
    "-Irtl", "rtl/sgb_lint.vlt",
]

# Line and branch points of every module and the cover properties of the
# testbenches. Each simulation writes coverage.dat in its run folder.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE = False

# A synthesized netlist and its cell models replace the RTL of sgb_top in the
# top-level builds. The macro models and a shim that takes the RTL parameters
# go with them. The netlist is large, so its C++ is compiled at -O1.
NETLIST = None
NETLIST_CFLAGS = "-O1"
NETLIST_FILES = ["-f", "rtl/common/asap7/asap7_models.f", "dv/gls/sgb_top.sv"]

# C++ optimization: unit simulations are short, so their builds are kept
# cheap. The top-level simulations run about 1.5 times faster at -O2.
UNIT_CFLAGS = "-O1"
TOP_CFLAGS = "-O2"
# full_lanes has the full tree array and the reduced instrument arrays
CONFIGS = {"full": (16, 1024), "reduced": (4, 256), "full_lanes": (16, 256)}
UNIT_SEEDS = ROOT / "dv" / "unit" / "seeds.txt"
TOP_LIST = ROOT / "dv" / "tests" / "top_tests.txt"

# Run times of an earlier run order the queue. Without them a top-level test
# is ranked by the size of its stimulus and a unit test by that of its sources.
DURATIONS = "durations.json"


def sim_args(seed):
    # Every simulation starts from random initial state on its own fixed seed
    return ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]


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


def show(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


# Every build and simulation runs in a process group of its own, so that a time-out
# or an interrupted run ends the compilers that make started as well
GRACE_SECONDS = 10
GROUPS = set()
GROUPS_LOCK = threading.Lock()
STOPPING = threading.Event()


def end_group(proc):
    """SIGTERM to the whole group, then SIGKILL to what is left after the grace period."""
    try:
        os.killpg(proc.pid, signal.SIGTERM)
    except ProcessLookupError:
        return
    deadline = time.time() + GRACE_SECONDS
    while time.time() < deadline:
        proc.poll()
        try:
            os.killpg(proc.pid, 0)
        except ProcessLookupError:
            return
        time.sleep(0.2)
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    proc.wait()


def end_all_groups():
    STOPPING.set()
    with GROUPS_LOCK:
        procs = list(GROUPS)
    for proc in procs:
        end_group(proc)


def run(cmd, cwd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(str(c) for c in cmd) + "\n")
        out.flush()
        if STOPPING.is_set():
            out.write("not started, the run was interrupted\n")
            return 130
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        with GROUPS_LOCK:
            GROUPS.add(proc)
        # a group started while the run was being stopped ends at once
        if STOPPING.is_set():
            end_group(proc)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock time-out after {timeout} s\n")
            out.flush()
            end_group(proc)
            return 124
        finally:
            with GROUPS_LOCK:
                GROUPS.discard(proc)
    return proc.returncode


def verilate(top, files, outdir, params, log, jobs, cflags):
    # Sources are named relative to the checkout, so that copies of it produce
    # the same C++ and a compiler cache serves them
    outdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", top,
           "--Mdir", str(outdir), "-j", str(jobs), "--build-jobs", str(jobs), "-o", "sim"]

    # Verilator joins its split C++ files into one file per build job, and the
    # coverage counters make its long functions slow to optimize. Every file is
    # compiled on its own and long functions are split, so that make spreads the
    # work over the jobs and no file holds up the build.
    cmd += ["--output-groups", "0", "--output-split-cfuncs", "3000"]

    # With coverage the constructors register every point of every instance,
    # which gcc takes longer to optimize than the model, so they build at -O0.
    # The run-time library is built as the model is and not at its default -Os,
    # because every assertion asks it whether assertions are on.
    if COVERAGE:
        cmd += [*COVERAGE_FLAGS, "-MAKEFLAGS", f"OPT_FAST={cflags}", "-MAKEFLAGS", "OPT_SLOW=-O0",
                "-MAKEFLAGS", f"OPT_GLOBAL={cflags}"]
    else:
        cmd += ["-CFLAGS", cflags]
    cmd += [f"-G{name}={value}" for name, value in params.items()]
    cmd += files
    # A top-level build under coverage took close to 30 minutes on a loaded 8-core
    # machine, so the limit only stops a build that hangs. The reduced netlist
    # takes its largest units from libraries, and the rest of it was built with
    # the testbench in 6 minutes.
    return run(cmd, ROOT, log, 4 * 3600 if NETLIST else 3600)


def passed(log):
    return "TEST PASSED" in Path(log).read_text(errors="replace")


# =============================================================================
# Tasks
# =============================================================================

def unit_test(name, seed, jobs):
    folder = ROOT / "dv" / "unit" / name
    outdir = BUILD / "unit" / name
    rundir = outdir / "run"
    rundir.mkdir(parents=True, exist_ok=True)
    log = outdir / "test.log"
    log.write_text("")
    if seed is None:
        log.write_text(f"no seed for unit {name} in {show(UNIT_SEEDS)}\n")
        return False, log
    if (folder / "gen.py").exists():
        if run([sys.executable, str(folder / "gen.py"), str(rundir)], ROOT, log, 600):
            return False, log
    files = read_list(folder / "files.f")
    if verilate(f"tb_{name}", files, outdir / "obj", {}, log, jobs, UNIT_CFLAGS):
        return False, log
    (rundir / "coverage.dat").unlink(missing_ok=True)
    status = run([str(outdir / "obj" / "sim"), *sim_args(seed)], rundir, log, 900)
    return status == 0 and passed(log), log


def top_build(config, jobs):
    lanes, instruments = CONFIGS[config]
    outdir = BUILD / "top" / config
    log = outdir / "build.log"
    outdir.mkdir(parents=True, exist_ok=True)
    log.write_text("")
    files = ["-f", "rtl/sgb.f", "-f", "dv/tb/files.f"]
    if NETLIST:
        # The property modules of the testbench import the unit packages too
        packages = [f for f in read_list(ROOT / "rtl" / "sgb.f") if f.endswith("_pkg.sv")]
        # A library is linked from the build folder, so its path stays absolute
        netlist = [str(p) if p.suffix == ".a" else show(p) for p in NETLIST]
        files = [*packages, *netlist, *NETLIST_FILES, "-f", "dv/tb/files.f"]
    status = verilate("tb_top", files, outdir / "obj",
                      {"LANES": lanes, "INSTRUMENTS": instruments}, log, jobs,
                      NETLIST_CFLAGS if NETLIST else TOP_CFLAGS)
    return status == 0, log


def top_generate(name, config, seed):
    lanes, instruments = CONFIGS[config]
    rundir = BUILD / "top" / config / name
    rundir.mkdir(parents=True, exist_ok=True)
    log = rundir / "test.log"
    log.write_text("")
    if seed is None:
        log.write_text(f"no seed for {name} {config} in {show(TOP_LIST)}\n")
        return False, log
    gen = [sys.executable, str(ROOT / "dv" / "model" / "gen_test.py"), "--test", name,
           "--out", str(rundir), "--lanes", str(lanes), "--instruments", str(instruments)]
    if run(gen, ROOT, log, 900):
        return False, log
    return True, log


def top_simulate(name, config, seed):
    outdir = BUILD / "top" / config
    rundir = outdir / name
    log = rundir / "test.log"
    (rundir / "coverage.dat").unlink(missing_ok=True)
    # The full-lane scrub test ran past 30 minutes under coverage, and each test
    # has a cycle watchdog of its own, so this limit only stops a hung process
    status = run([str(outdir / "obj" / "sim"), *sim_args(seed)], rundir, log, 3600)
    return status == 0 and passed(log), log


def source_size(unit):
    files = read_list(ROOT / "dv" / "unit" / unit / "files.f")
    return sum((ROOT / f).stat().st_size for f in files if (ROOT / f).is_file())


def stimulus_size(name, config):
    rundir = BUILD / "top" / config / name
    return sum(p.stat().st_size for p in rundir.glob("*.txt"))


# =============================================================================
# Scheduler
# =============================================================================

class Task:
    """A step of the run. Its action is called with the number of CPU tokens
    that it was given, between one and the number it asked for."""

    def __init__(self, key, tokens, rank, action, needs=()):
        self.key = key
        self.tokens = tokens
        self.rank = rank
        self.action = action
        self.needs = list(needs)
        self.result = None
        self.seconds = 0.0

    def priority(self):
        return self.rank() if callable(self.rank) else self.rank


def schedule(tasks, jobs):
    """Run tasks on a budget of jobs CPU tokens, highest rank first.

    A task starts once every task it needs has finished. If one of them
    failed, the task is not run and takes that task's result.
    """
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        try:
            dispatch(tasks, jobs, pool)
        except KeyboardInterrupt:
            # The pool waits for its threads on the way out, so their process
            # groups are ended first
            end_all_groups()
            raise


def dispatch(tasks, jobs, pool):
    pending = list(tasks)
    running = {}
    free = jobs
    while pending or running:
        for task in list(pending):
            if all(n.result is not None for n in task.needs):
                failed = [n for n in task.needs if not n.result[0]]
                if failed:
                    task.result = failed[0].result
                    pending.remove(task)
        ready = [t for t in pending if all(n.result is not None for n in t.needs)]
        ready.sort(key=lambda t: -t.priority())
        for task in ready:
            if free == 0:
                break
            tokens = min(task.tokens, free)
            free -= tokens
            pending.remove(task)
            running[pool.submit(timed, task, tokens)] = (task, tokens)
        if not running:
            continue
        done, _ = concurrent.futures.wait(running,
                                          return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            task, tokens = running.pop(future)
            task.result = future.result()
            free += tokens


def timed(task, tokens):
    start = time.time()
    try:
        result = task.action(tokens)
    except Exception:
        log = BUILD / "errors" / (re.sub(r"[^A-Za-z0-9_.]+", "_", task.key) + ".log")
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text(traceback.format_exc())
        result = (False, log)
    task.seconds = time.time() - start
    return result


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", nargs="*", help="unit tests to run (default all)")
    parser.add_argument("--top", nargs="*", help="top-level tests to run (default all)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-dir", help="build folder (default build/)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover property coverage")
    parser.add_argument("--netlist", nargs="+",
                        help="netlist of sgb_top and its cell models, tested in place of the RTL")
    args = parser.parse_args()
    if args.netlist:
        global NETLIST
        NETLIST = [Path(p).resolve() for p in args.netlist]
    if args.coverage:
        global COVERAGE
        COVERAGE = True
    if args.build_dir:
        global BUILD
        BUILD = Path(args.build_dir).resolve()
    BUILD.mkdir(parents=True, exist_ok=True)

    # Verilator compiles through ccache where it is installed
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"

    # --unit alone runs unit tests only and --top alone top-level tests only,
    # each all of them when no name follows
    units = []
    if args.unit is not None or args.top is None:
        units = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir()
                       if (p / "files.f").exists())
        if args.unit:
            units = [u for u in units if u in args.unit]
    tops = []
    if args.top is not None or args.unit is None:
        for entry in read_list(TOP_LIST):
            fields = entry.split()
            seed = int(fields[2]) if len(fields) > 2 else None
            tops.append((fields[0], fields[1], seed))
        if args.top:
            tops = [t for t in tops if t[0] in args.top]
        if NETLIST:
            tops = [t for t in tops if t[1] == "reduced"]

    seeds = {}
    for entry in read_list(UNIT_SEEDS):
        unit, seed = entry.split()
        seeds[unit] = int(seed)

    durations_path = BUILD / DURATIONS
    durations = json.loads(durations_path.read_text()) if durations_path.exists() else {}

    # Unit builds are small and gain little from more than two compiler jobs
    jobs = max(1, args.jobs)
    unit_jobs = min(jobs, 2)
    tasks = []
    reported = {}

    # The top-level builds start together, because each configuration has a long
    # simulation that waits for its build. full_lanes is built for the longest
    # simulation of the run alone, so its build also takes the tokens left over
    # from the even split, all but one, which the generators need.
    builds = {}
    configs = sorted({t[1] for t in tops})
    top_jobs = max(1, min(jobs // max(1, len(configs)), 4))
    spare = max(0, jobs - top_jobs * len(configs) - 1)
    for config in configs:
        tokens = min(top_jobs + spare, 4) if config == "full_lanes" else top_jobs
        builds[config] = Task(f"build[{config}]", tokens, 1e9,
                              lambda j, c=config: top_build(c, j))
        tasks.append(builds[config])

    for name, config, seed in tops:
        key = f"{name}[{config}]"
        gen = Task(f"gen {key}", 1, 1e8,
                   lambda j, n=name, c=config, s=seed: top_generate(n, c, s))

        def rank(n=name, c=config, k=key):
            return durations.get(k, stimulus_size(n, c) / 1000.0)

        sim = Task(key, 1, rank, lambda j, n=name, c=config, s=seed: top_simulate(n, c, s),
                   needs=[builds[config], gen])
        tasks += [gen, sim]
        reported[key] = sim

    for unit in units:
        task = Task(unit, unit_jobs, durations.get(unit, source_size(unit) / 5000.0),
                    lambda j, u=unit: unit_test(u, seeds.get(u), j))
        tasks.append(task)
        reported[unit] = task

    # SIGTERM ends the run as Ctrl-C does, and either ends every running group
    def terminated(signum, frame):
        raise KeyboardInterrupt

    signal.signal(signal.SIGTERM, terminated)
    start = time.time()
    try:
        schedule(tasks, jobs)
    except KeyboardInterrupt:
        print("interrupted, the running builds and simulations were ended", flush=True)
        return 130

    # Another run may have written the file meanwhile, so it is read again
    if durations_path.exists():
        durations = json.loads(durations_path.read_text())
    for key, task in reported.items():
        if task.seconds:
            durations[key] = round(task.seconds, 1)
    durations_path.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")

    known = known_failures()
    npass = nfail = nknown = 0
    for key in sorted(reported):
        ok, log = reported[key].result
        base = key.split("[")[0]
        seconds = f"{reported[key].seconds:6.0f} s"
        if ok:
            npass += 1
            note = " (listed as known issue, now passes)" if base in known else ""
            print(f"PASS  {key:<48} {seconds}{note}")
        elif base in known:
            nknown += 1
            print(f"KNOWN {key:<48} {seconds}  log: {show(log)}")
        else:
            nfail += 1
            print(f"FAIL  {key:<48} {seconds}  log: {show(log)}")
    for config, task in builds.items():
        print(f"build {config:<48} {task.seconds:6.0f} s")
    print(f"elapsed {time.time() - start:.0f} s, {nknown} known failures")
    print(f"test: {npass} passed, {nfail} failed")
    if npass + nfail + nknown == 0:
        print("no test ran")
        return 1
    return 1 if nfail else 0


if __name__ == "__main__":
    sys.exit(main())
