#!/usr/bin/env python3
# Synthesis report summary

import argparse
import gzip
import os
import re
import sys

ESTIMATE_RE = re.compile(r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")
MET_RE = re.compile(r"the clock of (\d+) ps is met with ([\d.]+) ps to spare")
MISSED_RE = re.compile(r"the clock of (\d+) ps is missed by ([\d.]+) ps")
RESULT_RE = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "worst": re.compile(r"^worst slack (-?[\d.]+)$"),
    "total": re.compile(r"^total negative slack (-?[\d.]+)$"),
}
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+), ")
GROUP_RE = re.compile(r"^\s*\{(\w+) ")
INSTANCE_RE = re.compile(r"^\s+(\w+)\s+\\?(\S+)\s+\($")
LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", re.M)
FLOP_RE = re.compile(r"^\s*ff\s*\(", re.M)
MEMORY_RE = re.compile(r"^\s*memory\s*\(", re.M)


def fail(problems, text):
    problems.append(text)
    print(f"synth: {text}")


def plain(pin):
    return re.sub(r"\$_\w+?_(?=/)", "", pin)


def flop_and_macro_cells(lib_paths):
    flops = set()
    macros = set()
    for path in lib_paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as lib:
            text = lib.read()
        starts = [(match.start(), match.group(1)) for match in LIB_CELL_RE.finditer(text)]
        for index, (start, name) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            if FLOP_RE.search(text, start, end):
                flops.add(name)
            if MEMORY_RE.search(text, start, end):
                macros.add(name)
    return flops, macros


def count_by_instance(netlist_path, flops, macros):
    counts = {}
    macro_count = 0
    with open(netlist_path) as netlist:
        for line in netlist:
            match = INSTANCE_RE.match(line)
            if not match:
                continue
            cell, name = match.groups()
            unit = name.split(".", 1)[0] if "." in name else ""
            cells, registers = counts.get(unit, (0, 0))
            counts[unit] = (cells + 1, registers + (cell in flops))
            macro_count += cell in macros
    return counts, macro_count


