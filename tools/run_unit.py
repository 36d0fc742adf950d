#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_unit.py : run the SystemVerilog unit benches in poppy
# -----------------------------------------------------------------------------
"""Each dv/unit/<unit>/tb_*.f is one bench. Its top is the last .sv file it
names. A bench passes when poppy exits 0, the log holds a line with 'passed'
and no line reports an error, a failed assertion or a fatal stop, at any
simulation time (sim.failures reads poppy's own reports). A failing bench
named in the known issues of dv/tests/test_list.py is reported KNOWN and still
runs every time."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "tools"))
from sim import failures  # noqa: E402
from tests.test_list import UNIT_KNOWN_ISSUES  # noqa: E402

FAIL_RE = re.compile(r"(\bfailed\b|\$error|Error|FATAL|Fatal|[Aa]ssertion)")
PASS_RE = re.compile(r"\bpassed\b")


def bench_top(flist):
    top = None
    for line in flist.read_text().splitlines():
        word = line.strip()
        if word.endswith(".sv") and not word.startswith(("-", "+")):
            top = pathlib.Path(word).stem
    return top


def run(flist, build_dir, timeout):
    name = f"unit-{flist.parent.name}-{flist.stem}"
    top = bench_top(flist)
    log = build_dir / f"{name}.log"
    if top is None:
        return name, False, "no top found"
    cmd = ["poppy", "sim", "-f", str(flist), "--top", top, "--seed", "1"]
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
        text = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired:
        return name, False, f"time-out after {timeout} s"
    log.write_text(text)
    lines = text.splitlines()
    failed_lines = [l for l in lines if FAIL_RE.search(l) and not re.search(r"\b0 failed\b", l)]
    reports = failures(text)
    passed = code == 0 and any(PASS_RE.search(l) for l in lines) and not failed_lines \
        and not reports
    if passed:
        reason = ""
    elif reports:
        reason = f"{len(reports)} error reports, first {describe(reports[0])}"
    elif failed_lines:
        reason = failed_lines[0]
    else:
        reason = f"exit {code}, no pass line"
    return name, passed, reason


def describe(report):
    if report["time"] is None:
        return f"unparsed: {report['message']}"
    return (f"{report['scope']} ({report['file']}:{report['line']}) at {report['time']}: "
            f"{report['message']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/unit")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("benches", nargs="*")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    lists = [pathlib.Path(b) for b in args.benches] or sorted(pathlib.Path("dv/unit").glob("*/tb_*.f"))
    if not lists:
        print("FAIL unit-benches no bench found")
        return 1
    failures = 0
    known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, reason in pool.map(lambda f: run(f, build_dir, args.timeout), lists):
            issue = UNIT_KNOWN_ISSUES.get(name)
            status = "PASS" if passed else ("KNOWN" if issue else "FAIL")
            print(f"{status} {name}{'' if passed else ' ' + reason}")
            if status == "KNOWN":
                print(f"      known issue: {issue}")
                known += 1
            failures += status == "FAIL"
    print(f"unit benches: {len(lists)} run, {known} known issues, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
