#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_summary.py : figures of record of one layout run
# -----------------------------------------------------------------------------
"""Usage: pnr_summary.py WORK_HOME

Exit 0 when every net is routed with no DRC violation, no net is over its
slew, capacitance or fanout limit, and setup and hold are met at every corner;
1 when the layout is complete but misses; 2 when a stage, report, section or
figure is missing or a line cannot be read."""

import json
import os
import re
import sys

DESIGN = "asap7/iv_l2_layout/base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
WORST_PATHS = 3

STAGES = [
    ("floorplan", "2_floorplan.odb"),
    ("placement", "3_place.odb"),
    ("clock tree", "4_cts.odb"),
    ("global route", "5_1_grt.odb"),
    ("detailed route", "5_2_route.odb"),
    ("final report", "6_final.odb"),
    ("GDS", "6_final.gds"),
]

CORNER_LINE = re.compile(
    r"^corner (\S+)\s+(setup|hold)\s+worst\s+(-?\d+\.\d+)\s+total\s+(-?\d+\.\d+)$")
PATHS_TITLE = re.compile(r"^paths (\S+) (max|min)$")
PATH_LINE = re.compile(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+\.\d+)$")
PATH_HEADER = re.compile(r"^Startpoint\s+Endpoint\s+Slack$|^-+$|^No paths found\.$")
NETS_LINE = re.compile(r"^nets (\d+) unrouted (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted \S+$")
DRC_LINE = re.compile(
    r"^violation type:|^srcs:|^congestion information:|^bbox = |^comment:|^\S.* on Layer ")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


