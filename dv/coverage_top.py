#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# coverage_top.py : code and cover-point coverage of the top-level suite
# -----------------------------------------------------------------------------

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0

# Each exclusion is a path prefix relative to the repository root, with its reason.
EXCLUDED = [
    ("dv/", "testbench, not design"),
    ("rtl/sva/", "bound checker modules, assertions only and never synthesized"),
    ("rtl/common/macros/", "behavioral models of the PDK SRAM macros, replaced by the "
                           "macros in layout"),
]

# Cover-point bins that no job can hit, by list ("*" for every list), with the
# reason. A missed bin fails unless it is listed here and in the test plan.
EXCLUDED_BINS = {
    "*": {
        ("top.snoop.cross", "('Downgrade', 'S')"):
            "a Downgrade goes only to a port listed unique, which got the line in E and leaves "
            "E only by a store, a drop or a snoop (interface specification, sections 5.7, 6.1 "
            "and 7.3)",
    },
    "ci": {
        ("top.refusal", "PIN:count saturated"):
            "needs 65,535 PINs of one line (PinCountSaturated, long list, about 15 minutes)",
    },
}

# Verilator marks every arm of an if, case or conditional as a v_branch point
# and straight-line blocks as v_line points.


# =============================================================================
# Runs and merge
# =============================================================================
def run_suite(args, top_dir, build=None):
    """Runs the list's jobs under Verilator, those of one build when build is
    given. Coverage files left by an earlier run are removed first."""
    for stale in list(top_dir.glob("*/coverage.dat")) + list(top_dir.glob("*/coverage.yml")):
        stale.unlink()
    argv = [sys.executable, str(ROOT / "dv" / "run_top.py"), "--backend", "verilator",
            "--build-dir", str(top_dir), "--list", args.list, "--jobs", str(args.jobs),
            "--timeout", str(args.timeout)]
    pattern = f"^{build}-" if build else None
    if args.filter:
        pattern = f"(?={pattern})(?:{args.filter})" if pattern else args.filter
    if pattern:
        argv += ["--filter", pattern]
    result = subprocess.run(argv, cwd=ROOT, capture_output=True, text=True)
    name = f"suite-{build}.txt" if build else "suite.txt"
    (top_dir.parent / name).write_text(result.stdout + result.stderr)
    return result.returncode, result.stdout


def run_builds(args, out_dir, builds):
    """One suite run per build, all at once, so that a small build's jobs
    start while a larger build still compiles."""
    with ThreadPoolExecutor(max_workers=len(builds)) as pool:
        runs = list(pool.map(lambda build: run_suite(args, out_dir / f"top-{build}", build),
                             builds))
    return max(code for code, _ in runs), "\n".join(text for _, text in runs)


def job_folders(out_dir):
    return sorted(folder for folder in out_dir.glob("top*") if folder.is_dir())


def merge_code_coverage(top_dirs, out_dir):
    files = sorted(str(p) for top_dir in top_dirs for p in top_dir.glob("*/coverage.dat"))
    if not files:
        raise RuntimeError(f"no coverage.dat under {', '.join(map(str, top_dirs)) or out_dir}")
    merged = out_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *files], check=True,
                   capture_output=True, text=True)
    annotate = out_dir / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-all",
                    str(merged)], check=True, capture_output=True, text=True)
    return merged, len(files)


# =============================================================================
# Code coverage
# =============================================================================
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")


