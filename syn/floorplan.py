#!/usr/bin/env python3
"""Size the die of one unit from its synthesis area and port count.

Usage: floorplan.py WORK UNIT > WORK/floorplan.mk
"""
import json
import math
import os
import re
import sys
from pathlib import Path

CELL_UTILIZATION = 0.45
MACRO_MARGIN = 1.3
PIN_PITCH_UM = 1.05
MINIMUM_CORE_UM = 100.0
CORE_INSET_UM = 20.0


def main():
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    reports = work / "reports" / "ihp-sg13g2" / unit / "base"
    results = work / "results" / "ihp-sg13g2" / unit / "base"
    summary = json.loads((work / "summary.json").read_text())
    halo = [float(value) for value in os.environ.get("MACRO_PLACE_HALO", "20 20").split()]

    # macros with their halo, and some room to place them
    lef_dir = Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "lef"
    macro_area = 0.0
    widest = 0.0
    for name, count in summary["macros"].items():
        lef = (lef_dir / f"{name}.lef").read_text()
        width, height = (float(value) for value in re.search(r"SIZE ([\d.]+) BY ([\d.]+)", lef).groups())
        macro_area += count * (width + 2 * halo[0]) * (height + 2 * halo[1])
        widest = max(widest, width + 2 * halo[0], height + 2 * halo[1])

    # every port bit needs its own slot on the die edge
    top = json.loads((results / "mem.json").read_text())["modules"][unit]
    pins = sum(len(port["bits"]) for port in top["ports"].values())

    side = math.sqrt(summary["standard_cell_area_um2"] / CELL_UTILIZATION + MACRO_MARGIN * macro_area)
    side = max(side, widest, MINIMUM_CORE_UM, pins * PIN_PITCH_UM / 4 - 2 * CORE_INSET_UM)
    side = math.ceil(side / 10) * 10
    die = side + 2 * CORE_INSET_UM
    print(f"# {unit}: {pins} port bits")
    print(f"export DIE_AREA = 0 0 {die:.0f} {die:.0f}")
    print(f"export CORE_AREA = {CORE_INSET_UM:.0f} {CORE_INSET_UM:.0f} {die - CORE_INSET_UM:.0f} {die - CORE_INSET_UM:.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
