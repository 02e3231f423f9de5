#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy.

For each id given, the fault of the mutant table is applied to a copy of the
tree, and equivalence/<id>.eqy is run with {root} (this tree), {gold} (the
original) and {gate} (the copy) filled in. It fails unless eqy reports PASS.
A mutant that is equivalent only under a rule of its inputs is proved instead
by equivalence/<id>.sby, a SymbiYosys miter of both copies. There the mutated
file's modules take the suffix _gate, and {gate_file} names that file.
"""

import os
import re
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
        miter = HERE / "equivalence" / f"{mutant}.sby"
        if miter.exists():
            mutated = (work / "tree" / rows[mutant]["file"]).read_text()
            gate_file = work / "gate" / Path(rows[mutant]["file"]).name
            gate_file.parent.mkdir(parents=True, exist_ok=True)
            gate_file.write_text(re.sub(r"^module (\w+)", r"module \1_gate", mutated, flags=re.M))
            config = miter.read_text().format(root=ROOT, gold=ROOT, gate=work / "tree", gate_file=gate_file)
            (work / f"{mutant}.sby").write_text(config)
            command = ["sby", "-f", f"{mutant}.sby"]
            tool = "sby"
        else:
            config = (HERE / "equivalence" / f"{mutant}.eqy").read_text()
            config = config.format(root=ROOT, gold=ROOT, gate=work / "tree")
            (work / f"{mutant}.eqy").write_text(config)
            command = ["eqy", "-f", f"{mutant}.eqy", "-d", "eqy"]
            tool = "eqy"
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                env={**os.environ, "TMPDIR": "/tmp"})
        (work / f"{tool}.log").write_text(result.stdout + result.stderr)
        verdict = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
        failed += verdict != "PASS"
        print(f"{mutant} {verdict}: equivalence by {tool}, log {work / (tool + '.log')}")
    print(f"proofs: {len(sys.argv) - 1 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
