#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run.py : apply each drawn fault to a copy and run its test
# -----------------------------------------------------------------------------
"""These faults are deliberate test bugs. Each row of mutants.tsv is applied to
a private copy of the tracked tree, never to the tree itself, and the row's
test runs there. A failing test kills the fault only when the same test passes
on an unmodified copy in the same run. A build error or a wall-clock time-out
is no kill, and a row whose test is a listed known issue counts as survived.
A row whose test is an equivalence proof (eqy:PROOF.eqy) runs eqy with an
untouched copy as gold and the faulty copy as gate, and the fault counts as
proved equivalent only when eqy exits with status 0 and reports every
partition proved; a counterexample, an unknown result, a time-out, an error or
a missing tool fails the row. A survivor fails the run unless waivers.tsv
names it with a reason, and at most two rows may be waived."""

import argparse
import collections
import concurrent.futures
import importlib.util
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
BUILD_ERROR_RE = re.compile(r"^\S+\.s?v:\d+:(\d+:)? (error|Error)|^%Error|compile failed|syntax error",
                            re.MULTILINE)
# the runners' own wall-clock limits: "time-out after N s" and a job's "time-out"
TIMEOUT_RE = re.compile(r"^FAIL\s.*\btime-out\b", re.MULTILINE)
MAX_WAIVERS = 2

sys.path.insert(0, str(ROOT / "dv"))
from run_top import job_name as top_job_name, known_reason  # noqa: E402
from tests.test_list import UNIT_COCOTB, UNIT_KNOWN_ISSUES, all_lists  # noqa: E402


def load_cocotb_runner():
    spec = importlib.util.spec_from_file_location("run_cocotb", ROOT / "dv/unit/run_cocotb.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# =============================================================================
# Table, waivers and the tests named in the table
# =============================================================================
def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waivers():
    if not WAIVERS.exists():
        return {}
    waived = {}
    lines = [line for line in WAIVERS.read_text().splitlines() if not line.startswith("#")]
    for line in lines[1:]:
        if line.strip():
            ident, reason = line.split("\t", 1)
            waived[ident] = reason
    return waived


def test_status(test):
    """Returns (known issue reason or None, error or None) for a row's test."""
    kind, _, name = test.partition(":")
    if kind == "unit":
        if not (ROOT / name).is_file():
            return None, f"no bench {name}"
        bench = pathlib.Path(name)
        return UNIT_KNOWN_ISSUES.get(f"unit-{bench.parent.name}-{bench.stem}"), None
    if kind == "cocotb":
        job_name = load_cocotb_runner().job_name
        entries = [e for e in UNIT_COCOTB if job_name(e) == name]
        if not entries:
            return None, f"no cocotb unit job {name}"
        entry = entries[0]
        return entry["known_issue"] or UNIT_KNOWN_ISSUES.get(f"{entry['bench']}.{entry['test']}"), None
    if kind == "top":
        entries = [e for e in all_lists()["full"] if top_job_name(e) == name]
        if not entries:
            return None, f"no top-level job {name}"
        return known_reason(entries[0]), None
    if kind == "eqy":
        return None, None
    return None, f"unknown test kind {kind}"


# =============================================================================
# Copies, faults and test runs
# =============================================================================
def make_copy(work):
    if work.exists():
        shutil.rmtree(work)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = work / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(work, row):
    path = work / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    # the line may have moved since the draw: take the nearest exact match
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(work, test, timeout):
    """Runs one test in a copy: 'passed', 'failed', 'build-error' or 'timeout'."""
    kind, _, name = test.partition(":")
    if kind == "unit":
        cmd = [sys.executable, "tools/run_unit.py", "--build-dir", "build/unit",
               "--timeout", str(timeout), name]
        logs = "build/unit"
    elif kind == "cocotb":
        cmd = [sys.executable, "dv/unit/run_cocotb.py", "--build-dir", "build/unit-cocotb",
               "--jobs", "1", "--timeout", str(timeout), "--filter", f"^{name}$"]
        logs = "build/unit-cocotb"
    else:
        cmd = [sys.executable, "dv/run_top.py", "--build-dir", "build/top", "--jobs", "1",
               "--list", "full", "--timeout", str(timeout), "--filter", f"^{name}$"]
        logs = "build/top"
    # the runner's own limit ends the job first; this one only guards the compile
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True,
                              timeout=2 * timeout)
    except subprocess.TimeoutExpired:
        return "timeout", ""
    text = proc.stdout + proc.stderr
    for log in (work / logs).rglob("*"):
        if log.is_file() and log.suffix in (".log", ".txt"):
            text += log.read_text(errors="replace")
    if proc.returncode == 0:
        return "passed", text
    if BUILD_ERROR_RE.search(text):
        return "build-error", text
    if TIMEOUT_RE.search(proc.stdout):
        return "timeout", text
    return "failed", text


