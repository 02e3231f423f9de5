#!/usr/bin/env python3
"""Print one unit's generic-gate figures from the stat report of syn/gates.tcl.

Usage: gates.py REPORT UNIT
"""
import re
import sys
from pathlib import Path


def main():
    report = Path(sys.argv[1]).read_text()
    unit = sys.argv[2]
    cells = re.search(r"^\s+(\d+)\s+cells$", report, re.M)
    products = Path(sys.argv[1] + ".products").read_text()
    multipliers = re.search(r"(\d+) objects", products)
    if not cells or not multipliers:
        raise SystemExit(f"gates.py: {sys.argv[1]}: no cell count or multiplier line")
    flops = sum(int(count) for count in re.findall(r"^\s+(\d+)\s+\$_S?DFF\S*$", report, re.M))
    macros = sum(int(count) for count in re.findall(r"^\s+(\d+)\s+RM_IHPSG13_\S+$", report, re.M))
    print(f"{unit} cells {cells.group(1)} flip-flops {flops} multipliers {multipliers.group(1)} macros {macros}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
