#!/usr/bin/env python3
"""Build and run the Verilator tests under dv/.

A test is a folder holding sources.f (Verilator arguments, paths relative to
the folder, read with -F). An optional file `runs` names one run a line:
a run name followed by plusargs. An optional prepare.py is run in the build
folder before the first run. A run passes when it exits 0, prints a line
starting with PASS and prints no line starting with FAIL. A folder holding a
file named `extended` is left out of a run that names no test, and the file's
text, its reason, is printed; name it, or give --extended, to run it.
Folders whose sources.f are the same text in the same parent folder share
one build, and every run is scheduled on its own, in a folder of its own.
With --first-failure no run starts after one has failed other than by a
time-out, which is all the mutant runner needs to know. With
--relative-sources the generated C++ names no absolute path, so copies of the
tree at other places share the compiler cache for every unchanged file. With
--coverage the RTL tests are built with coverage and every run keeps its data
beside its log, for make coverage (dv/coverage/run.py).
"""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"

VERILATOR_FLAGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "-CFLAGS", "-O1",
    "--build-jobs", "2",
]


def chosen(name, selected):
    return any(name == s or name.startswith(s + ".") for s in selected)


# a selection folder/run picks one run of that folder
def run_filter(selected):
    folders = []
    runs = {}
    for item in selected:
        name, _, run_name = item.partition("/")
        folders.append(name)
        if run_name:
            runs.setdefault(name, set()).add(run_name)
        else:
            runs[name] = None
    return folders, runs


def chosen_runs(name, runs):
    if not runs:
        return None
    picked = set()
    for selection, names in runs.items():
        if chosen(name, [selection]):
            if names is None:
                return None
            picked |= names
    return picked


def discover(selected, extended):
    tests = {}
    skipped = {}
    for sources in sorted(DV.rglob("sources.f")):
        folder = sources.parent
        name = folder.relative_to(DV).as_posix().replace("/", ".")
        if not selected and not extended and (folder / "extended").exists():
            skipped[name] = " ".join((folder / "extended").read_text().split())
            continue
        tests[name] = folder
    if selected:
        missing = [s for s in selected if not any(chosen(n, [s]) for n in tests)]
        if missing:
            sys.exit(f"unknown test: {' '.join(missing)}")
        tests = {n: f for n, f in tests.items() if chosen(n, selected)}
    return tests, skipped


def read_runs(folder):
    runs_file = folder / "runs"
    if not runs_file.exists():
        return [("default", [])]
    runs = []
    for line in runs_file.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            fields = line.split()
            runs.append((fields[0], fields[1:]))
    return runs


def read_known():
    known = {}
    path = DV / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def failed_by_checks(code, log):
    if code != 1 or not Path(log).exists():
        return False
    text = Path(log).read_text(errors="replace")
    return (re.search(r"^FAIL\b", text, re.M) is not None
            and re.search(r"^FAIL watchdog|%Error|%Fatal|Assertion failed", text, re.M) is None)


BUILT = {}
RELATIVE_SOURCES = False
BUILD_LOCKS = {}
BUILD_LOCKS_GUARD = threading.Lock()


def build_key(folder, extra):
    return (folder.parent, (folder / "sources.f").read_text(), tuple(extra))


def prepare(folder, out, log):
    if not (folder / "prepare.py").exists():
        return True
    with open(log, "a") as handle:
        result = subprocess.run([sys.executable, str(folder / "prepare.py")], cwd=out,
                                stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


def build(name, folder, build_root, extra):
    out = build_root / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    key = build_key(folder, extra)
    with BUILD_LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key in BUILT:
            first_ok, first_out = BUILT[key]
            if not first_ok:
                log.write_text(f"shared build in {first_out} failed\n")
                return False, log
            shutil.copy2(first_out / "sim", out / "sim")
            log.write_text(f"sim copied from {first_out}\n")
            return prepare(folder, out, log), log
        sources = folder / "sources.f"
        cmd = ["verilator", *VERILATOR_FLAGS, *extra,
               "-F", os.path.relpath(sources, out) if RELATIVE_SOURCES else str(sources),
               "--Mdir", "obj", "-o", "../sim"]
        start = time.time()
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=out, stdout=handle, stderr=subprocess.STDOUT)
        ok = result.returncode == 0
        BUILT[key] = (ok, out)
        print(f"BUILD  {name:50} {time.time() - start:7.1f} s", flush=True)
    return ok and prepare(folder, out, log), log


def run_folder(out, run_name):
    return out / "runs" / run_name


