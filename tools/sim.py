# -----------------------------------------------------------------------------
# sim.py : simulator command line for the cocotb top-level tests
# -----------------------------------------------------------------------------

import subprocess

NAME = "poppy"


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
