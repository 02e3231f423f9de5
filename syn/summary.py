#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

DESIGN = "ok_ofdm_rx"
MACRO_PREFIX = "RM_IHPSG13_"
RAM_LIMIT_BITS = 4096


def section(text, title):
    match = re.search(re.escape(title) + r"\n-+\n(.*?)(?:\n=+\n|\Z)", text, re.S)
    return match.group(1) if match else ""


def main():
    work = Path(sys.argv[1])
    reports = work / "reports" / "ihp-sg13g2" / DESIGN / "base"
    results = work / "results" / "ihp-sg13g2" / DESIGN / "base"

    # cells and area
    stat = (reports / "synth_stat.txt").read_text()
    cells = int(re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M).group(1))
    area = float(re.search(r"Chip area for module '\\" + DESIGN + r"': ([\d.]+)", stat).group(1))
    macros = {}
    macro_area = 0.0
    for count, type_area, name in re.findall(
        r"^\s+(\d+)\s+(\S+)\s+(" + MACRO_PREFIX + r"\S+)$", stat, re.M
    ):
        macros[name] = int(count)
        macro_area += float(type_area)

    print(f"cells            {cells} ({cells - sum(macros.values())} standard cells)")
    print(f"area             {area:.0f} um2 ({area - macro_area:.0f} um2 standard cells)")
    print(f"macros           {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {count:4d}  {name}")

    # timing before placement, reset nets excluded
    timing = (reports / "1_Post_synthesis.rpt").read_text()
    worst = section(timing, "Post synthesis report_worst_slack").strip()
    tns = section(timing, "Post synthesis report_tns").strip()
    path = section(timing, "Post synthesis report_checks -path_delay max")
    corner = re.search(r"^Corner: (\S+)", path, re.M)
    start = re.search(r"^Startpoint: (.*)$", path, re.M)
    end = re.search(r"^Endpoint: (.*)$", path, re.M)
    print(f"setup            {worst}, {tns}")
    if corner:
        print(f"  corner         {corner.group(1)}")
    if start and end:
        print(f"  from           {start.group(1)}")
        print(f"  to             {end.group(1)}")

    # Arrays above the RAM limit must be read-only tables, since the flow's
    # own limit is raised for them.
    memories = json.loads((results / "mem.json").read_text())
    writable = []
    for module, info in memories["modules"].items():
        for name, cell in info["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            bits = int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2)
            if bits > RAM_LIMIT_BITS and int(parameters.get("WR_PORTS", "0"), 2) > 0:
                writable.append(f"{module}/{name} ({bits} bits)")
    if writable:
        print("writable arrays above 4,096 bits outside the RAM wrappers:")
        for name in writable:
            print(f"  {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
