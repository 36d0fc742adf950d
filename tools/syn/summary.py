#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# summary.py : timing and area summary of one synthesis log
# -----------------------------------------------------------------------------
"""Usage: summary.py LOG RECORD NAME PARAMS > SUMMARY. Exits 1 when the clock
is missed by the layout estimate, 2 when the log or run record is incomplete."""

import json
import re
import sys


def fail(text):
    print(f"ERROR {text}")
    sys.exit(2)


def section(lines, name):
    try:
        start = lines.index(f"@@ {name}") + 1
    except ValueError:
        fail(f"report section '{name}' missing from the log")
    end = start
    while end < len(lines) and not lines[end].startswith("@@ "):
        end += 1
    return lines[start:end]


def parse_paths(lines):
    """Full path reports: start, end, slack and the count of cells on the path."""
    paths = []
    current = None
    for line in lines:
        match = re.match(r"Endpoint (\S+), slack (\S+)", line)
        if match:
            current = {"end": match[1], "slack": float(match[2]), "start": "?", "depth": 0}
            paths.append(current)
            continue
        if current is None:
            continue
        match = re.match(r"Startpoint ([^,\s]+)", line)
        if match:
            current["start"] = match[1]
        elif re.search(r"\S+ -> \S+ \(\S+\)", line):
            current["depth"] += 1
    return paths


def main():
    log_file, record_file, name, params = sys.argv[1:5]
    with open(log_file, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    lines = text.splitlines()

    # run record
    try:
        with open(record_file, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        fail(f"run record unreadable: {error}")
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        fail(f"synthesis ended '{record.get('end')}' with code {record.get('exit_code')}")
    if "SDC-002" in text:
        fail("a constraint failed or matched nothing (SDC-002)")

    # layout estimate
    match = re.search(
        r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the clock of ([\d.]+) ps is (met|missed) (?:with|by) ([\d.]+) ps", text)
    if not match:
        fail("FLOW-040 result line not found or not understood")
    cells, registers, area, period = match[1], match[2], float(match[3]), float(match[4])
    estimate = float(match[6]) * (1 if match[5] == "met" else -1)

    # ideal-clock timing
    worst = re.search(r"^worst slack (\S+)", "\n".join(section(lines, "worst slack")), re.M)
    total = re.search(r"^tns (\S+)", "\n".join(section(lines, "worst slack")), re.M)
    if not worst or not total:
        fail("worst slack or total negative slack not found")
    paths = parse_paths(section(lines, "paths"))
    if not paths:
        fail("no timed path in the report")
    # A run with kept modules lists each module once, then the whole design.
    usage = section(lines, "cells")
    if "=== design hierarchy ===" in [line.strip() for line in usage]:
        start = [line.strip() for line in usage].index("=== design hierarchy ===") + 1
        end = next((index for index in range(start, len(usage))
                    if usage[index].strip().startswith("===")), len(usage))
        usage = usage[start:end]
    macros = sum(int(count) for count in re.findall(r"^\s+(\d+)\s+[\d.]+\s+fake(?:ram|regfile)\S+$",
                                                   "\n".join(usage), re.M))

    # estimate paths that miss
    estimate_misses = []
    for block in "\n".join(section(lines, "estimate")).split("\n\n"):
        match = re.search(r"Path from (\S+) to (\S+): .* slack (-[\d.]+)", block)
        if match:
            depth = len(re.findall(r"^\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+", block, re.M))
            estimate_misses.append((float(match[3]), depth, match[1], match[2]))

    print(f"{'unit':<22}{name}")
    print(f"{'parameters':<22}{params or '(defaults)'}")
    print(f"{'cells':<22}{cells}")
    print(f"{'registers':<22}{registers}")
    print(f"{'macros':<22}{macros}")
    print(f"{'area (um2)':<22}{area:.1f}")
    print(f"{'period (ps)':<22}{period:.0f}")
    print(f"{'slack, estimate (ps)':<22}{estimate:.0f}")
    print(f"{'slack, ideal (ps)':<22}{float(worst[1]):.1f}")
    print(f"{'tns, ideal (ps)':<22}{float(total[1]):.1f}")
    top = paths[0]
    print(f"{'worst path':<22}{top['start']} -> {top['end']} ({top['depth']} cells)")
    failing = [path for path in paths if path["slack"] < 0]
    print(f"\nPaths over the period by ideal clocks ({len(failing)} of the {len(paths)} worst endpoints):")
    for path in failing:
        print(f"  {path['slack']:8.1f} ps  {path['depth']:3d} cells  {path['start']} -> {path['end']}")
    print(f"\nPaths over the period by the layout estimate ({len(estimate_misses)}):")
    for slack, depth, start, end in estimate_misses:
        print(f"  {slack:8.1f} ps  {depth:3d} cells  {start} -> {end}")

    verdict = "met" if estimate >= 0 else "MISSED"
    print(f"\nclock {verdict}")
    sys.exit(0 if estimate >= 0 else 1)


if __name__ == "__main__":
    main()
