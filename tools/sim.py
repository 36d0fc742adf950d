# -----------------------------------------------------------------------------
# sim.py : simulator command line and failure reports
# -----------------------------------------------------------------------------

import re
import subprocess

NAME = "poppy"

# poppy reports every $error, $fatal and failed assertion in two lines:
#   ERROR: rtl/sva/iv_dir_chk.sv:189: snoop issued before ...
#          Time: 8314000  Scope: iv_l2.g_bank[1].u_bank....
# An assertion without an action block carries the tag [ProcAssertFail]
# in place of the message, and $fatal starts with FATAL.
REPORT = re.compile(r"^(ERROR|FATAL): (\S+?):(\d+): ?(.*)$")
PLACE = re.compile(r"^\s+Time: (\d+)\s+Scope: (\S+)\s*$")
SEVERE = re.compile(r"^\s*(ERROR|FATAL)\b")


def _config(*args):
    return subprocess.run(["cocotb-config", *args], check=True, capture_output=True,
                          text=True).stdout.strip()


def prepare(files, top, parameters, work_dir):
    """Nothing is built ahead: every job compiles and runs in one call."""
    return {"files": files, "top": top, "parameters": parameters}


def command(prepared, seed, random_init=None):
    """Returns the argument list and the extra environment of one cocotb job.
    With random_init, every variable of the top starts from a two-state
    random value drawn from that seed."""
    top = prepared["top"]
    argv = ["poppy", "sim", "-f", prepared["files"], "--top", top, "--timescale", "1ns/1ps",
            "-vpi", _config("--lib-name-path", "vpi", "icarus"), "--seed", str(seed)]
    argv += [f"-G{name}={value}" for name, value in prepared["parameters"].items()]
    if random_init is not None:
        argv += [f"--two-state=random:{random_init}", "--two-state-module", top]
    env = {
        "GPI_USERS": f"{_config('--libpython')};{_config('--pygpi-entry-point')}",
        "PYGPI_PYTHON_BIN": _config("--python-bin"),
    }
    return argv, env


def failures(log):
    """Returns one dict per error or fatal report in a simulator log, at any
    time: time (in the time precision), file, line, scope and message. A
    report line not followed by its time and scope is returned with time,
    scope and possibly file set to None, and still counts as a failure."""
    found = []
    lines = log.splitlines()
    for index, text in enumerate(lines):
        if not SEVERE.match(text):
            continue
        report = REPORT.match(text)
        place = PLACE.match(lines[index + 1]) if index + 1 < len(lines) else None
        if report and place:
            found.append({"severity": report.group(1), "file": report.group(2),
                          "line": int(report.group(3)), "message": report.group(4).strip(),
                          "time": int(place.group(1)), "scope": place.group(2)})
        else:
            found.append({"severity": "unparsed", "file": None, "line": None,
                          "message": text.strip(), "time": None, "scope": None})
    return found
