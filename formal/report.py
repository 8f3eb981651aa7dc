#!/usr/bin/env python3
# Formal results

import configparser
import csv
import io
import pathlib
import subprocess
import sys


def read_options(job_dir):
    text = (job_dir / "config.sby").read_text()
    options = {}
    section = None
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
        elif section == "options" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines" and line:
            options.setdefault("engine", line)
    return options


def describe_depth(options, status):
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "prove" and status == "PASS":
        if options.get("engine", "").startswith("abc pdr"):
            return "unbounded (PDR)"
        return f"unbounded (induction, depth {depth})"
    return f"{mode}, depth {depth}"


def read_known(path):
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name and not name.startswith("#"):
                known[name] = reason.strip() or "no reason given"
    return known


def exit_status(job_dir):
    finished = job_dir / "finished"
    if not finished.is_file():
        return None
    text = finished.read_text().strip()
    return int(text) if text.isdigit() else None


def report(job_dir, known):
    name = job_dir.name
    status_file = job_dir / "status"
    code = exit_status(job_dir)
    if code == 124 or code == 137:
        print(f"[formal] {name}: timed out (exit status {code})")
        return "fail"
    if not status_file.is_file():
        print(f"[formal] {name}: no status, the job did not finish (exit status {code})")
        return "fail"
    words = status_file.read_text().split()
    status = words[0] if words else "NONE"
    options = read_options(job_dir)
    listing = subprocess.run(
        ["sby", "--statusfmt", "csv", "--latest", "-d", str(job_dir)],
        capture_output=True,
        text=True,
        check=False,
    )
    # A cover job must reach each of its covers within its depth
    kinds = ("ASSERT", "COVER") if options.get("mode") == "cover" else ("ASSERT",)
    rows = [row for row in csv.DictReader(io.StringIO(listing.stdout)) if row.get("kind") in kinds]
    ok = status == "PASS" and code == 0
    if not rows:
        print(f"[formal] {name}: no property results could be read")
        ok = False
    failed = []
    latest = {}
    for row in rows:
        latest[row["name"]] = row
    for prop, row in sorted(latest.items()):
        result = row["status"]
        if row["kind"] == "COVER":
            if result == "PASS":
                depth = f"reached at step {row.get('depth') or '?'}"
            else:
                depth = f"not reached within depth {options.get('depth', '20')}"
        elif result == "PASS":
            depth = describe_depth(options, result)
        elif row.get("depth"):
            depth = f"step {row['depth']}"
        else:
            depth = ""
        trace = f", trace {row['trace']}" if row.get("trace") else ""
        label = prop.split(".", 1)[-1].replace("\\", "")
        print(f"[formal] {name}: {label}: {result} {depth}{trace}")
        if result != "PASS":
            ok = False
        if result == "FAIL" and row.get("trace"):
            failed.append(label)
    print(f"[formal] {name}: job {status}")

    # A listed job fails the target only if it errs, stays undecided or times out
    if name in known:
        if ok:
            print(f"[formal] {name}: passes but is listed as a known failure")
        elif status == "FAIL" and failed:
            print(f"[formal] {name}: known failure, counterexample for {', '.join(failed)} ({known[name]}),"
                  " so the job's other properties are not proved")
            return "known"
    return "pass" if ok else "fail"


def main():
    known = read_known(pathlib.Path(sys.argv[1]))
    results = [report(pathlib.Path(arg), known) for arg in sys.argv[2:]]
    passed = results.count("pass")
    known_failed = results.count("known")
    failed = len(results) - passed - known_failed
    print(f"[formal] {passed} jobs pass, {known_failed} known failures, {failed} failed")
    if not results or failed:
        print("[formal] FAIL")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
