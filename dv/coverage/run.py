#!/usr/bin/env python3
"""Report the coverage of rtl/ against the target, and which cover points were
hit, from the data that make test COVERAGE=1 leaves in the build folder
(dv/run_tests.py --coverage, which calls install below). With no data there,
run the test suite with coverage first; the target then also fails when a run
fails that known_issues.txt does not list. Data older than its run's log fails.
Tests whose sources name no RTL (the model's own tests) run without coverage.
Exclusions come only from exclusions.txt beside this script, one a line:
a path under the repository, optionally :LINE or :FIRST-LAST, then the reason.
"""

import argparse
import collections
import importlib.util
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
TARGET = 90.0
STALE_SECONDS = 30
COVER_PREFIX = "dv/coverage/ok_cover_"


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    sys.modules["run_tests"] = module
    spec.loader.exec_module(module)
    return module


def read_exclusions():
    entries = []
    bad = []
    path = HERE / "exclusions.txt"
    if not path.exists():
        return entries, bad
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        match = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?)?$", fields[0])
        if len(fields) < 2 or not fields[1].strip() or not match:
            bad.append(f"exclusions.txt line {number}: needs a path and a reason")
            continue
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3)) if match.group(3) else first
        entries.append((match.group(1), first, last, fields[1].strip()))
    return entries, bad


def excluded(entries, path, line):
    for file, first, last, _ in entries:
        if file == path and (first is None or first <= line <= last):
            return True
    return False


def parse(merged):
    points = collections.defaultdict(int)
    for text in merged.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            continue
        keys = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
        file = Path(keys.get("f", ""))
        try:
            relative = file.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            relative = file.as_posix()
        kind = keys.get("t", "")
        hierarchy = keys.get("h", "") if kind in ("user", "covergroup") else ""
        point = (relative, int(keys.get("l", 0)), keys.get("n", ""), kind, keys.get("o", ""),
                 hierarchy)
        points[point] += int(match.group(2))
    return points


def test_folder(name):
    return ROOT / "dv" / name.replace(".", "/")


def expanded_sources(folder):
    sources = (folder / "sources.f").read_text()
    for line in sources.splitlines():
        if line.startswith("-F ") and (folder / line[3:].strip()).exists():
            sources += (folder / line[3:].strip()).read_text()
    return sources


def has_rtl(folder):
    return "rtl/" in expanded_sources(folder)


def in_scope(path):
    return (path.startswith("rtl/") and not path.endswith("_checker.sv")
            and not path.endswith("_bind.sv"))