def run(name, out, run_name, plusargs, timeout):
    # runs of one folder go in parallel and some write files, so each works in its own folder
    # with a copy of what prepare.py left
    work = run_folder(out, run_name)
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in out.iterdir():
        if item.is_file() and item.suffix != ".log" and item.name != "sim":
            shutil.copy2(item, work / item.name)
    log = out / f"{run_name}.log"
    cmd = [str(out / "sim"), "+verilator+rand+reset+2", *plusargs]
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    text = log.read_text(errors="replace")
    passed = (code == 0 and re.search(r"^PASS\b", text, re.M) is not None
              and re.search(r"^FAIL\b", text, re.M) is None)
    return passed, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--extended", action="store_true")
    parser.add_argument("--first-failure", action="store_true",
                        help="start no further run once a run fails other than by a time-out")
    parser.add_argument("--relative-sources", action="store_true",
                        help="give Verilator the source list by a path relative to the build folder")
    parser.add_argument("--coverage", action="store_true",
                        help="build the RTL tests with coverage and keep every run's data")
    args = parser.parse_args()
    if args.coverage:
        spec = importlib.util.spec_from_file_location("ok_coverage", DV / "coverage" / "run.py")
        coverage = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(coverage)
        coverage.install(sys.modules[__name__])
    global RELATIVE_SOURCES
    RELATIVE_SOURCES = args.relative_sources

    folders, run_names = run_filter(args.tests)
    tests, skipped = discover(folders, args.extended)
    picked_runs = {name: chosen_runs(name, run_names) for name in tests}
    known_runs = {r for folder in tests.values() for r, _ in read_runs(folder)}
    wanted = set().union(*(names for names in run_names.values() if names is not None))
    missing = sorted(wanted - known_runs)
    if missing:
        sys.exit(f"unknown run: {' '.join(missing)}")
    for name, reason in skipped.items():
        print(f"SKIP   {name}: {reason}")
    if args.list:
        for name in tests:
            print(name, " ".join(r for r, _ in read_runs(tests[name])
                                 if picked_runs[name] is None or r in picked_runs[name]))
        return 0
    if not tests:
        print("no test selected")
        return 1

    started = time.time()
    build_root = Path(args.build).resolve()
    extra = [f"+define+{d}" for d in args.define]
    known = read_known()
    results = []
    failure_seen = threading.Event()
    not_run = []

    def one(item):
        name, folder = item
        ok, log = build(name, folder, build_root, extra)
        return name, folder, ok, log

    def one_run(name, run_name, plusargs):
        if failure_seen.is_set():
            return name, run_name
        passed, code, seconds, log = run(name, build_root / name, run_name, plusargs, args.timeout)
        return name, run_name, passed, code, seconds, log

    def report(name, run_name, passed, code, seconds, log):
        key = f"{name}/{run_name}"
        listed = key in known or name in known
        # a listed run stays known only while it fails by the test's own checks, so an assertion,
        # a crash or a time-out in it still fails the suite
        if listed and not passed and not failed_by_checks(code, log):
            listed = False
        if passed:
            verdict = "PASS" if not listed else "PASS (listed as a known issue)"
        else:
            verdict = "KNOWN" if listed else "FAIL"
        print(f"{verdict:6} {key:50} {seconds:7.1f} s  exit {code}  {log}", flush=True)
        results.append((passed, listed))
        if args.first_failure and verdict == "FAIL" and code != "timeout":
            failure_seen.set()

    # one folder of each shared build is built first, and the others follow once it is done,
    # so no worker waits on another's build
    groups = {}
    for name, folder in tests.items():
        groups.setdefault(build_key(folder, extra), []).append(name)
    leaders = sorted((names[0] for names in groups.values()),
                     key=lambda name: not name.startswith("top."))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(one, (name, tests[name])) for name in leaders}
        while pending:
            done, pending = concurrent.futures.wait(pending,
                                                    return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                outcome = future.result()
                if len(outcome) == 4:
                    name, folder, ok, log = outcome
                    if name in leaders:
                        for other in groups[build_key(folder, extra)][1:]:
                            pending.add(pool.submit(one, (other, tests[other])))
                    if not ok:
                        report(name, "build", False, "build error", 0.0, log)
                        continue
                    for run_name, plusargs in read_runs(folder):
                        if picked_runs[name] is not None and run_name not in picked_runs[name]:
                            continue
                        pending.add(pool.submit(one_run, name, run_name, plusargs))
                elif len(outcome) == 2:
                    not_run.append("/".join(outcome))
                else:
                    report(*outcome)

    passed = sum(1 for p, _ in results if p)
    failed = sum(1 for p, k in results if not p and not k)
    known_failed = sum(1 for p, k in results if not p and k)
    print(f"known issues: {known_failed} listed runs failed")
    print(f"tests: {passed} passed, {failed} failed, {len(skipped)} skipped")
    if not_run:
        print(f"not run after the first failure: {len(not_run)} runs")
    print(f"time: {time.time() - started:.0f} s with {args.jobs} jobs")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