class Missing(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Missing(f"report {path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def read_metrics(path):
    if not os.path.isfile(path):
        raise Missing(f"metrics {path} are missing")
    with open(path, encoding="utf-8") as handle:
        try:
            return json.load(handle)
        except ValueError as error:
            raise Missing(f"metrics {path} cannot be read: {error}") from error


def metric(metrics, key, path):
    value = metrics.get(key)
    if not isinstance(value, (int, float)):
        raise Missing(f"figure {key} is missing from {path}")
    return value


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def corner_slacks(path):
    slacks = {}
    paths = {}
    section = None
    for number, line in enumerate(read_text(path), 1):
        line = line.strip()
        if not line:
            continue
        match = CORNER_LINE.match(line)
        if match and section is None:
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = PATHS_TITLE.match(line)
        if match:
            corner, delay = match.groups()
            section = (corner, "setup" if delay == "max" else "hold")
            paths[section] = []
            continue
        match = PATH_LINE.match(line)
        if match and section is not None:
            start, end, slack = match.groups()
            paths[section].append((start, end, float(slack)))
            continue
        if PATH_HEADER.match(line) and section is not None:
            continue
        raise Missing(f"{path}:{number}: cannot read '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise Missing(f"{path} has no {check} figures for corner {corner}")
            if (corner, check) not in paths:
                raise Missing(f"{path} has no {check} paths for corner {corner}")
    return slacks, paths


def drc_count(path):
    count = 0
    for number, line in enumerate(read_text(path), 1):
        line = line.strip()
        if not line:
            continue
        if not DRC_LINE.match(line):
            raise Missing(f"{path}:{number}: cannot read '{line}'")
        if line.startswith("violation type:"):
            count += 1
    return count


def net_checks(path):
    """Unrouted nets, then the limits report, which is printed and not judged."""
    lines = read_text(path)
    if not lines:
        raise Missing(f"{path} is empty")
    match = NETS_LINE.match(lines[0].strip())
    if not match:
        raise Missing(f"{path}:1: cannot read '{lines[0].strip()}'")
    nets, unrouted = int(match.group(1)), int(match.group(2))
    names = []
    limits = None
    for number, line in enumerate(lines[1:], 2):
        line = line.strip()
        if limits is not None:
            if line:
                limits.append(line)
            continue
        if not line:
            continue
        if line == "limits":
            limits = []
        elif UNROUTED_LINE.match(line):
            names.append(line.split()[1])
        else:
            raise Missing(f"{path}:{number}: cannot read '{line}'")
    if limits is None:
        raise Missing(f"{path} has no limits section")
    if len(names) != unrouted:
        raise Missing(f"{path} names {len(names)} unrouted nets and counts {unrouted}")
    return nets, names, limits


def wall_time(logs):
    if not os.path.isdir(logs):
        raise Missing(f"log folder {logs} is missing")
    total = 0.0
    names = sorted(name for name in os.listdir(logs)
                   if name.endswith(".log") and name[0] in "123456" and "yosys" not in name)
    if not names:
        raise Missing(f"no stage logs in {logs}")
    for name in names:
        found = None
        for line in read_text(os.path.join(logs, name)):
            match = ELAPSED.search(line)
            if match:
                found = match
        if found is None:
            raise Missing(f"{name} has no elapsed time")
        hours, minutes, seconds = found.groups()
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total, len(names)


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 2:
        print(__doc__)
        sys.exit(2)
    work = sys.argv[1]
    results = os.path.join(work, "results", DESIGN)
    reports = os.path.join(work, "reports", DESIGN)
    logs = os.path.join(work, "logs", DESIGN)

    reached = None
    for name, result in STAGES:
        present = os.path.exists(os.path.join(results, result))
        print(f"{name:<28}{'done' if present else 'not reached'}")
        if present:
            reached = name
    print()

    try:
        if reached != "GDS":
            raise Missing(f"the run stopped after {reached or 'no stage'}")
        slacks, paths = corner_slacks(os.path.join(reports, "6_corners.rpt"))
        final_path = os.path.join(logs, "6_report.json")
        final = read_metrics(final_path)
        route_path = os.path.join(logs, "5_2_route.json")
        route = read_metrics(route_path)
        drc = drc_count(os.path.join(reports, "5_route_drc.rpt"))
        router_drc = metric(route, "detailedroute__route__drc_errors", route_path)
        if drc != router_drc:
            raise Missing(f"DRC report lists {drc} violations, the router's metric {router_drc}")
        figures = {
            "instances": metric(final, "finish__design__instance__count", final_path),
            "standard cells": metric(final, "finish__design__instance__count__stdcell", final_path),
            "macros": metric(final, "finish__design__instance__count__macros", final_path),
            "slew violations": metric(final, "finish__timing__drv__max_slew", final_path),
            "cap violations": metric(final, "finish__timing__drv__max_cap", final_path),
            "fanout violations": metric(final, "finish__timing__drv__max_fanout", final_path),
            "area": metric(final, "finish__design__instance__area", final_path),
            "macro area": metric(final, "finish__design__instance__area__macros", final_path),
            "core area": metric(final, "finish__design__core__area", final_path),
            "die area": metric(final, "finish__design__die__area", final_path),
            "utilization": metric(final, "finish__design__instance__utilization", final_path),
        }
        nets, unrouted, limits = net_checks(os.path.join(reports, "6_checks.rpt"))
        cts_path = os.path.join(logs, "4_1_cts.json")
        grt_path = os.path.join(logs, "5_1_grt.json")
        hold_buffers = (
            metric(read_metrics(cts_path), "cts__design__instance__count__hold_buffer", cts_path)
            + metric(read_metrics(grt_path), "globalroute__design__instance__count__hold_buffer",
                     grt_path))
        seconds, stage_count = wall_time(logs)
    except Missing as error:
        print(f"ERROR {error}")
        sys.exit(2)

    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slacks[(corner, check)]
            label = f"{check} {corner} worst, total (ps)"
            print(f"{label:<28}{worst:>12.2f}{total:>16.2f}")
    print(f"{'instances, fill included':<28}{figures['instances']:>12.0f}")
    print(f"{'standard cells':<28}{figures['standard cells']:>12.0f}")
    print(f"{'macros':<28}{figures['macros']:>12.0f}")
    print(f"{'cell area (um2)':<28}{figures['area']:>12.1f}")
    print(f"{'macro area (um2)':<28}{figures['macro area']:>12.1f}")
    print(f"{'core area (um2)':<28}{figures['core area']:>12.1f}")
    print(f"{'die area (um2)':<28}{figures['die area']:>12.1f}")
    print(f"{'utilization (%)':<28}{100.0 * figures['utilization']:>12.1f}")
    print(f"{'router DRC violations':<28}{drc:>12d}")
    print(f"{'signal nets':<28}{nets:>12d}")
    print(f"{'unrouted nets':<28}{len(unrouted):>12d}")
    print(f"{'max slew violations':<28}{figures['slew violations']:>12.0f}")
    print(f"{'max cap violations':<28}{figures['cap violations']:>12.0f}")
    print(f"{'max fanout violations':<28}{figures['fanout violations']:>12.0f}")
    print(f"{'hold buffers':<28}{hold_buffers:>12.0f}")
    print(f"{'flow wall time (s)':<28}{seconds:>12.0f}  ({stage_count} stages)")

    print()
    for corner in CORNERS:
        for check in CHECKS:
            for start, end, slack in paths[(corner, check)][:WORST_PATHS]:
                print(f"{check} {corner} {slack:>10.2f}  {start} -> {end}")

    for name in unrouted[:WORST_PATHS]:
        print(f"unrouted {name}")
    for line in limits[:20]:
        print(f"limits: {line}")

    limits_met = all(figures[key] == 0 for key in
                     ("slew violations", "cap violations", "fanout violations"))
    clean = (drc == 0 and not unrouted and limits_met
             and all(worst >= 0.0 for worst, _ in slacks.values()))
    print(f"\nlayout {'clean' if clean else 'NOT CLEAN'}")
    sys.exit(0 if clean else 1)


if __name__ == "__main__":
    main()