def install(runner):
    """Make the runner build RTL tests with coverage and keep each run's data beside its log."""
    plain_build = runner.build
    plain_run = runner.run

    # the runner shares one build among folders with the same sources.f; the dump is added
    # where the test bench has a C++ main of the whole block or the register file
    def build(name, folder, root, extra):
        if not has_rtl(folder):
            return plain_build(name, folder, root, extra)
        sources = expanded_sources(folder)
        # the checkers are found by module name, so they are read after the packages
        added = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000", "-y", str(HERE),
                 "+libext+.sv", str(HERE / "ok_cover_bind.sv")]
        if "--exe" in sources and ("ok_ofdm_rx" in sources or "regs.f" in sources):
            added += [str(HERE / "ok_coverage_dump_bind.sv"), str(HERE / "ok_coverage_dump.cpp")]
        return plain_build(name, folder, root, [*extra, *added])

    def run(name, out, run_name, plusargs, timeout):
        if not has_rtl(test_folder(name)):
            return plain_run(name, out, run_name, plusargs, timeout)
        data = out / f"coverage_{run_name}.dat"
        dump = runner.run_folder(out, run_name) / "coverage_dump.dat"
        data.unlink(missing_ok=True)
        dump.unlink(missing_ok=True)
        result = plain_run(name, out, run_name, [*plusargs, f"+verilator+coverage+file+{data}"], timeout)
        if dump.exists():
            dump.rename(data)
        return result

    runner.build = build
    runner.run = run


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    build_root = Path(args.build).resolve()
    entries, bad = read_exclusions()
    for message in bad:
        print(f"FAIL {message}")
    if bad:
        return 1

    tests_failed = 0
    if not any(build_root.glob("*/coverage_*.dat")):
        print(f"no coverage data in {build_root}, so the suite runs with coverage first")
        runner = load_runner()
        sys.argv = ["run_tests.py", "--build", str(build_root), "-j", str(args.jobs),
                    "--timeout", str(args.timeout), "--coverage", *args.tests]
        tests_failed = runner.main()

    # every run must have left its data
    missing = []
    for log in sorted(build_root.glob("*/*.log")):
        if log.name == "build.log" or not has_rtl(test_folder(log.parent.name)):
            continue
        data = log.parent / f"coverage_{log.stem}.dat"
        # the data is written as the run ends, so data well before the end of its log is stale
        if not data.exists() or data.stat().st_mtime < log.stat().st_mtime - STALE_SECONDS:
            missing.append(f"{log.parent.name}/{log.stem}")
    files = sorted(build_root.glob("*/coverage_*.dat"))
    if not files:
        print("FAIL no coverage data")
        return 1
    merged = build_root / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True,
                   stdout=subprocess.DEVNULL)
    points = parse(merged)

    # line and branch coverage per unit
    table = collections.defaultdict(lambda: collections.Counter())
    uncovered = collections.defaultdict(list)
    skipped = 0
    for (path, line, _, kind, _, _), count in points.items():
        if kind not in ("line", "branch") or not in_scope(path):
            continue
        if excluded(entries, path, line):
            skipped += 1
            continue
        unit = path.split("/")[1]
        for key in (unit, "total"):
            table[key][kind] += 1
            table[key][kind + "_hit"] += count > 0
        if not count:
            uncovered[path].append((line, kind))

    # the points never reached, for the exclusion decisions
    with open(build_root / "uncovered.txt", "w") as handle:
        for path in sorted(uncovered):
            rows = sorted(set(uncovered[path]))
            lines = sum(1 for _, kind in rows if kind == "line")
            branches = sum(1 for _, kind in rows if kind == "branch")
            where = " ".join(f"{line}{'b' if kind == 'branch' else ''}" for line, kind in rows)
            handle.write(f"{path} lines {lines} branches {branches}: {where}\n")

    def percent(counter, kind):
        return 100.0 * counter[kind + "_hit"] / counter[kind] if counter[kind] else 0.0

    print(f"\n{'unit':12} {'lines':>16} {'branches':>16}")
    for unit in sorted(u for u in table if u != "total") + ["total"]:
        counter = table[unit]
        print(f"{unit:12} {counter['line_hit']:6}/{counter['line']:<6} {percent(counter, 'line'):5.1f}%"
              f" {counter['branch_hit']:6}/{counter['branch']:<6} {percent(counter, 'branch'):5.1f}%")
    print(f"excluded points: {skipped} ({len(entries)} exclusions)")

    # cover points of the test plan: cover properties by label, covergroup bins by group,
    # coverpoint or cross, and bin
    named = collections.defaultdict(int)
    for (path, _, _, kind, comment, hierarchy), count in points.items():
        if not path.startswith(COVER_PREFIX):
            continue
        if kind == "user":
            named[comment] += count
        elif kind == "covergroup":
            named[hierarchy] += count
    print()
    for label, count in sorted(named.items()):
        print(f"{'HIT ' if count else 'MISS'} {label:44} {count}")
    unhit = [label for label, count in named.items() if not count]

    total = table["total"]
    line_ok = percent(total, "line") >= TARGET
    branch_ok = percent(total, "branch") >= TARGET
    print()
    for run_name in missing:
        print(f"FAIL no coverage data from {run_name}, or data older than its run")
    if not named:
        print("FAIL no cover point data")
    print(f"coverage: lines {percent(total, 'line'):.1f}%, branches {percent(total, 'branch'):.1f}%"
          f" (target {TARGET:.0f}%), cover points {len(named) - len(unhit)} of {len(named)} hit,"
          f" test runs failed: {'yes' if tests_failed else 'no'}")
    print(f"points never reached: {build_root / 'uncovered.txt'}")
    ok = line_ok and branch_ok and not unhit and named and not missing and not tests_failed
    print("coverage: PASS" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
