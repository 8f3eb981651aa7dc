#!/usr/bin/env python3
# Mutant table tool

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

HEADER = ["id", "file", "line", "operator", "old", "new", "test", "next"]
NOTICE = "# Deliberate test bugs. Each row is applied to a copy of rtl/ and never to the design itself."
CONTROL_UNITS = {"fdsp_fetch", "fdsp_expand", "fdsp_dispatch", "fdsp_pipe_ctrl", "fdsp_lsq", "fdsp_decode",
                 "fdsp_l1d_port", "fdsp_l1d_bank_arb", "fdsp_l1d_miss", "fdsp_l1d_maint", "fdsp_l1d_wqueue"}
# The package is drawn from only by function (fdsp_pkg:decode_ls), and its decode functions are control
CONTROL_FILES = CONTROL_UNITS | {"fdsp_pkg"}
MAX_WAIVERS = 2
SKIP_START = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|wire|"
    r"function|endfunction|task|endtask|interface|modport|`)\b"
)


def find_all(pattern, text):
    return [(match.start(), match.end()) for match in re.finditer(pattern, text)]


def swap(old, new):
    def mutate(text, span):
        return text[: span[0]] + text[span[0] : span[1]].replace(old, new, 1) + text[span[1] :]

    return mutate


def invert_if(text, span):
    depth = 0
    open_at = span[1] - 1
    for position in range(open_at, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return text[: open_at + 1] + "!(" + text[open_at + 1 : position] + ")" + text[position:]
    return None


def flip_last(text, span):
    flipped = "1" if text[span[1] - 1] == "0" else "0"
    return text[: span[1] - 1] + flipped + text[span[1] :]


def index_plus_one(text, span):
    return text[: span[1] - 1] + " + 1" + text[span[1] - 1 :]


# Fault operators, in a fixed order
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", swap("==", "!=")),
    ("ne_to_eq", r"!=(?!=)", swap("!=", "==")),
    ("land_to_lor", r"&&", swap("&&", "||")),
    ("lor_to_land", r"\|\|", swap("||", "&&")),
    ("and_to_or", r" & ", swap("&", "|")),
    ("or_to_and", r" \| ", swap("|", "&")),
    ("add_to_sub", r" \+ ", swap("+", "-")),
    ("sub_to_add", r" - ", swap("-", "+")),
    ("zero_to_one", r"1'b0|(?<![0-9a-zA-Z_])'0", flip_last),
    ("one_to_zero", r"1'b1|(?<![0-9a-zA-Z_])'1", flip_last),
    ("invert_if", r"\bif \(", invert_if),
    ("index_off_by_one", r"\[[A-Za-z_][A-Za-z0-9_]*\]", index_plus_one),
]


def code_lines(path, functions=None):
    in_block_comment = False
    inside = None
    with open(path) as source:
        for number, line in enumerate(source, 1):
            text = line.rstrip("\n")
            if in_block_comment:
                if "*/" in text:
                    in_block_comment = False
                continue
            if text.lstrip().startswith("/*"):
                in_block_comment = "*/" not in text
                continue

            # Keep only the bodies of the named functions, where names are given
            if functions is not None:
                opened = re.match(r"^\s*function\b.*?\b([A-Za-z_][A-Za-z0-9_]*)\s*\(", text)
                if opened:
                    inside = opened.group(1)
                    continue
                if re.match(r"^\s*endfunction\b", text):
                    inside = None
                    continue
                if inside not in functions:
                    continue
            yield number, text


def mutations(text):
    code = text.split("//", 1)[0]
    if not code.strip() or "\t" in text or SKIP_START.match(code):
        return []
    found = []
    for name, pattern, mutate in OPERATORS:
        for span in find_all(pattern, code):
            new = mutate(code, span)
            if new is not None and new != code:
                found.append((name, new.rstrip()))
    return found


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as table:
        rows = [line.rstrip("\n").split("\t") for line in table if line.strip() and not line.startswith("#")]
    if rows[0] != HEADER:
        sys.exit(f"{path}: first line must be the header {' '.join(HEADER)}")
    return [dict(zip(HEADER, row)) for row in rows[1:]]


def shuffle(items, count, seed):
    # Feed shuf a hashed byte stream so that the draw repeats exactly. A stream of one repeated
    # byte pattern made shuf pick mostly lines near the start of the sorted list.
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source.name)
    return result.stdout.split()


