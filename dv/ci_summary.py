#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# ci_summary.py : count check results in a CI log
# -----------------------------------------------------------------------------
import re
import sys

passed = failed = 0
make_errors = 0
for line in open(sys.argv[1], encoding="utf-8", errors="replace"):
    match = re.match(r"^(PASS|FAIL)\s+(\S+)", line)
    if match:
        if match.group(1) == "PASS":
            passed += 1
        else:
            failed += 1
    elif re.search(r"make(\[\d+\])?: \*\*\* ", line):
        make_errors += 1

# a target that stopped without a verdict line of its own still fails
if make_errors and failed == 0:
    failed = 1

print(f"{passed} passed, {failed} failed")
sys.exit(0 if failed == 0 and passed > 0 else 1)
