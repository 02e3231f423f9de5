#!/usr/bin/env python3
"""Print the synthesis and timing figures of one flow run.

Usage: summary.py WORK [UNIT [placement]]

Without UNIT the whole block is read from the flow's own post-synthesis report.
A unit run also reads the multiplier cells and the slow-corner paths that the
unit targets write into WORK, and the figures go to WORK/summary.json as well.
"""
import json
import re
import sys
from pathlib import Path

MACRO_PREFIX = "RM_IHPSG13_"
RAM_LIMIT_BITS = 4096
FLOP_PATTERN = re.compile(r"^sg13g2_(s?df|dfrbp)")
BUFFER_PATTERN = re.compile(r"^sg13g2_buf_")


def section(text, title):
    match = re.search(re.escape(title) + r"\n-+\n(.*?)(?:\n=+\n|\Z)", text, re.S)
    return match.group(1) if match else ""


def synthesis_figures(reports, design):
    stat = (reports / "synth_stat.txt").read_text()
    cells = int(re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M).group(1))
    area = float(re.search(r"Chip area for module '\\" + re.escape(design) + r"': ([\d.]+)", stat).group(1))
    sequential = re.search(r"of which used for sequential elements: ([\d.]+)", stat)
    macros = {}
    macro_area = 0.0
    flops = 0
    buffers = 0
    for count, type_area, name in re.findall(r"^\s+(\d+)\s+(\S+)\s+(sg13g2_\S+|" + MACRO_PREFIX + r"\S+)$", stat, re.M):
        if name.startswith(MACRO_PREFIX):
            macros[name] = int(count)
            macro_area += float(type_area)
        elif FLOP_PATTERN.match(name):
            flops += int(count)
        elif BUFFER_PATTERN.match(name):
            buffers += int(count)
    return {
        "cells": cells,
        "standard_cells": cells - sum(macros.values()),
        "area_um2": area,
        "standard_cell_area_um2": area - macro_area,
        "sequential_area_um2": float(sequential.group(1)) if sequential else 0.0,
        "flip_flops": flops,
        "buffers": buffers,
        "macros": macros,
    }


def placement_figures(logs):
    """Cells after placement, once the resizer has removed the netlist's buffers and buffered again."""
    metrics = json.loads((logs / "3_5_place_dp.json").read_text())
    return {
        "placed_standard_cells": metrics["detailedplace__design__instance__count__stdcell"],
        "placed_standard_cell_area_um2": metrics["detailedplace__design__instance__area__stdcell"],
    }


def multiplier_figures(rtlil):
    """Count $mul cells, split by whether an operand is a constant."""
    variable = 0
    constant = 0
    widths = {}
    for cell in re.findall(r"^\s*cell \$mul .*?^\s*end$", rtlil, re.M | re.S):
        operands = dict(re.findall(r"connect \\([AB]) (.*)$", cell, re.M))
        if any(re.fullmatch(r"\d+'[01xz]+", value.strip()) for value in operands.values()):
            constant += 1
            continue
        variable += 1
        a_width = int(re.search(r"A_WIDTH (\d+)", cell).group(1))
        b_width = int(re.search(r"B_WIDTH (\d+)", cell).group(1))
        key = f"{max(a_width, b_width)}x{min(a_width, b_width)}"
        widths[key] = widths.get(key, 0) + 1
    return {"multipliers": variable, "constant_multipliers": constant, "multiplier_widths": widths}


