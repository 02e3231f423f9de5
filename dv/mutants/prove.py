#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy.

For each id given, the fault of the mutant table is applied to a copy of the
tree, and equivalence/<id>.eqy is run with {root} (this tree), {gold} (the
original) and {gate} (the copy) filled in. It fails unless eqy reports PASS.
"""

import os
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
from run import apply, load  # noqa: E402


def main():
    rows = {row["id"]: row for row in load("mutants.tsv")}
    build = ROOT / "build" / "mutant_proofs"
    failed = 0
    for mutant in sys.argv[1:]:
        work = build / mutant
        if not apply(rows[mutant], work / "tree"):
            print(f"{mutant} FAIL: line gone")
            failed += 1
            continue
        config = (HERE / "equivalence" / f"{mutant}.eqy").read_text()
        config = config.format(root=ROOT, gold=ROOT, gate=work / "tree")
        (work / f"{mutant}.eqy").write_text(config)
        result = subprocess.run(["eqy", "-f", f"{mutant}.eqy", "-d", "eqy"], cwd=work,
                                capture_output=True, text=True, env={**os.environ, "TMPDIR": "/tmp"})
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        verdict = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
        failed += verdict != "PASS"
        print(f"{mutant} {verdict}: equivalence by eqy, log {work / 'eqy.log'}")
    print(f"proofs: {len(sys.argv) - 1 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
