#!/usr/bin/env python3
"""Coverage summary of the RTL from Verilator's merged data."""

import argparse
import os
import re
import sys
from collections import defaultdict

# Points of one line that are arms of an if, a case or a ?: operator
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class ReportError(Exception):
    pass


def read_rtl_list(path):
    folder = os.path.dirname(path)
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith(("//", "#", "-", "+")):
                continue
            files.append(os.path.normpath(os.path.join(folder, line)))
    if not files:
        raise ReportError(f"{path} lists no files")
    return files


def read_points(path):
    """Read every point of Verilator's coverage data as (keys, count)."""
    points = []
    with open(path, "rb") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.decode("utf-8", "replace").rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f"{path}:{number}: cannot read the line")
            fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if "\x02" in item)
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without '{key}'")
            points.append((fields, int(match[2])))
    if not points:
        raise ReportError(f"{path} holds no coverage points")
    return points


def span_lines(span, line):
    """Expand Verilator's line list such as '40,42-44' of one point."""
    if not span:
        return [line]
    covered = []
    for part in span.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"cannot read the line list '{span}'")
        covered.extend(range(int(match[1]), int(match[2] or match[1]) + 1))
    return covered


def rtl_points(points, rtl_files):
    """Per RTL file: {line: count} and {(line, column, arm): count}.

    A point is keyed by its source position, so it counts once however many
    instances and parameter sets carry it, and is hit when any of them hits it.
    """
    by_name = {os.path.basename(name): name for name in rtl_files}
    lines = defaultdict(dict)
    arms = defaultdict(dict)
    for fields, count in points:
        source = os.path.normpath(fields["f"])
        if os.path.basename(os.path.dirname(source)) != "rtl":
            continue
        file = by_name.get(os.path.basename(source))
        if file is None or fields["t"] not in ("line", "branch"):
            continue
        line = int(fields["l"])
        for covered in span_lines(fields.get("S", ""), line):
            lines[file][covered] = lines[file].get(covered, 0) + count
        if fields["o"] != "block":
            if fields["o"] not in BRANCH_ARMS:
                raise ReportError(f"unknown point kind '{fields['o']}' at {file}:{line}")
            key = (line, int(fields.get("n", 0)), fields["o"])
            arms[file][key] = arms[file].get(key, 0) + count
    return lines, arms


def read_waivers(path, rtl_files):
    by_name = {os.path.basename(name): name for name in rtl_files}
    waivers = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ", 4)]
            if len(fields) != 5 or not all(fields):
                raise ReportError(f"{path}:{number}: expected file | lines | points | text | reason")
            name, span, points, source_text, reason = fields
            if name not in by_name:
                raise ReportError(f"{path}:{number}: {name} is not in the RTL list")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                raise ReportError(f"{path}:{number}: cannot read lines '{span}'")
            first = int(match[1])
            last = int(match[2] or match[1])
            kinds = set(points.split(","))
            if not kinds <= BRANCH_ARMS | {"line", "all"}:
                raise ReportError(f"{path}:{number}: unknown points '{points}'")
            with open(by_name[name]) as source:
                source_lines = source.read().split("\n")
            if first > len(source_lines) or source_text not in source_lines[first - 1]:
                raise ReportError(f"{path}:{number}: line {first} of {name} no longer holds '{source_text}'")
            waivers.append(dict(file=by_name[name], first=first, last=last, kinds=kinds,
                                where=f"{path}:{number}", reason=reason, used=0))
    return waivers


def waived(waivers, file, line, kind):
    for waiver in waivers:
        if waiver["file"] == file and waiver["first"] <= line <= waiver["last"] and (
                "all" in waiver["kinds"] or kind in waiver["kinds"]):
            waiver["used"] += 1
            return waiver
    return None


def cover_counts(points, module):
    """Sum the hit counts of the user points of one module by name."""
    counts = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "user" and fields.get("page", "").endswith("/" + module):
            counts[fields["o"]] += count
    return counts


