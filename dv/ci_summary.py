#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# ci_summary.py : count check results in a CI log
# -----------------------------------------------------------------------------
import re
import sys

# verdicts that every CI run must print, one line each
REQUIRED = [
    "formal-xbar",
    "formal-mshr",
    "formal-pin",
    "coverage-ci-suite",
    "coverage-ci-lines",
    "coverage-ci-branches",
    "coverage-ci-points",
]

passed = failed = 0
make_errors = 0
fault_counts = None
top_counts = None
coverage_figures = {}
seen = set()
for line in open(sys.argv[1], encoding="utf-8", errors="replace"):
    match = re.match(r"^(PASS|FAIL)\s+(\S+?):?(\s|$)", line)
    if match:
        seen.add(match.group(2))
        if match.group(1) == "PASS":
            passed += 1
        else:
            failed += 1
        figure = re.match(r"^(?:PASS|FAIL) coverage-ci-(lines|branches) (\S+%)", line)
        if figure:
            coverage_figures[figure.group(1)] = figure.group(2)
    elif re.search(r"make(\[\d+\])?: \*\*\* ", line):
        make_errors += 1
    elif re.match(r"^mutants: \d+ rows: ", line):
        fault_counts = line.strip()
    elif re.match(r"^top-level: \d+ jobs", line) and top_counts is None:
        top_counts = line.strip()

# a target that stopped without a verdict line of its own still fails
if make_errors and failed == 0:
    failed = 1

# a check that printed no verdict did not run, and fails
for name in REQUIRED:
    if name not in seen:
        print(f"FAIL {name}: no verdict line")
        failed += 1
if top_counts is None:
    print("FAIL test-top: no counts line")
    failed += 1
else:
    print(top_counts)

# the fault table ends with its counts; a run that did not get there fails
if fault_counts is None:
    print("FAIL mutants no counts line")
    failed += 1
else:
    print(fault_counts)

if coverage_figures:
    print(f"coverage-ci: lines {coverage_figures.get('lines', '?')}, "
          f"branches {coverage_figures.get('branches', '?')}")
print(f"{passed} passed, {failed} failed")
sys.exit(0 if failed == 0 and passed > 0 else 1)
