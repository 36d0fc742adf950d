#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_summary.py : stages reached, slack and DRC of one layout run
# -----------------------------------------------------------------------------
"""Usage: pnr_summary.py WORK_HOME. Exits 1 when a stage is missing, timing
fails at a corner or the router left DRC violations, 2 when a figure is missing."""

import glob
import json
import os
import re
import sys

DESIGN = "asap7/iv_l2_layout/base"
STAGES = [
    ("floorplan", "2_floorplan.odb"),
    ("placement", "3_place.odb"),
    ("clock tree", "4_cts.odb"),
    ("global route", "5_1_grt.odb"),
    ("detailed route", "5_route.odb"),
    ("final", "6_final.gds"),
]
FIGURES = re.compile(
    r"timing__(setup|hold)__(ws|tns)|route__drc_errors|design__instance__(count|area)"
    r"(__stdcell|__macros)?$|design__instance__utilization$|route__net$|antenna")


def main():
    work = sys.argv[1]
    results = os.path.join(work, "results", DESIGN)
    logs = os.path.join(work, "logs", DESIGN)
    status = 0

    reached = None
    for name, result in STAGES:
        present = os.path.exists(os.path.join(results, result))
        print(f"{name:<18}{'done' if present else 'not reached'}")
        if present:
            reached = name
        else:
            status = 1
    if reached is None:
        print("ERROR no stage finished")
        sys.exit(2)

    metrics = {}
    for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
        try:
            with open(path, encoding="utf-8") as handle:
                data = json.load(handle)
        except (OSError, ValueError):
            continue
        if isinstance(data, dict):
            metrics.update({key: value for key, value in data.items() if FIGURES.search(key)})
    if not metrics:
        print("ERROR no metrics found in the logs")
        sys.exit(2)

    print()
    for key in sorted(metrics):
        print(f"{key:<60}{metrics[key]}")
        value = metrics[key]
        if not isinstance(value, (int, float)):
            continue
        if key.startswith("finish__timing__") and "__ws" in key and value < 0:
            status = 1
        if key.startswith("detailedroute__route__drc_errors") and value > 0:
            status = 1

    finals = [key for key in metrics if key.startswith("finish__timing__")]
    if reached == "final" and not finals:
        print("ERROR final timing figures missing")
        sys.exit(2)
    print(f"\nlayout {'clean' if status == 0 else 'NOT CLEAN'}")
    sys.exit(status)


if __name__ == "__main__":
    main()
