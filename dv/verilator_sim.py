# -----------------------------------------------------------------------------
# verilator_sim.py : Verilator build and run of the cocotb tests, with coverage
# -----------------------------------------------------------------------------

import hashlib
import os
import re
import resource
import subprocess
import time
from pathlib import Path

PUBLIC = Path(__file__).resolve().parent / "public_top.vlt"

# Verilator reports a failed assertion, $error and $fatal in one line,
#   [8314000] %Error: rtl/sva/iv_dir_chk.sv:189: Assertion failed in TOP.iv_l2...: message
# and a plain assertion gets the message 'assert' failed. The first report
# also stops the model, which prints an untimed %Error line for the $stop.
REPORT = re.compile(r"^\[(\d+)\] %(Error|Fatal): (\S+?):(\d+): Assertion failed in ([^\s:]+):? ?(.*)$")
SEVERE = re.compile(r"^\s*(\[\d+\] )?%(Error|Fatal)")


def _config(*args):
    return subprocess.run(["cocotb-config", *args], check=True, capture_output=True,
                          text=True).stdout.strip()


def prepare(files, top, parameters, work_dir):
    """Builds one model per build with line and branch coverage; the jobs of
    that build share it and each writes its own coverage file."""
    work_dir = Path(work_dir)
    work_dir.mkdir(parents=True, exist_ok=True)
    libs = _config("--lib-dir")
    share = Path(_config("--share"))
    argv = [
        "verilator", "--cc", "--exe", "-Mdir", str(work_dir), "--top-module", top,
        "--vpi", str(PUBLIC), "--prefix", "Vtop", "-o", top,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        "--timing", "--assert", "--coverage-line", "--timescale", "1ns/1ps",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
        "-f", files,
    ]
    argv += [f"-G{name}={value}" for name, value in parameters.items()]
    argv.append(str(share / "lib" / "verilator" / "verilator.cpp"))
    binary = work_dir / top
    stamp = work_dir / "build.stamp"
    signature = build_signature(argv, files)
    if binary.is_file() and stamp.is_file() and stamp.read_text() == signature:
        return {"binary": str(binary)}
    stamp.unlink(missing_ok=True)
    start, before = time.time(), resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(work_dir / "build.log", "w") as log:
        subprocess.run(argv, check=True, stdout=log, stderr=subprocess.STDOUT)
        front_end = time.time() - start
        jobs = os.environ.get("IVTB_BUILD_JOBS", str(max(1, (os.cpu_count() or 2) // 2)))
        subprocess.run(["make", "-j", jobs, "-C", str(work_dir), "-f", "Vtop.mk"],
                       check=True, stdout=log, stderr=subprocess.STDOUT)
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
    # ru_maxrss is the largest single process, in KiB
    (work_dir / "build-time.txt").write_text(
        f"wall {time.time() - start:.0f} s, front end {front_end:.0f} s, processor {cpu:.0f} s, "
        f"{jobs} compile jobs, largest process {after.ru_maxrss // 1024} MB\n")
    stamp.write_text(signature)
    return {"binary": str(binary)}


def build_signature(argv, files):
    """Command line and source modification times; a model whose signature
    is unchanged is not rebuilt."""
    digest = hashlib.sha256("\0".join(argv).encode())
    for line in Path(files).read_text().splitlines():
        source = Path(line)
        if source.is_file():
            digest.update(f"{line}:{source.stat().st_mtime_ns}".encode())
    return digest.hexdigest()


def command(prepared, seed, random_init=None):
    argv = [prepared["binary"], "+verilator+coverage+file+coverage.dat",
            f"+verilator+seed+{seed}"]
    if random_init is not None:
        argv += ["+verilator+rand+reset+2", f"+verilator+seed+{random_init}"]
    env = {
        "GPI_USERS": f"{_config('--libpython')};{_config('--pygpi-entry-point')}",
        "PYGPI_PYTHON_BIN": _config("--python-bin"),
    }
    return argv, env


def failures(log):
    """Returns one dict per error or fatal report in a model's log, at any
    time: time, file, line, scope and message. Any other %Error or %Fatal
    line is returned with time and scope set to None and still counts."""
    found = []
    for text in log.splitlines():
        if not SEVERE.match(text):
            continue
        report = REPORT.match(text)
        if report:
            found.append({"severity": report.group(2).upper(), "file": report.group(3),
                          "line": int(report.group(4)), "message": report.group(6).strip(),
                          "time": int(report.group(1)), "scope": report.group(5)})
        else:
            found.append({"severity": "unparsed", "file": None, "line": None,
                          "message": text.strip(), "time": None, "scope": None})
    return found