def line_span(keys):
    """Source lines that a point stands for: its S field lists them as
    ranges (356-360,362), and a point without one stands for its own line."""
    lines = set()
    for part in keys.get("S", keys["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged):
    """Yields (file, line, column, page, comment, count, span) for every
    point of every instance in a merged coverage file."""
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        keys = dict(FIELD.findall(body))
        if "f" not in keys or "l" not in keys:
            raise ValueError(f"coverage point without file or line: {raw[:120]!r}")
        yield (keys["f"], int(keys["l"]), keys.get("n", "0"), keys.get("page", ""),
               keys.get("o", ""), int(count), line_span(keys))


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def code_coverage(merged):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    excluded = defaultdict(int)
    other_pages = set()
    for name, line, column, page, comment, count, span in read_points(merged):
        path = relative(name)
        rule = next((prefix for prefix, _ in EXCLUDED if path.startswith(prefix)), None)
        if rule:
            excluded[rule] += 1
            continue
        if not path.startswith("rtl/"):
            excluded["outside rtl/"] += 1
            continue
        kind = page.split("/")[0]
        if kind not in ("v_line", "v_branch"):
            other_pages.add(kind)
            continue
        for number in span:
            lines[path][number] = lines[path].get(number, False) or count > 0
        if kind == "v_branch":
            key = (line, column, comment)
            branches[path][key] = branches[path].get(key, False) or count > 0
    return lines, branches, excluded, other_pages


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Cover points
# =============================================================================
def merge_cover_points(top_dirs):
    files = []
    for top_dir in top_dirs:
        found = sorted(top_dir.glob("*/coverage.yml"))
        if not found:
            raise RuntimeError(f"no coverage.yml under {top_dir}")
        files += found
    points = {}
    for path in files:
        data = yaml.safe_load(path.read_text())
        for name, item in data.items():
            hits = item.get("bins:_hits")
            if hits is None:
                continue
            merged = points.setdefault(name, {})
            for bin_name, count in hits.items():
                merged[str(bin_name)] = merged.get(str(bin_name), 0) + int(count)
    return points, len(files)


# =============================================================================
# Report
# =============================================================================
def list_builds(name):
    sys.path.insert(0, str(ROOT / "dv"))
    from tests.test_list import all_lists
    entries = all_lists()[name]
    return entries, sorted({entry["build"] for entry in entries})


def main():
    parser = argparse.ArgumentParser(description="top-level coverage under Verilator")
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--list", default="main")
    parser.add_argument("--builds", default=None,
                        help="builds whose jobs run under Verilator, separated by commas or "
                             "spaces, each in its own run; the list's other jobs are not run")
    parser.add_argument("--filter", default=None, help="regular expression on job names")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per job")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the jobs already run in the build folder")
    parser.add_argument("--run-only", action="store_true",
                        help="run the jobs and stop before the merge")
    parser.add_argument("--points-from", action="append", default=[], metavar="DIR",
                        help="also merge the cover points of the jobs of a simulator run "
                             "(the top-level folder of make test or make test-full); repeatable")
    args = parser.parse_args()
    check = f"coverage-{args.list}"

    out_dir = Path(args.build_dir).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    entries, list_builds_all = list_builds(args.list)
    builds = args.builds.replace(",", " ").split() if args.builds else None
    unknown = sorted(set(builds or []) - set(list_builds_all))
    if unknown:
        print(f"FAIL {check}-suite: list {args.list} runs no job on build {', '.join(unknown)}")
        return 1
    top_dirs = [out_dir / f"top-{build}" for build in builds] if builds else [out_dir / "top"]

    suite_code = 0
    if not args.report_only:
        if builds:
            suite_code, suite_text = run_builds(args, out_dir, builds)
        else:
            suite_code, suite_text = run_suite(args, top_dirs[0])
        summary = [line for line in suite_text.splitlines()
                   if re.match(r"(PASS|FAIL|KNOWN)\s|top-level:|\d+ passed", line)]
        print("\n".join(summary))
        print(f"{'PASS' if suite_code == 0 else 'FAIL'} {check}-suite: jobs under Verilator "
              f"on {', '.join(builds) if builds else 'every build of the list'}")
        if args.run_only:
            return 0 if suite_code == 0 else 1

    report = []
    try:
        merged, jobs = merge_code_coverage(top_dirs, out_dir)
        lines, branches, excluded, other_pages = code_coverage(merged)
        points, point_jobs = merge_cover_points(
            top_dirs + [Path(folder).resolve() for folder in args.points_from])
    except (RuntimeError, ValueError, subprocess.CalledProcessError) as error:
        print(f"FAIL {check}-lines: {error}")
        print(f"FAIL {check}-branches: no merge")
        print(f"FAIL {check}-points: no merge")
        return 1
    if not lines:
        print(f"FAIL {check}-lines: no RTL line coverage points found")
        return 1

    sources = f" (with {', '.join(args.points_from)})" if args.points_from else ""
    report.append(f"code coverage merged from {jobs} jobs, cover points from {point_jobs}"
                  f"{sources}")
    for top_dir in top_dirs:
        for record in sorted(top_dir.glob("build-*/build-time.txt")):
            report.append(f"{record.parent.name}: {record.read_text().strip()}")
    if builds:
        others = [entry for entry in entries if entry["build"] not in builds]
        other_builds = sorted({entry["build"] for entry in others})
        report.append(f"jobs under Verilator on {', '.join(builds)}; {len(others)} jobs on "
                      f"{', '.join(other_builds) or 'no other build'} in the simulator only")
    report.append("")
    report.append(f"{'file':44} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    below = []
    for path in sorted(lines):
        line_hit, line_all = sum(lines[path].values()), len(lines[path])
        branch_hit, branch_all = sum(branches[path].values()), len(branches[path])
        total = [total[0] + line_hit, total[1] + line_all,
                 total[2] + branch_hit, total[3] + branch_all]
        line_pct, branch_pct = percent(line_hit, line_all), percent(branch_hit, branch_all)
        report.append(f"{path:44} {line_pct:6.1f}% {line_hit:4}/{line_all:<4} "
                      f"{branch_pct:6.1f}% {branch_hit:4}/{branch_all:<4}")
        if line_pct < TARGET or branch_pct < TARGET:
            below.append(path)
    line_total, branch_total = percent(total[0], total[1]), percent(total[2], total[3])
    report.append("")
    report.append(f"RTL lines    {line_total:6.2f}%  ({total[0]}/{total[1]})  target {TARGET}%")
    report.append(f"RTL branches {branch_total:6.2f}%  ({total[2]}/{total[3]})  target {TARGET}%")
    report.append(f"files below target: {', '.join(below) if below else 'none'}")
    report.append("exclusions:")
    for prefix, reason in EXCLUDED:
        report.append(f"  {prefix:22} {excluded.get(prefix, 0):6} points  {reason}")
    if excluded.get("outside rtl/"):
        report.append(f"  {'outside rtl/':22} {excluded['outside rtl/']:6} points  "
                      f"not design source")
    if other_pages:
        report.append(f"  point kinds not counted: {', '.join(sorted(other_pages))}")

    # cover points
    excluded_bins = dict(EXCLUDED_BINS["*"])
    excluded_bins.update(EXCLUDED_BINS.get(args.list, {}))
    report.append("")
    report.append("cover points (bins hit / bins, missed bins)")
    missed_points = 0
    for name in sorted(points):
        bins = points[name]
        hit = sum(1 for count in bins.values() if count > 0)
        missed = [b for b, count in bins.items() if count == 0 and (name, b) not in excluded_bins]
        waived = [b for b, count in bins.items() if count == 0 and (name, b) in excluded_bins]
        missed_points += int(bool(missed))
        state = f"missed: {'; '.join(missed)}" if missed else "all hit"
        if waived:
            state += f" (excluded: {'; '.join(waived)})"
        report.append(f"  {name:28} {hit:3}/{len(bins):<3} {state}")
    for (name, bin_name), reason in sorted(excluded_bins.items()):
        count = points.get(name, {}).get(bin_name)
        seen = "not sampled" if count is None else f"{count} hits"
        report.append(f"  excluded {name} {bin_name}: {reason} ({seen})")

    text = "\n".join(report)
    (out_dir / "report.txt").write_text(text + "\n")
    print(text)
    print(f"{'PASS' if line_total >= TARGET else 'FAIL'} {check}-lines {line_total:.2f}% "
          f"({total[0]}/{total[1]}), target {TARGET}%")
    print(f"{'PASS' if branch_total >= TARGET else 'FAIL'} {check}-branches {branch_total:.2f}% "
          f"({total[2]}/{total[3]}), target {TARGET}%")
    print(f"{'PASS' if missed_points == 0 else 'FAIL'} {check}-points {len(points)} cover "
          f"points, {missed_points} with a missed bin")
    ok = suite_code == 0 and line_total >= TARGET and branch_total >= TARGET \
        and missed_points == 0
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