def draw(args):
    table = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in table}
    units = [pair.split("=", 1) for pair in args.units]

    # Collect candidate lines of each class
    candidates = {True: {}, False: {}}
    for unit, test in sorted(units):
        unit, _, names = unit.partition(":")
        functions = set(names.split(",")) if names else None
        if unit == "fdsp_pkg" and functions is None:
            sys.exit("fdsp_pkg is drawn from by function only, e.g. fdsp_pkg:decode_ls=ls_s1")
        path = os.path.join(args.rtl, unit + ".sv")
        file_name = os.path.join("rtl", unit + ".sv")
        for number, text in code_lines(path, functions):
            if mutations(text) and (file_name, text.strip()) not in taken:
                key = f"{file_name}:{number}"
                candidates[unit in CONTROL_FILES][key] = (file_name, number, text, test)
    print(f"candidates: {len(candidates[True])} control lines, {len(candidates[False])} other lines")

    # Split the count between the classes, unless the units given are all of one class
    if args.quota or not candidates[False]:
        control_count = args.count if candidates[True] else 0
    else:
        control_count = args.count // 2
    if args.quota and candidates[True] and candidates[False]:
        sys.exit("--quota draws for one unit, whose files must all be control or all other logic")

    # Draw the lines and pick each fault
    chosen = shuffle(sorted(candidates[True]), control_count, args.seed)
    if args.count > control_count:
        chosen += shuffle(sorted(candidates[False]), args.count - control_count, args.seed)
    next_id = 1 + max([int(row["id"][1:]) for row in table] or [0])
    if len(chosen) < args.count:
        print(f"only {len(chosen)} of {args.count} lines could be drawn")
    new_rows = []
    for key in chosen:
        file_name, number, text, test = candidates[unit_class(key)][key]
        with open(os.path.join(args.rtl, os.path.basename(file_name))) as source:
            following = (source.read().splitlines() + [""])[number].strip()
        picker = random.Random(f"{args.seed}:{key}")
        operator = picker.choice(sorted({name for name, _ in mutations(text)}))
        new = picker.choice([line for name, line in mutations(text) if name == operator])
        new_rows.append([f"m{next_id:03d}", file_name, str(number), operator, text.strip(), new.strip(), test, following])
        next_id += 1

    # Append the rows
    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as table_file:
        if write_header:
            table_file.write(NOTICE + "\n")
            table_file.write("\t".join(HEADER) + "\n")
        for row in new_rows:
            table_file.write("\t".join(row) + "\n")
            print("drew " + " | ".join(row))
    print(f"{len(new_rows)} rows added to {args.table}")


def unit_class(key):
    return os.path.basename(key.split(":")[0])[: -len(".sv")] in CONTROL_FILES


def apply(args):
    row = next((row for row in read_table(args.table) if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"{args.id} is not in {args.table}")
    path = os.path.join(args.root, row["file"])
    with open(path) as source:
        lines = source.readlines()

    # Find the line, which may have moved since the draw. Where its text occurs more than once, the
    # line that the drawn one preceded wins, because code added since can repeat the text nearer by.
    wanted = int(row["line"])
    matches = [number for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
    if not matches:
        sys.exit(f"{row['file']}:{row['line']} no longer holds: {row['old']}")
    in_context = [number for number in matches if number < len(lines) and lines[number].strip() == row["next"]]
    matches = in_context or matches
    number = min(matches, key=lambda match: abs(match - wanted))

    # Replace its code and keep the indentation
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as source:
        source.writelines(lines)
    print(f"{row['id']}: {row['file']}:{number} {row['old']}  ->  {row['new']}")


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as waiver_file:
        for line in waiver_file:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"{path}: a waiver is an id and its reason, separated by a tab: {line.strip()}")
            waivers[fields[0]] = fields[1].strip()
    return waivers


def block_of(file_name):
    unit = os.path.basename(file_name)
    return "controller" if unit.startswith(("fdsp_l1d", "fdsp_ram_sp")) else "cluster"


def report(args):
    counts = {}
    waivers = read_waivers(args.waivers)
    rows = read_table(args.table)
    files = {row["id"]: row["file"] for row in rows}
    status = 0
    for row in rows:
        result_path = os.path.join(args.results, row["id"], "result")
        if row["id"] not in args.ids:
            result = f"pending, test {row['test']} is not in the test list"
        else:
            with open(result_path) as result_file:
                result = result_file.read().strip()
        kind = result.split(",")[0].split(":")[0]

        # A waived survivor counts apart, with its reason
        if kind == "survived" and row["id"] in waivers:
            kind = "waived"
            result = f"waived, survived: {waivers[row['id']]}"
        elif row["id"] in waivers:
            print(f"{row['id']}: waived but {kind}, so the waiver is stale")
            status = 1
        counts[kind] = counts.get(kind, 0) + 1
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} [{row['test']}]: {result}")
    for waived_id in sorted(set(waivers) - set(files)):
        print(f"{waived_id}: waived but not in the table")
        status = 1
    # Each block may waive at most MAX_WAIVERS of its own rows
    blocks = [block_of(files[waived_id]) for waived_id in waivers if waived_id in files]
    for block in sorted(set(blocks)):
        count = blocks.count(block)
        if count > MAX_WAIVERS:
            print(f"{count} waivers in the {block}, at most {MAX_WAIVERS} are allowed")
            status = 1
    print(", ".join(f"{count} {kind}" for kind, count in sorted(counts.items())) or "no mutants in the table")
    ran = sum(count for kind, count in counts.items() if kind != "pending")
    not_killed = ran - counts.get("killed", 0) - counts.get("equivalent", 0) - counts.get("waived", 0)
    print(f"{counts.get('killed', 0)} killed, {counts.get('equivalent', 0)} proven equivalent, "
          f"{counts.get('waived', 0)} waived, {not_killed} not killed")
    return status if ran > 0 and not_killed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    draw_parser.add_argument("--rtl", default="rtl")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--quota", action="store_true",
                             help="draw all COUNT lines from the one unit given by its files")
    draw_parser.add_argument("units", nargs="+", metavar="UNIT[:FUNCTION,...]=TEST",
                             help="e.g. fdsp_lsq=ldst_s1 or fdsp_pkg:decode_m=mul_s1")

    apply_parser = commands.add_parser("apply", help="apply one row to a copy of the tree")
    apply_parser.add_argument("table")
    apply_parser.add_argument("id")
    apply_parser.add_argument("root")

    report_parser = commands.add_parser("report", help="summarize the results of make mutants")
    report_parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    report_parser.add_argument("table")
    report_parser.add_argument("results")
    report_parser.add_argument("ids", nargs="*")

    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    elif args.command == "apply":
        apply(args)
    else:
        sys.exit(report(args))


if __name__ == "__main__":
    main()
