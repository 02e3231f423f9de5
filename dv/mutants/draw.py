#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

Candidate lines are RTL statements of the units (not the package, the
interfaces or the checkers). They are split into control and datapath lines,
each list is shuffled by shuf with a fixed random source, and the first lines
that some operator can change are taken, half from each list. The operator is
the first one in OPERATORS that applies to the line. Rows already in the table
are kept and later draws only add rows.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED_TEXT = "okotoks-ofdm mutant draw"

# unit folder -> test that must catch a fault in it
UNIT_TESTS = {
    "frontend": "unit.frontend",
    "detect": "unit.detect",
    "cfo_coarse": "unit.cfo_coarse",
    "framer": "unit.framer",
    "timing": "unit.timing",
    "fft": "unit.fft",
    "chest": "unit.chest",
    "pilot": "unit.pilot",
    "eq": "unit.eq",
    "demap": "unit.demap",
    "packer": "unit.packer",
    "regs": "unit.regs",
}

CONTROL_WORDS = re.compile(
    r"(?<![A-Za-z0-9])(state|valid|ready|count|counter|busy|start|done|last|first|enable|en|we|"
    r"rd_en|wr_en|req|grant|full|empty|pending|armed|marker|poison|bank|pointer|ptr|slot|write|"
    r"read|rst_n|reset|flush|abort|open|close|fetch|credit|take|send|pop|push)(?![A-Za-z0-9])")

SKIP_STARTS = ("module", "input", "output", "import", "localparam", "parameter", "typedef", "logic",
               "end", "begin", "for", "function", "task", "case", "default", "generate", "genvar",
               "always", "assert", "bind", "`")

# (name, pattern, replacement): the first match on the line is replaced
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<![<])<=(?=\s*[^=]*[<>=!&|])", "<"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![->:])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("shift-right-less", r">>>\s*(\d+)", None),
    ("invert-not", r"!\s*(\w)", r"\1"),
]


def candidates():
    rows = []
    for unit in UNIT_TESTS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith(("_checker.sv", "_bind.sv")) or "twiddle" in path.name or "table" in path.name:
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//", 1)[0]
                if not code.strip() or code.strip().startswith(SKIP_STARTS):
                    continue
                if "=" not in code and "if" not in code and "?" not in code:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                rows.append((path.relative_to(ROOT).as_posix(), number, code.rstrip(), kind, unit))
    return rows


def outside_brackets(code, position):
    depth = 0
    for character in code[:position]:
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
    return depth == 0


def mutate(code):
    for name, pattern, replacement in OPERATORS:
        match = next((m for m in re.finditer(pattern, code) if outside_brackets(code, m.start())), None)
        if not match:
            continue
        if name == "shift-right-less":
            amount = int(match.group(1))
            if amount == 0:
                continue
            new = code[:match.start()] + f">>> {amount - 1}" + code[match.end():]
        else:
            new = code[:match.start()] + re.sub(pattern, replacement, match.group(0), count=1) + code[match.end():]
        if new != code:
            return name, new
    return None


def shuffled(lines):
    source = ROOT / "build" / "mutant_seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((SEED_TEXT * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], int(row["line"])) for row in existing}

    rows = candidates()
    keyed = {f"{file}:{number}": (file, number, code, kind, unit) for file, number, code, kind, unit in rows}
    picked = {"control": [], "datapath": []}
    want = {kind: args.count // 2 - sum(1 for row in existing if row["kind"] == kind) for kind in picked}
    for key in shuffled(sorted(keyed)):
        file, number, code, kind, unit = keyed[key]
        if (file, number) in taken or len(picked[kind]) >= want[kind]:
            continue
        result = mutate(code)
        if result:
            picked[kind].append((file, number, code, kind, unit, *result))

    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    fields = ["id", "file", "line", "kind", "operator", "old", "new", "test"]
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for file, number, code, kind, unit, operator, new in picked["control"] + picked["datapath"]:
            writer.writerow({"id": f"M{next_id:02d}", "file": file, "line": number, "kind": kind,
                             "operator": operator, "old": code.strip(), "new": new.strip(),
                             "test": UNIT_TESTS[unit]})
            next_id += 1
    print(f"{len(existing) + len(picked['control']) + len(picked['datapath'])} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