def timing_figures(path):
    """Read the path lines of syn/timing.tcl."""
    if not path.exists():
        return None
    text = path.read_text()
    lists = {"path": [], "internal": [], "hold": [], "input": [], "output": []}
    for label, slack, depth, buffers, start, end in re.findall(
        r"^(path|internal|hold|input|output) (\S+) (\d+) (\d+) (\S+) (\S+)$", text, re.M
    ):
        lists[label].append(
            {"slack_ns": float(slack), "depth": int(depth), "buffers": int(buffers), "from": start, "to": end}
        )
    tns = re.search(r"^tns max (\S+)$", text, re.M)
    if not lists["path"] or not lists["internal"] or not tns:
        raise SystemExit(f"summary.py: {path}: no path, internal path or tns line")
    if re.search(r"^stage placement$", text, re.M) and not lists["hold"]:
        raise SystemExit(f"summary.py: {path}: no hold path after placement")
    return {
        "worst_slack_ns": lists["path"][0]["slack_ns"],
        "internal_slack_ns": lists["internal"][0]["slack_ns"],
        "tns_ns": float(tns.group(1)),
        "paths": lists["path"],
        "internal_paths": lists["internal"],
        "hold_paths": lists["hold"],
        "input_paths": lists["input"],
        "output_paths": lists["output"],
    }


def check_memories(results):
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
    return writable


def print_timing(label, timing):
    print(f"{label:17s}{timing['worst_slack_ns']:.3f} ns, tns {timing['tns_ns']:.3f} ns (slow corner)")
    worst_paths = [("any path", timing["paths"][0]), ("register to register", timing["internal_paths"][0])]
    if timing["input_paths"]:
        worst_paths.append(("from an input", timing["input_paths"][0]))
    if timing["output_paths"]:
        worst_paths.append(("to an output", timing["output_paths"][0]))
    for kind, worst in worst_paths:
        print(f"  {kind}, {worst['slack_ns']:.3f} ns")
        print(f"    from         {worst['from']}")
        print(f"    to           {worst['to']}")
        print(f"    depth        {worst['depth']} cells, {worst['buffers']} of them buffers or inverters")
    if timing["hold_paths"]:
        worst = timing["hold_paths"][0]
        print(f"hold, fast corner, ideal clock, {worst['slack_ns']:.3f} ns")
        print(f"    from         {worst['from']}")
        print(f"    to           {worst['to']}")


def main():
    work = Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) > 2 else "ok_ofdm_rx"
    placed = len(sys.argv) > 3 and sys.argv[3] == "placement"
    reports = work / "reports" / "ihp-sg13g2" / design / "base"
    results = work / "results" / "ihp-sg13g2" / design / "base"
    logs = work / "logs" / "ihp-sg13g2" / design / "base"

    figures = synthesis_figures(reports, design)
    print(f"design           {design}")
    print(f"cells            {figures['cells']} ({figures['standard_cells']} standard cells)")
    print(f"area             {figures['area_um2']:.0f} um2 ({figures['standard_cell_area_um2']:.0f} um2 standard cells)")
    print(f"flip-flops       {figures['flip_flops']}")
    print(f"buffers          {figures['buffers']}")
    print(f"macros           {sum(figures['macros'].values())}")
    for name, count in sorted(figures["macros"].items()):
        print(f"  {count:4d}  {name}")

    if len(sys.argv) > 2:
        figures.update(multiplier_figures((work / "multipliers.il").read_text()))
        print(f"multipliers      {figures['multipliers']} ({figures['constant_multipliers']} more by a constant)")
        for key, count in sorted(figures["multiplier_widths"].items()):
            print(f"  {count:4d}  {key}")
        figures["synthesis_timing"] = timing_figures(work / "timing_synthesis.txt")
        print_timing("setup, synthesis", figures["synthesis_timing"])
        if placed:
            figures.update(placement_figures(logs))
            print(f"placed cells     {figures['placed_standard_cells']} standard cells, "
                  f"{figures['placed_standard_cell_area_um2']:.0f} um2")
            figures["placement_timing"] = timing_figures(work / "timing_placement.txt")
            print_timing("setup, placement", figures["placement_timing"])
        (work / "summary.json").write_text(json.dumps(figures, indent=1) + "\n")
    else:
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

    writable = check_memories(results)
    if writable:
        print("writable arrays above 4,096 bits outside the RAM wrappers:")
        for name in writable:
            print(f"  {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
