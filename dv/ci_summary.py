#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# ci_summary.py : count check results in a CI log
# -----------------------------------------------------------------------------
import re
import sys

passed = failed = 0
make_errors = 0
fault_counts = None
for line in open(sys.argv[1], encoding="utf-8", errors="replace"):
    match = re.match(r"^(PASS|FAIL)\s+(\S+)", line)
    if match:
        if match.group(1) == "PASS":
            passed += 1
        else:
            failed += 1
    elif re.search(r"make(\[\d+\])?: \*\*\* ", line):
        make_errors += 1
    elif re.match(r"^mutants: \d+ rows: ", line):
        fault_counts = line.strip()

# a target that stopped without a verdict line of its own still fails
if make_errors and failed == 0:
    failed = 1

# the fault table ends with its counts; a run that did not get there fails
if fault_counts is None:
    print("FAIL mutants no counts line")
    failed += 1
else:
    print(fault_counts)

print(f"{passed} passed, {failed} failed")
sys.exit(0 if failed == 0 and passed > 0 else 1)