def run_proof(run_dir, row, timeout):
    proof = row["test"].partition(":")[2]
    if not (run_dir / "gold" / proof).is_file():
        return "proof-missing", f"no proof file {proof}\n"
    eqy = shutil.which("eqy")
    if eqy is None:
        return "tool-missing", "eqy is not on PATH\n"
    workdir = run_dir / "eqy"
    cmd = [eqy, "-f", "-j", "1", "-d", str(workdir), str(run_dir / "gold" / proof)]
    # eqy starts make, yosys and solvers: a time-out ends the whole group
    proc = subprocess.Popen(cmd, cwd=run_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        text, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        text, _ = proc.communicate()
        return "timeout", text
    passed = (workdir / "PASS").is_file() and "Successfully proved designs equivalent" in text
    if proc.returncode == 0 and passed:
        return "proved", text
    for status, verdict in (("FAIL", "not-proved"), ("UNKNOWN", "unknown"), ("TIMEOUT", "timeout")):
        if (workdir / status).is_file():
            return verdict, text
    return "proof-error", text


def baseline(test, build_dir, timeout):
    """Runs a named test on an unmodified copy, so that a failure on a fault
    means something."""
    work = build_dir / ("baseline-" + re.sub(r"[^A-Za-z0-9_.-]", "_", test))
    make_copy(work)
    outcome, text = run_test(work, test, timeout)
    (build_dir / f"{work.name}.log").write_text(text)
    if outcome == "passed":
        shutil.rmtree(work, ignore_errors=True)
    return outcome


def one(row, build_dir, timeout):
    if row["test"].startswith("eqy:"):
        run_dir = build_dir / row["id"]
        if run_dir.exists():
            shutil.rmtree(run_dir)
        make_copy(run_dir / "gold")
        work = run_dir / "gate"
        make_copy(work)
        if not apply(work, row):
            return "line-gone"
        verdict, text = run_proof(run_dir, row, timeout)
        (build_dir / f"{row['id']}.log").write_text(text)
        if verdict == "proved":
            shutil.rmtree(run_dir, ignore_errors=True)
        return verdict

    work = build_dir / row["id"]
    make_copy(work)
    if not apply(work, row):
        return "line-gone"
    outcome, text = run_test(work, row["test"], timeout)
    (build_dir / f"{row['id']}.log").write_text(text)
    if outcome != "build-error":
        shutil.rmtree(work, ignore_errors=True)
    return {"passed": "survived", "failed": "killed"}.get(outcome, outcome)


# =============================================================================
# Verdicts
# =============================================================================
# how each verdict is counted in the summary
GROUPS = {
    "killed": "caught",
    "proved": "proved equivalent",
    "waived": "waived",
    "survived": "survived",
    "known-issue": "survived",
    "baseline-failed": "survived",
    "build-error": "build errors",
    "line-gone": "lines gone",
}
ORDER = ["caught", "proved equivalent", "waived", "survived", "build errors", "lines gone",
         "other failures"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--units", default=None, help="comma list; default every row")
    parser.add_argument("--ids", default=None, help="comma list of row ids; default every row")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock seconds of one test run or proof")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rows = read_rows()
    if args.units:
        chosen = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in chosen]
    if args.ids:
        chosen = set(args.ids.split(","))
        missing = chosen - {row["id"] for row in rows}
        if missing:
            print(f"FAIL mutants no row {','.join(sorted(missing))}")
            return 1
        rows = [row for row in rows if row["id"] in chosen]
    if not rows:
        print("FAIL mutants no rows to run")
        return 1
    waived = read_waivers()
    if len(waived) > MAX_WAIVERS:
        print(f"FAIL mutants more than {MAX_WAIVERS} waivers")
        return 1

    # a test that is missing or a known issue is decided before any run
    status = {test: test_status(test) for test in {row["test"] for row in rows}}
    runnable = [row for row in rows if status[row["test"]] == (None, None)]
    tests = sorted({row["test"] for row in runnable if not row["test"].startswith("eqy:")})

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {test: pool.submit(baseline, test, build_dir, args.timeout) for test in tests}
        faults = {row["id"]: pool.submit(one, row, build_dir, args.timeout) for row in runnable}
        counts = collections.Counter()
        failures = 0
        for row in rows:
            ident, test = row["id"], row["test"]
            known, error = status[test]
            note = ""
            if error:
                verdict, note = "test-missing", error
            elif known:
                verdict, note = "known-issue", f"its test is a known issue: {known}"
            else:
                verdict = faults[ident].result()
                if verdict == "killed" and baselines[test].result() != "passed":
                    verdict = "baseline-failed"
                    note = f"the test gives {baselines[test].result()} on the unmodified design"
            if verdict in ("survived", "known-issue", "baseline-failed") and ident in waived:
                verdict, note = "waived", waived[ident]

            group = GROUPS.get(verdict, "other failures")
            counts[group] += 1
            if verdict == "killed":
                print(f"PASS mutant-{ident} killed by {test}")
            elif verdict == "proved":
                print(f"PASS mutant-{ident} proved equivalent by {test.partition(':')[2]}")
            elif verdict == "waived":
                print(f"PASS mutant-{ident} survived, waived: {note}")
            else:
                where = f"{row['file']}:{row['line']} {row['operator']}, test {test}"
                print(f"FAIL mutant-{ident} {verdict} ({where}){': ' + note if note else ''}",
                      flush=True)
                failures += 1

    # the baselines that failed, once each
    for test, future in sorted(baselines.items()):
        if future.result() != "passed":
            print(f"mutants: {test} gives {future.result()} on the unmodified design")
    summary = ", ".join(f"{counts[name]} {name}" for name in ORDER)
    print(f"mutants: {len(rows)} rows: {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