def cover_names(path):
    with open(path) as handle:
        names = re.findall(r"^\s*(cp_\w+)\s*:\s*$", handle.read(), re.MULTILINE)
    if not names:
        raise ReportError(f"{path} declares no cover points")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--cover-module", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--misses", type=int, default=40)
    args = parser.parse_args()

    rtl_files = read_rtl_list(args.rtl_list)
    points = read_points(args.data)
    lines, arms = rtl_points(points, rtl_files)
    waivers = read_waivers(args.waivers, rtl_files)
    print(f"coverage of the files of {args.rtl_list}")

    # Count lines and branch arms per file
    totals = [0, 0, 0, 0]
    raw = [0, 0, 0, 0]
    misses = []
    waived_points = 0
    print(f"{'file':28} {'lines':>16} {'branches':>16}")
    for file in rtl_files:
        name = os.path.basename(file)
        if not lines.get(file) and not arms.get(file):
            print(f"{name:28} {'no points':>16} {'no points':>16}")
            continue
        line_hit = line_total = arm_hit = arm_total = 0
        for line, count in sorted(lines[file].items()):
            raw[0] += count > 0
            raw[1] += 1
            if waived(waivers, file, line, "line"):
                waived_points += 1
                continue
            line_total += 1
            line_hit += count > 0
            if count == 0:
                misses.append(f"{name}:{line} line")
        for (line, _, kind), count in sorted(arms[file].items()):
            raw[2] += count > 0
            raw[3] += 1
            if waived(waivers, file, line, kind):
                waived_points += 1
                continue
            arm_total += 1
            arm_hit += count > 0
            if count == 0:
                misses.append(f"{name}:{line} {kind}")
        totals = [totals[0] + line_hit, totals[1] + line_total, totals[2] + arm_hit, totals[3] + arm_total]
        print(f"{name:28} {line_hit:5}/{line_total:5} {percent(line_hit, line_total):5.1f}% "
              f"{arm_hit:5}/{arm_total:5} {percent(arm_hit, arm_total):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    arm_pct = percent(totals[2], totals[3])
    raw_line_pct = percent(raw[0], raw[1])
    raw_arm_pct = percent(raw[2], raw[3])
    print(f"{'total':28} {totals[0]:5}/{totals[1]:5} {line_pct:5.1f}% "
          f"{totals[2]:5}/{totals[3]:5} {arm_pct:5.1f}%")
    print(f"{'before waivers':28} {raw[0]:5}/{raw[1]:5} {raw_line_pct:5.1f}% "
          f"{raw[2]:5}/{raw[3]:5} {raw_arm_pct:5.1f}%")
    print(f"{waived_points} points waived in {args.waivers}")
    print("Branches are the arms of if, else if, else, case items and ?: that Verilator counts,")
    print("each once per source position, hit in any instance or parameter set.")

    # List the misses
    if misses:
        print(f"{len(misses)} points never reached" +
              (f", the first {args.misses}:" if len(misses) > args.misses else ":"))
        for miss in misses[:args.misses]:
            print(f"  {miss}")

    status = 0
    for waiver in waivers:
        if waiver["used"] == 0:
            print(f"coverage: waiver {waiver['where']} matches no point")
            status = 1
    if totals[1] == 0 or totals[3] == 0:
        print("coverage: no RTL points found")
        status = 1
    if line_pct < args.minimum:
        print(f"coverage: lines {line_pct:.1f}% below {args.minimum:g}%")
        status = 1
    if arm_pct < args.minimum:
        print(f"coverage: branches {arm_pct:.1f}% below {args.minimum:g}%")
        status = 1
    if raw_line_pct < args.minimum:
        print(f"coverage: lines {raw_line_pct:.1f}% before waivers, below {args.minimum:g}%")
        status = 1
    if raw_arm_pct < args.minimum:
        print(f"coverage: branches {raw_arm_pct:.1f}% before waivers, below {args.minimum:g}%")
        status = 1

    # Report the cover points
    counts = cover_counts(points, args.cover_module)
    print("cover points:")
    for name in cover_names(args.cover_source):
        if name not in counts:
            print(f"  {name:28} missing from the data")
            status = 1
        else:
            print(f"  {name:28} {counts[name]}")
            if counts[name] == 0:
                status = 1
    if status:
        print("coverage: failed")
    else:
        print("coverage: passed")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
