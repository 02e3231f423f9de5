#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails, by a check, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is not a
kill. A mutant's runs stop at its first killing run. Only units named in
ci_units.txt are run unless --all is given. A survivor fails the run unless
waivers.tsv gives it a reason.
"""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"


def load(name):
    path = HERE / name
    if not path.exists():
        return []
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def apply(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "sw"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder, ignore=shutil.ignore_patterns("build"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def run_one(row, build, python, timeout):
    work = build / row["id"]
    if not apply(row, work / "tree"):
        return row, "line gone"
    cmd = [python, str(work / "tree" / "dv" / "run_tests.py"), "--build", str(work / "build"), "-j", "1",
           "--timeout", str(timeout), "--first-failure", "--relative-sources",
           row["test"]]
    result = subprocess.run(cmd, capture_output=True, text=True)
    (work / "result.log").write_text(result.stdout + result.stderr)

    # the compiler cache keeps what later mutants reuse, so the copy and its build can go
    shutil.rmtree(work / "tree", ignore_errors=True)
    shutil.rmtree(work / "build", ignore_errors=True)
    if "build error" in result.stdout or "exit build error" in result.stdout:
        return row, "no build"
    if "exit timeout" in result.stdout:
        return row, "time-out"
    return row, "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--all", action="store_true")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = load("mutants.tsv")
    if not rows:
        print("FAIL: the mutant table is empty or missing")
        return 1
    units = set()
    if (HERE / "ci_units.txt").exists():
        units = {line.split("#")[0].strip() for line in (HERE / "ci_units.txt").read_text().splitlines()}
        units.discard("")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    elif not args.all:
        rows = [row for row in rows if row["test"] in units]
    waivers = {row["id"]: row["reason"] for row in load("waivers.tsv")}
    build = Path(args.build).resolve()

    # the first mutant of each test builds alone, and the others wait for it and then find every
    # file their own line leaves alone in the compiler cache
    firsts = {}
    for row in rows:
        firsts.setdefault(row["test"], row["id"])
    built = {test: threading.Event() for test in firsts}
    rows.sort(key=lambda row: row["id"] != firsts[row["test"]])

    def one(row):
        if row["id"] != firsts[row["test"]]:
            built[row["test"]].wait()
        try:
            return run_one(row, build, sys.executable, args.timeout)
        finally:
            built[row["test"]].set()

    outcome = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict = future.result()
            note = f"  waived: {waivers[row['id']]}" if row["id"] in waivers else ""
            print(f"{row['id']:4} {verdict:9} {row['test']:18} {row['file']}:{row['line']}{note}", flush=True)
            outcome.append((row, verdict))

    bad = [row for row, verdict in outcome if verdict != "killed" and row["id"] not in waivers]
    killed = sum(1 for _, verdict in outcome if verdict == "killed")
    print(f"mutants: {killed} passed, {len(bad)} failed")
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
