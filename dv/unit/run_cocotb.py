#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_cocotb.py : runs the cocotb unit benches and reads their results
# -----------------------------------------------------------------------------

import argparse
import os
import re
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_top import add_time, judge, load_backend, run_timed, start_times, write_file_list  # noqa: E402
from tests.test_list import UNIT_BENCHES, UNIT_COCOTB, UNIT_KNOWN_ISSUES, unit_ci_list  # noqa: E402


def job_name(entry):
    params = "-".join(f"{k.lower()}{v}" for k, v in sorted(entry["parameters"].items()))
    return f"{entry['bench']}-{params}-{entry['test']}-s{entry['seed']}"


def run_job(entry, backend, build_dir, timeout):
    bench = UNIT_BENCHES[entry["bench"]]
    name = job_name(entry)
    work = build_dir / name
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results.xml"
    if results.exists():
        results.unlink()
    files = write_file_list(work, [bench["files"]])
    prepared = backend.prepare(files, bench["top"], entry["parameters"], work)
    argv, extra = backend.command(prepared, entry["seed"])
    env = dict(os.environ)
    env.update(extra)
    env.update({
        "COCOTB_TEST_MODULES": bench["module"],
        "COCOTB_TOPLEVEL": bench["top"],
        "COCOTB_TEST_FILTER": f"(^|\\.){entry['test']}$",
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_RANDOM_SEED": str(entry["seed"]),
        "PYTHONPATH": os.pathsep.join([str(ROOT / bench["dir"]), str(ROOT / "dv"),
                                       env.get("PYTHONPATH", "")]),
        "IVTB_SEED": str(entry["seed"]),
    })
    env.update({f"IVTB_{k}": str(v) for k, v in entry["parameters"].items()})
    env.update(entry["env"])
    start = time.time()
    with open(work / "log.txt", "w") as log:
        code, timed_out, cpu = run_timed(argv, work, env, log, timeout)
    verdict_entry = {"build": entry["bench"], "test": entry["test"], "seed": entry["seed"],
                     "random_init": None, "known_issue": None}
    outcome = judge(verdict_entry, work, results, code, timed_out, time.time() - start,
                    backend)
    outcome["name"] = name
    outcome["entry"] = entry
    outcome["cpu"] = cpu
    add_time(build_dir / "times.tsv", outcome)
    return outcome


def main():
    parser = argparse.ArgumentParser(description="cocotb unit benches")
    parser.add_argument("--build-dir", default="build/unit-cocotb")
    parser.add_argument("--list", default="full", choices=["ci", "full"])
    parser.add_argument("--filter", default=None, help="regular expression on job names")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    jobs = unit_ci_list() if args.list == "ci" else UNIT_COCOTB
    entries = [e for e in jobs if args.filter is None or re.search(args.filter, job_name(e))]
    if not entries:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    backend = load_backend("default")
    start_times(build_dir / "times.tsv")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda e: run_job(e, backend, build_dir, args.timeout), entries))

    passed = failed = known = 0
    for outcome in outcomes:
        entry = outcome["entry"]
        reason = entry["known_issue"] or UNIT_KNOWN_ISSUES.get(f"{entry['bench']}.{entry['test']}")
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
    print(f"cocotb unit benches: {len(outcomes)} jobs, {known} known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
