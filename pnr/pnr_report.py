#!/usr/bin/env python3
# Layout report check

import os
import re
import sys

FIGURE_RES = {
    "unit": re.compile(r"^time unit (\w+)$"),
    "setup WC": re.compile(r"^setup WC worst (-?[\d.]+) total (-?[\d.]+)$"),
    "setup BC": re.compile(r"^setup BC worst (-?[\d.]+) total (-?[\d.]+)$"),
    "hold BC": re.compile(r"^hold BC worst (-?[\d.]+) total (-?[\d.]+)$"),
    "hold WC": re.compile(r"^hold WC worst (-?[\d.]+) total (-?[\d.]+)$"),
    "cells": re.compile(r"^cells (\d+) flops (\d+) latches (\d+)$"),
    "area": re.compile(r"^core area ([\d.]+) um2 cell area ([\d.]+) um2 utilization ([\d.]+) %$"),
    "unrouted": re.compile(r"^unrouted nets (\d+)$"),
    "end": re.compile(r"^end$"),
}
UNROUTED_NET_RE = re.compile(r"^unrouted net (\S+)$")
VIOLATIONS_RE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")
DRC_ENTRY_RE = re.compile(r"^\s*violation type: ")


def main():
    flow_dir, top = sys.argv[1:3]
    reports = os.path.join(flow_dir, "reports", "asap7", top, "base")
    logs = os.path.join(flow_dir, "logs", "asap7", top, "base")
    problems = []

    def fail(text):
        problems.append(text)
        print(f"pnr: {text}")

    # Read the figures that the final step wrote
    figures = {}
    figures_path = os.path.join(reports, "6_figures.rpt")
    if not os.path.isfile(figures_path):
        fail(f"{figures_path} is missing")
    else:
        with open(figures_path) as report:
            for line in report:
                line = line.rstrip("\n")
                if UNROUTED_NET_RE.match(line):
                    print(f"pnr: {line}")
                    continue
                for key, pattern in FIGURE_RES.items():
                    match = pattern.match(line)
                    if match:
                        figures[key] = match.groups()
                        break
                else:
                    fail(f"unparsed line in 6_figures.rpt: {line}")
        for key in FIGURE_RES:
            if key not in figures:
                fail(f"6_figures.rpt has no {key} line")

    # Read the violation count of the last pass of the detailed router
    route_log = os.path.join(logs, "5_2_route.log")
    violations = None
    if not os.path.isfile(route_log):
        fail(f"{route_log} is missing")
    else:
        with open(route_log) as log:
            counts = [VIOLATIONS_RE.search(line) for line in log]
        counts = [int(match.group(1)) for match in counts if match]
        if not counts:
            fail("the route log has no violation count")
        else:
            violations = counts[-1]

    # The router's DRC report must list as many entries
    drc_path = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.isfile(drc_path):
        fail(f"{drc_path} is missing")
    else:
        with open(drc_path) as report:
            entries = sum(1 for line in report if DRC_ENTRY_RE.match(line))
        if violations is not None and entries != violations:
            fail(f"the route log counts {violations} violations and 5_route_drc.rpt lists {entries}")

    # Print the figures
    if figures.get("unit", ("",))[0] != "ps":
        fail(f"time unit is {figures.get('unit', ('missing',))[0]}, not ps")
    for key in ("setup WC", "setup BC", "hold BC", "hold WC"):
        if key in figures:
            worst, total = map(float, figures[key])
            print(f"pnr: {key:<9} worst slack {worst:9.2f} ps, total negative slack {total:10.2f} ps")
            if worst < 0 or total < 0:
                fail(f"negative {key.split()[0]} slack at {key.split()[1]}")
    if "area" in figures:
        core_area, cell_area, utilization = map(float, figures["area"])
        print(f"pnr: core area {core_area:.1f} um2, cell area {cell_area:.1f} um2, utilization {utilization:.1f}%")
    if "cells" in figures:
        cells, flops, latches = map(int, figures["cells"])
        print(f"pnr: {cells} cells without fill and taps, {flops} flops, {latches} latches")
        if latches:
            fail(f"{latches} latches in the routed netlist")
    if violations is not None:
        print(f"pnr: {violations} routing DRC violations")
        if violations:
            fail(f"{violations} routing DRC violations")
    if "unrouted" in figures:
        unrouted = int(figures["unrouted"][0])
        print(f"pnr: {unrouted} unrouted nets")
        if unrouted:
            fail(f"{unrouted} unrouted nets")

    if problems:
        print(f"pnr: layout FAILED, {len(problems)} problems")
        return 1
    print("pnr: layout figures met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
