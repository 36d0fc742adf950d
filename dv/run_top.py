#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_top.py : runs the top-level cocotb tests and reads their results
# -----------------------------------------------------------------------------

import argparse
import importlib.util
import os
import re
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
TOP = "iv_l2"
FILE_LISTS = ["rtl/iv_l2.f", "rtl/sva/sva.f"]

sys.path.insert(0, str(DV))
from builds import BUILDS  # noqa: E402
from tests.test_list import KNOWN_ISSUES, KNOWN_JOBS, TEST_MODULES, all_lists  # noqa: E402


def load_backend(name):
    path = DV / "verilator_sim.py" if name == "verilator" else ROOT / "tools" / "sim.py"
    spec = importlib.util.spec_from_file_location(f"backend_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# =============================================================================
# File lists: nested lists are relative to the repository root
# =============================================================================
def flatten(list_file, out, seen):
    path = ROOT / list_file
    if not path.is_file():
        raise FileNotFoundError(f"file list {list_file} is missing")
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("-f "):
            flatten(line[3:].strip(), out, seen)
        elif line.startswith("+incdir+"):
            out.append("+incdir+" + str(ROOT / line[len("+incdir+"):]))
        elif line.startswith("-") or line.startswith("+"):
            out.append(line)
        else:
            source = ROOT / line
            if not source.is_file():
                raise FileNotFoundError(f"{line} named in {list_file} is missing")
            if str(source) not in seen:
                seen.add(str(source))
                out.append(str(source))


def write_file_list(build_dir, file_lists):
    lines, seen = [], set()
    for list_file in file_lists:
        flatten(list_file, lines, seen)
    target = build_dir / "files.f"
    target.write_text("\n".join(lines) + "\n")
    return str(target)


# =============================================================================
# Jobs
# =============================================================================
def job_name(entry):
    name = f"{entry['build']}-{entry['test']}-s{entry['seed']}"
    return name + ("-rinit" if entry["random_init"] is not None else "")


def known_reason(entry):
    """The known-issue reason of a job, from its entry, its test or its name,
    or None."""
    return (entry["known_issue"] or KNOWN_ISSUES.get(entry["test"])
            or KNOWN_JOBS.get(job_name(entry)))


def run_job(entry, prepared, backend, build_dir, timeout):
    name = job_name(entry)
    work = build_dir / name
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results.xml"
    if results.exists():
        results.unlink()
    argv, extra = backend.command(prepared[entry["build"]], entry["seed"], entry["random_init"])
    env = dict(os.environ)
    env.update(extra)
    env.update({
        "COCOTB_TEST_MODULES": ",".join(TEST_MODULES),
        "COCOTB_TOPLEVEL": TOP,
        "COCOTB_TEST_FILTER": f"(^|\\.){entry['test']}$",
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_RANDOM_SEED": str(entry["seed"]),
        "PYTHONPATH": os.pathsep.join([str(DV), env.get("PYTHONPATH", "")]),
        "IVTB_BUILD": ",".join(f"{name}={value}"
                               for name, value in BUILDS[entry["build"]].items()),
        "IVTB_SEED": str(entry["seed"]),
        "IVTB_COVERAGE_FILE": str(work / "coverage.yml"),
    })
    env.update(entry["env"])
    start = time.time()
    with open(work / "log.txt", "w") as log:
        code, timed_out, cpu = run_timed(argv, work, env, log, timeout)
    elapsed = time.time() - start
    outcome = judge(entry, work, results, code, timed_out, elapsed, backend)
    outcome["cpu"] = cpu
    add_time(build_dir / "times.tsv", outcome)
    return outcome


def run_timed(argv, work, env, log, timeout):
    """Runs one job and returns its exit code, whether it timed out and the
    processor seconds it and its children used. Wall time depends on the load
    of the machine, processor time hardly at all."""
    proc = subprocess.Popen(argv, cwd=work, env=env, stdout=log, stderr=subprocess.STDOUT)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, False, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            proc.kill()
            _, _, usage = os.wait4(proc.pid, 0)
            proc.returncode = -9
            return None, True, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def describe(report):
    if report["time"] is None:
        return f"unparsed: {report['message']}"
    return (f"{report['scope']} ({report['file']}:{report['line']}) at {report['time']}: "
            f"{report['message']}")


def judge(entry, work, results, code, timed_out, elapsed, backend):
    """Every error, fatal or assertion report of the simulator fails the job,
    at any time and before the results are read, and so does an exit code
    other than 0 once the results say pass."""
    log = (work / "log.txt").read_text(errors="replace")
    metrics = re.findall(r"IVTB_METRIC (.*)", log)
    outcome = {"entry": entry, "name": job_name(entry), "elapsed": elapsed,
               "metrics": metrics, "log": str(work / "log.txt"), "message": ""}
    reports = backend.failures(log)
    if reports:
        outcome.update(status="FAIL", message=f"{len(reports)} assertion or error reports, "
                                              f"first {describe(reports[0])}")
        return outcome
    if timed_out:
        outcome.update(status="FAIL", message="time-out")
        return outcome
    if not results.exists():
        outcome.update(status="FAIL", message=f"no results file (exit {code})")
        return outcome
    try:
        cases = ElementTree.parse(results).getroot().iter("testcase")
        cases = list(cases)
    except ElementTree.ParseError as error:
        outcome.update(status="FAIL", message=f"results unreadable: {error}")
        return outcome
    if not cases:
        outcome.update(status="FAIL", message="no test ran")
        return outcome
    bad = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    skipped = [c for c in cases if c.find("skipped") is not None]
    if bad:
        node = bad[0].find("failure") if bad[0].find("failure") is not None else bad[0].find("error")
        text = (node.get("message") or node.text or "").strip().splitlines()
        errors = re.findall(r"(?:BenchError|ModelError|AssertionError): (.*)", log)
        outcome.update(status="FAIL", message=(errors[0] if errors else (text[0] if text else "")))
    elif skipped:
        outcome.update(status="FAIL", message="skipped")
    elif code != 0:
        outcome.update(status="FAIL", message=f"simulator exit {code} after passing results")
    else:
        outcome["status"] = "PASS"
    return outcome


TIMES_LOCK = threading.Lock()


def start_times(path):
    path.write_text("job\tbuild\ttest\tstatus\twall_s\tcpu_s\n")


def add_time(path, outcome):
    """Appends one job as it ends: name, build, test, status, wall and
    processor seconds. A run that is stopped keeps the jobs that ended."""
    entry = outcome["entry"]
    build = entry.get("build", entry.get("bench"))
    with TIMES_LOCK, open(path, "a") as handle:
        handle.write(f"{outcome['name']}\t{build}\t{entry['test']}\t{outcome['status']}\t"
                     f"{outcome['elapsed']:.1f}\t{outcome.get('cpu', 0.0):.1f}\n")


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="top-level cocotb tests")
    parser.add_argument("--build-dir", default="build/top")
    lists = all_lists()
    parser.add_argument("--list", default="main", choices=sorted(lists))
    parser.add_argument("--filter", default=None, help="regular expression on job names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--backend", default="default", choices=["default", "gate", "verilator"],
                        help="gate: a synthesized netlist named by --file-list")
    parser.add_argument("--file-list", action="append", default=None,
                        help="file list relative to the repository root (repeatable)")
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    entries = [e for e in lists[args.list]
               if args.filter is None or re.search(args.filter, job_name(e))]
    if not entries:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    backend = load_backend(args.backend)
    try:
        files = write_file_list(build_dir, args.file_list or FILE_LISTS)
    except FileNotFoundError as error:
        print(f"FAIL {error}")
        print("0 passed, 1 failed")
        return 1
    prepared = {}
    for build in sorted({e["build"] for e in entries}):
        if build not in BUILDS:
            print(f"FAIL build {build}: not in the build table")
            prepared[build] = None
            continue
        # a netlist has its build's parameters built in and takes none
        parameters = {} if args.backend == "gate" else dict(BUILDS[build])
        try:
            prepared[build] = backend.prepare(files, TOP, parameters, build_dir / f"build-{build}")
        except Exception as error:  # a build that does not compile fails all of its jobs
            print(f"FAIL build {build}: {error}")
            prepared[build] = None
    runnable = [e for e in entries if prepared[e["build"]] is not None]
    failed_builds = [e for e in entries if prepared[e["build"]] is None]

    start_times(build_dir / "times.tsv")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(
            lambda e: run_job(e, prepared, backend, build_dir, args.timeout), runnable))
    outcomes += [{"entry": e, "name": job_name(e), "status": "FAIL", "elapsed": 0.0, "cpu": 0.0,
                  "metrics": [], "log": "", "message": "build failed"} for e in failed_builds]

    passed = failed = known = 0
    for outcome in outcomes:
        reason = known_reason(outcome["entry"])
        status = outcome["status"]
        if status == "FAIL" and reason:
            status, known = "KNOWN", known + 1
        elif status == "FAIL":
            failed += 1
        else:
            passed += 1
        print(f"{status:5} {outcome['name']:48} {outcome['elapsed']:7.1f} s  {outcome['message']}")
        for metric in outcome["metrics"]:
            print(f"      metric {metric}")
        if status == "KNOWN":
            print(f"      known issue: {reason}")
    print(f"top-level: {len(outcomes)} jobs, {known} known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