def split_sections(lines):
    sections = {}
    name = None
    for line in lines:
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="instances to count, comma separated")
    parser.add_argument("--units-label", default="units", help="name of their sum")
    parser.add_argument("log_path")
    parser.add_argument("groups_path")
    parser.add_argument("out_dir")
    parser.add_argument("netlist_path")
    parser.add_argument("lib_paths", nargs="+")
    args = parser.parse_args()
    log_path = args.log_path
    groups_path = args.groups_path
    out_dir = args.out_dir
    netlist_path = args.netlist_path
    lib_paths = args.lib_paths
    units = [unit for unit in args.units.split(",") if unit]
    top = os.path.splitext(os.path.basename(netlist_path))[0]
    with open(log_path) as log:
        lines = [line.rstrip("\n") for line in log]
    with open(groups_path) as groups_file:
        group_names = [match.group(1) for match in map(GROUP_RE.match, groups_file) if match]
    sections = split_sections(lines)
    problems = []

    # Read the figures of the whole design
    results = {}
    for line in sections.get("results", []):
        for key, pattern in RESULT_RE.items():
            match = pattern.match(line)
            if match:
                results[key] = float(match.group(1))
    for key in RESULT_RE:
        if key not in results:
            fail(problems, f"the results section has no {key} line")
    estimate = [ESTIMATE_RE.match(line) for line in lines if line.startswith("Note: [FLOW-040]")]
    estimate_slack = None
    if len(estimate) != 1 or estimate[0] is None:
        fail(problems, "the estimate note is missing or unreadable")
    else:
        met = MET_RE.search(estimate[0].group(4))
        missed = MISSED_RE.search(estimate[0].group(4))
        if met:
            estimate_slack = float(met.group(2))
        elif missed:
            estimate_slack = -float(missed.group(2))
        else:
            fail(problems, f"the estimate note is unreadable: {estimate[0].group(4)}")
    relaxed = [line for line in lines if line.startswith("Note: [FLOW-042]")]
    for line in relaxed:
        fail(problems, f"clock out of reach: {line}")
    if "end" not in sections:
        fail(problems, "the log ends before the last report")

    # Count the cells, flops and macros of each unit by instance name
    flops, macros = flop_and_macro_cells(lib_paths)
    if not flops:
        fail(problems, "the Liberty files name no flip-flop")
    counts, macro_count = count_by_instance(netlist_path, flops, macros)
    total_cells = sum(cells for cells, _ in counts.values())
    total_flops = sum(registers for _, registers in counts.values())
    if "cells" in results and total_cells != int(results["cells"]):
        fail(problems, f"the netlist holds {total_cells} cells and the results count {int(results['cells'])}")
    for unit in units:
        if unit not in counts:
            fail(problems, f"no cell of the netlist is named under {unit}")

    # Read each path group and keep its report
    os.makedirs(os.path.join(out_dir, "groups"), exist_ok=True)
    rows = []
    for name in group_names:
        body = sections.get(f"group {name}")
        if body is None:
            fail(problems, f"group {name} has no report")
            continue
        with open(os.path.join(out_dir, "groups", f"{name}.rpt"), "w") as report:
            report.write("\n".join(body) + "\n")
        for line in body:
            if line.startswith("unmatched:"):
                fail(problems, f"group {name}: {line}")
        endpoint = next((ENDPOINT_RE.match(line) for line in body if ENDPOINT_RE.match(line)), None)
        startpoint = next((STARTPOINT_RE.match(line) for line in body if STARTPOINT_RE.match(line)), None)
        if endpoint is None or startpoint is None:
            fail(problems, f"group {name} has no worst path")
            continue
        rows.append((name, float(endpoint.group(2)), plain(startpoint.group(1)), plain(endpoint.group(1))))

    # Print the summary
    summary = []
    if len(results) == len(RESULT_RE):
        summary.append(
            f"cells {int(results['cells'])}, registers {int(results['registers'])}, area {results['area']:.1f} um2"
        )
        summary.append(
            f"ideal clocks, wires by fan-out, before repair: worst slack {results['worst']:.1f} ps, "
            f"total negative slack {results['total']:.1f} ps"
        )
    if estimate_slack is not None:
        summary.append(f"layout estimate: worst slack {estimate_slack:.1f} ps")
    summary.append("hold is not timed in synthesis")
    summary.append("")
    summary.append(f"{'instance':<14} {'cells':>8} {'flops':>8}")
    for unit in units:
        cells, registers = counts.get(unit, (0, 0))
        summary.append(f"{unit:<14} {cells:>8} {registers:>8}")
    if units:
        unit_cells = sum(counts.get(unit, (0, 0))[0] for unit in units)
        unit_flops = sum(counts.get(unit, (0, 0))[1] for unit in units)
        summary.append(f"{args.units_label:<14} {unit_cells:>8} {unit_flops:>8}")
    summary.append(f"{top:<14} {total_cells:>8} {total_flops:>8}")
    if macros:
        summary.append(f"macros {macro_count}, counted among the cells")
    summary.append("")
    summary.append("slack of each path group before repair")
    summary.append(f"{'group':<20} {'slack ps':>9}  start -> end")
    for name, slack, start, end in rows:
        summary.append(f"{name:<20} {slack:>9.1f}  {start} -> {end}")
    with open(os.path.join(out_dir, "summary.txt"), "w") as summary_file:
        summary_file.write("\n".join(summary) + "\n")
    for line in summary:
        print(f"synth: {line}")

    if estimate_slack is not None and estimate_slack < 0:
        fail(problems, f"the clock is missed by {-estimate_slack:.1f} ps by the layout estimate")
    if problems:
        print(f"synth: FAILED, {len(problems)} problems")
        return 1
    negative = [name for name, slack, _, _ in rows if slack < 0]
    if negative:
        print(f"synth: groups with negative slack before repair: {' '.join(negative)}")
    print("synth: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
