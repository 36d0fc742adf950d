#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run.py : apply each drawn fault to a copy and run its test
# -----------------------------------------------------------------------------
"""These faults are deliberate test bugs. Each row of mutants.tsv is applied to
a private copy of the tracked tree, never to the tree itself, and the row's
test runs there. A failing test kills the fault; a build error or a wall-clock
time-out is no kill. A row whose test is an equivalence proof (eqy:PROOF.eqy)
runs eqy with an untouched copy as gold and the faulty copy as gate, and the
fault counts as proved equivalent only when eqy exits with status 0 and reports
every partition proved; a counterexample, an unknown result, a time-out, an
error or a missing tool fails the row. A survivor fails the run unless
waivers.tsv names it with a reason, and at most two rows may be waived."""

import argparse
import concurrent.futures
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


def run_test(work, row, timeout):
    kind, _, name = row["test"].partition(":")
    if kind == "unit":
        cmd = [sys.executable, "tools/run_unit.py", "--build-dir", "build/unit", name]
        logs = "build/unit"
    elif kind == "cocotb":
        cmd = [sys.executable, "dv/unit/run_cocotb.py", "--build-dir", "build/unit-cocotb",
               "--jobs", "1", "--filter", f"^{name}$"]
        logs = "build/unit-cocotb"
    else:
        cmd = [sys.executable, "dv/run_top.py", "--build-dir", "build/top", "--jobs", "1",
               "--filter", f"^{name}$"]
        logs = "build/top"
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", ""
    text = proc.stdout + proc.stderr
    for log in (work / logs).rglob("*"):
        if log.is_file() and log.suffix in (".log", ".txt"):
            text += log.read_text(errors="replace")
    if proc.returncode == 0:
        return "survived", text
    if BUILD_ERROR_RE.search(text):
        return "build-error", text
    return "killed", text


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


def one(row, build_dir, timeout):
    if row["test"].startswith("eqy:"):
        run_dir = build_dir / row["id"]
        if run_dir.exists():
            shutil.rmtree(run_dir)
        make_copy(run_dir / "gold")
        work = run_dir / "gate"
        make_copy(work)
        if not apply(work, row):
            return row, "line-gone", ""
        verdict, text = run_proof(run_dir, row, timeout)
        (build_dir / f"{row['id']}.log").write_text(text)
        if verdict == "proved":
            shutil.rmtree(run_dir, ignore_errors=True)
        return row, verdict, ""

    work = build_dir / row["id"]
    make_copy(work)
    if not apply(work, row):
        return row, "line-gone", ""
    verdict, text = run_test(work, row, timeout)
    (build_dir / f"{row['id']}.log").write_text(text)
    if verdict != "build-error":
        shutil.rmtree(work, ignore_errors=True)
    # the runner's first failing job says what killed the fault
    first = next((line for line in text.splitlines() if line.startswith("FAIL")), "")
    return row, verdict, first if verdict == "killed" else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--units", default=None, help="comma list; default every row")
    parser.add_argument("--ids", default=None, help="comma list of row ids; default every row")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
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
    if len(waived) > 2:
        print("FAIL mutants more than two waivers")
        return 1

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail in pool.map(lambda r: one(r, build_dir, args.timeout), rows):
            ident = row["id"]
            if verdict == "killed":
                print(f"PASS mutant-{ident} killed by {row['test']}")
                if detail:
                    print(f"      {detail}")
            elif verdict == "proved":
                print(f"PASS mutant-{ident} proved equivalent by {row['test'].partition(':')[2]}")
            elif verdict == "survived" and ident in waived:
                print(f"PASS mutant-{ident} survived, waived: {waived[ident]}")
            else:
                print(f"FAIL mutant-{ident} {verdict} ({row['file']}:{row['line']} {row['operator']})")
                failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
