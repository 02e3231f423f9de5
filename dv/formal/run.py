#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal and summarize the results.

A proof passes only when sby reports PASS. A failed, errored, undecided or
timed-out proof counts as failed.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"


def read_sections(path):
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            current = header.group(1)
            sections[current] = []
        elif current is not None and line.strip() and not line.startswith("#"):
            sections[current].append(line.strip())
    return sections


def for_task(lines, task):
    selected = []
    for line in lines:
        match = re.match(r"^([\w~ ]+):\s+(.*)$", line)
        if match:
            names = match.group(1).split()
            if task in names or any(n.startswith("~") and n[1:] != task for n in names):
                selected.append(match.group(2))
        else:
            selected.append(line)
    return selected


def describe(sections, task):
    options = dict(line.split(None, 1) for line in for_task(sections.get("options", []), task)
                   if len(line.split(None, 1)) == 2)
    engines = "; ".join(for_task(sections.get("engines", []), task))
    mode = options.get("mode", "?")
    if mode in ("bmc", "cover"):
        mode = f"{mode} depth {options.get('depth', '20')}"
    return mode, engines


def discover():
    proofs = []
    for sby in sorted(FORMAL.rglob("*.sby")):
        sections = read_sections(sby)
        tasks = sections.get("tasks", [None])
        for task in tasks:
            name = sby.parent.relative_to(FORMAL).as_posix()
            if sby.stem != sby.parent.name:
                name += "/" + sby.stem
            if task:
                name += "/" + task
            proofs.append((name, sby, task, *describe(sections, task)))
    return proofs


def run(proof, build, timeout):
    name, sby, task, mode, engines = proof
    # one folder per task, because sby keeps a status database beside the prefix
    prefix = build / name.replace("/", "_") / sby.stem
    cmd = ["sby", "-f", "--prefix", str(prefix), sby.name]
    if task:
        cmd.append(task)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=sby.parent, env=env, capture_output=True, text=True,
                                timeout=timeout)
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") + "\nTIMEOUT"
    seconds = time.time() - start
    workdir = prefix.parent / (prefix.name + ("_" + task if task else ""))
    (build / (name.replace("/", "_") + ".log")).write_text(text)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else ("TIMEOUT" if "TIMEOUT" in text else "ERROR")
    detail = ""
    failed = re.findall(r"failed assertion \S+ at (\S+) step (\d+)", text)
    if failed:
        detail = f"assertion {failed[0][0]} fails at step {failed[0][1]}"
    unreached = re.findall(r"unreached cover statement \S+ at (\S+)", text)
    if unreached:
        detail = f"cover {unreached[0]} unreached"
    return name, mode, engines, status, seconds, detail, workdir


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("proofs", nargs="*", help="run only proofs whose name starts with these")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    proofs = discover()
    if args.proofs:
        proofs = [p for p in proofs if any(p[0].startswith(s) for s in args.proofs)]
    if not proofs:
        print("formal: no proof found")
        return 1

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, p, build, args.timeout) for p in proofs]
        for future in futures:
            name, mode, engines, status, seconds, detail, workdir = future.result()
            ok = status == "PASS"
            passed += ok
            failed += not ok
            verdict = "PASS" if ok else "FAIL"
            line = f"{verdict:5} {name:28} {mode:16} {engines:18} {status:8} {seconds:7.1f} s"
            if detail:
                line += f"  {detail}"
            if not ok:
                line += f"  {workdir}"
            print(line, flush=True)
    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
