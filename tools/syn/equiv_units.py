#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# equiv_units.py : kept modules and boxed top proved against the RTL
# -----------------------------------------------------------------------------
"""Usage: equiv_units.py NAME FOLDER NETLIST TOP_STAGES key=value ...
       equiv_units.py sources FOLDER key=value ...

The first form proves the netlist unit by unit, the top guided by the stages
of its synthesis with the kept modules as boxes. The second writes the box
stubs of the kept modules to FOLDER and prints the sources with the stubs in
place of the kept modules' files, for that synthesis.

Keys: top, params, keep, sources, macros, libs, defines, modports,
unit_stages, jobs, parallel, wall, threads, rss. Lists are words separated by
spaces.
modports lists interface.modport views for the generic interface ports of the
kept modules. unit_stages is the stages folder of a kept module's own
synthesis, with {NAME} for the value of its parameter NAME. jobs names the
jobs to run (top and kept module names), all by default, and parallel how
many run at once. Exit 0 only when every job that runs exits 0."""

import json
import os
from concurrent.futures import ThreadPoolExecutor
import re
import shutil
import subprocess
import sys
import time

REF_TOOL = "gatesyn"
EQUIV_TOOL = "eqcheck"

MODULE_START = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
BOX_PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
SIZED_VALUE = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_]+)$")


class Failure(Exception):
    pass


# -----------------------------------------------------------------------------
# Netlist text
# -----------------------------------------------------------------------------
def split_modules(text):
    modules = {}
    order = []
    current = None
    lines = []
    for line in text.splitlines(keepends=True):
        if current is None:
            match = MODULE_START.match(line)
            if match:
                current = match.group(1).lstrip("\\")
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            modules[current] = "".join(lines)
            order.append(current)
            current = None
    if current is not None:
        raise Failure(f"module {current} has no endmodule")
    return modules, order


def kept_instances(module_text, prefixes):
    """Instance name to module name, for instances of the kept modules."""
    pattern = re.compile(
        r"^\s*((?:%s)__[0-9A-Za-z_$]+)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\("
        % "|".join(re.escape(prefix) for prefix in prefixes),
        re.M)
    found = {}
    for module, instance in pattern.findall(module_text):
        found[instance.lstrip("\\").strip()] = module
    return found


def parameter_value(text):
    text = text.strip()
    match = SIZED_VALUE.match(text)
    if match:
        width, signed, radix, digits = match.groups()
        value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[radix])
        if signed and value >= 1 << (int(width) - 1):
            value -= 1 << int(width)
        return str(value)
    if re.match(r"^-?\d+$", text):
        return text
    raise Failure(f"box parameter value '{text}' cannot be read")


def box_parameters(boxes_path, prefixes):
    """Box name to (module, parameter list), from the notes of the box file."""
    boxes = {}
    with open(boxes_path, encoding="utf-8") as handle:
        for line in handle:
            match = BOX_NOTE.match(line.strip())
            if not match:
                continue
            box, module, params = match.groups()
            if module not in prefixes:
                continue
            boxes[box] = (module, [f"{name}={parameter_value(value)}"
                                   for name, value in BOX_PARAM.findall(params)])
    return boxes


# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
def expand_sources(sources):
    files = []
    for source in sources:
        if not source.endswith(".f"):
            files.append(source)
            continue
        with open(source, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith(("#", "//")):
                    continue
                nested = re.match(r"^-f\s+(\S+)$", line)
                if nested:
                    files += expand_sources([nested.group(1)])
                elif line.startswith(("-", "+")):
                    raise Failure(f"option '{line}' in {source} is not handled")
                else:
                    files.append(line)
    return files


def box_stub(files, module, modports, folder):
    """The module's header alone, with each generic interface port given its
    modport, as the reference needs plain directions at a box."""
    start = re.compile(r"^module\s+%s\b" % re.escape(module), re.M)
    for path in files:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        match = start.search(text)
        if not match:
            continue
        end = text.find("\n);", match.start())
        if end < 0:
            raise Failure(f"port list of {module} in {path} has no end")
        header = text[match.start():end + 3]

        def view(port):
            interface, name = port.group(2), port.group(3)
            if interface not in modports:
                raise Failure(f"port {name} of {module} is a generic {interface}: give its modport")
            return f"{port.group(1)}{interface}.{modports[interface]} {name}{port.group(4)}"

        header = re.sub(r"(?m)^(\s*)(\w+_if)\s+(\w+)(\s*,?)$", view, header)
        stub = os.path.join(folder, f"{module}_box.sv")
        with open(stub, "w", encoding="utf-8") as handle:
            handle.write(header + "\nendmodule\n")
        return path, stub
    raise Failure(f"no source defines module {module}")


def source_words(sources):
    words = []
    for source in sources:
        words += ["-f", source] if source.endswith(".f") else [source]
    return words


def reference(folder, top, params, boxes, options, sources=None):
    command = [REF_TOOL, "ref", "--top", top]
    for param in params:
        command += ["-G", param]
    for define in options["defines"]:
        command += ["-D", define]
    for box in options["macros"] + boxes:
        command += ["--blackbox", box]
    if boxes:
        command.append("--boxes-by-parameters")
    for lib in options["libs"]:
        command += ["--lib", lib]
    command += ["-o", os.path.join(folder, "in", "ref.v"),
                "--findings", os.path.join(folder, "in", "ref.found")]
    command += source_words(sources if sources is not None else options["sources"])
    with open(os.path.join(folder, "ref.log"), "w", encoding="utf-8") as log:
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        raise Failure(f"reference of {top} exited {code}, see {folder}/ref.log")


def write_job(folder, golden_top, candidate_top, boxes_file, hints, options):
    golden = ["in/ref.v"] + ([boxes_file] if boxes_file else [])
    candidate = ["in/netlist.v"] + ([boxes_file] if boxes_file else [])
    libs = ", ".join(f"'{lib}'" for lib in options["libs"])
    lines = [
        "input_paths:",
        "  - [" + ", ".join(f"'{path}'" for path in golden) + "]",
        "  - [" + ", ".join(f"'{path}'" for path in candidate) + "]",
        f"verilog_design1_top: '{golden_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk']",
    ]
    if hints:
        lines.append("hints: ['in/stages']")
    lines.append(f"budget_wall_s: {options['wall']}")
    if options["threads"]:
        lines.append(f"threads: {options['threads']}")
    if options["rss"]:
        lines.append(f"budget_rss_gb: {options['rss']}")
    lines.append("report_json: equiv.json")
    with open(os.path.join(folder, "job.yaml"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def check(folder):
    """The checker runs in the job's own folder with its inputs in in/."""
    start = time.time()
    with open(os.path.join(folder, "equiv.log"), "w", encoding="utf-8") as log:
        code = subprocess.run([EQUIV_TOOL, "--config", "job.yaml"], cwd=folder,
                              stdout=log, stderr=subprocess.STDOUT).returncode
    wall = time.time() - start
    report = {}
    report_path = os.path.join(folder, "equiv.json")
    if os.path.isfile(report_path):
        with open(report_path, encoding="utf-8") as handle:
            try:
                report = json.load(handle)
            except ValueError:
                report = {}
    return code, wall, report


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
def prepare(folder, stages):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, "in"))
    if stages and os.path.isdir(stages):
        shutil.copytree(stages, os.path.join(folder, "in", "stages"))
        return True
    return False


def parse_options(words):
    options = {"top": "", "params": [], "keep": [], "sources": [], "macros": [], "libs": [],
               "defines": [], "modports": [], "unit_stages": "", "jobs": [], "parallel": "1",
               "wall": "3600",
               "threads": "", "rss": ""}
    for word in words:
        key, _, value = word.partition("=")
        if key not in options:
            print(f"equiv_units.py: unknown key '{key}'")
            sys.exit(2)
        options[key] = value.split() if isinstance(options[key], list) else value
    return options


def box_sources(folder, options):
    modports = dict(view.split(".", 1) for view in options["modports"])
    files = expand_sources(options["sources"])
    for module in options["keep"]:
        original, stub = box_stub(files, module, modports, folder)
        files = [stub if path == original else path for path in files]
    return files


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "sources":
        folder = sys.argv[2]
        options = parse_options(sys.argv[3:])
        os.makedirs(folder, exist_ok=True)
        try:
            print(" ".join(box_sources(folder, options)))
        except Failure as error:
            print(f"ERROR {error}", file=sys.stderr)
            sys.exit(1)
        sys.exit(0)
    if len(sys.argv) < 5:
        print(__doc__)
        sys.exit(2)
    name, folder, netlist_path, stages = sys.argv[1:5]
    options = parse_options(sys.argv[5:])
    top = options["top"]
    keep = options["keep"]
    if not top or not keep:
        print("equiv_units.py: top= and keep= are needed")
        sys.exit(2)

    try:
        if not os.path.isfile(netlist_path):
            raise Failure(f"netlist {netlist_path} is missing")
        with open(netlist_path, encoding="utf-8") as handle:
            netlist = handle.read()
        modules, order = split_modules(netlist)
        if top not in modules:
            raise Failure(f"netlist has no module {top}")
        placed = kept_instances(modules[top], keep)
        if not placed:
            raise Failure(f"the top places no instance of {' '.join(keep)}")

        # top with the kept modules as boxes
        top_folder = os.path.join(folder, "top")
        if stages and not os.path.isdir(stages):
            raise Failure(f"stages {stages} of the top are missing")
        hints = prepare(top_folder, stages)
        files = box_sources(top_folder, options)
        reference(top_folder, top, options["params"], keep, options, files)
        with open(os.path.join(top_folder, "in", "ref.v"), encoding="utf-8") as handle:
            ref_modules, _ = split_modules(handle.read())
        if top not in ref_modules:
            raise Failure(f"reference has no module {top}")
        ref_placed = kept_instances(ref_modules[top], keep)
        boxes = box_parameters(os.path.join(top_folder, "in", "ref.v.boxes"), keep)
        if sorted(ref_placed) != sorted(placed):
            raise Failure("kept instances differ: netlist "
                          f"{sorted(placed)}, reference {sorted(ref_placed)}")

        renamed = {}
        for instance, module in placed.items():
            box = ref_placed[instance]
            if box not in boxes:
                raise Failure(f"box {box} of {instance} has no parameters in ref.v.boxes")
            if renamed.get(module, box) != box:
                raise Failure(f"netlist module {module} stands for two boxes")
            renamed[module] = box

        # The kept instances take the reference's box names, which the stages
        # of the top's own synthesis use too.
        top_text = modules[top]
        for module, box in renamed.items():
            top_text = re.sub(r"(?m)^(\s*)%s(\s)" % re.escape(module), r"\g<1>%s\g<2>" % box, top_text)
        kept_text = "".join(top_text if module == top else modules[module]
                            for module in order if module not in renamed)
        with open(os.path.join(top_folder, "in", "netlist.v"), "w", encoding="utf-8") as handle:
            handle.write(kept_text)
        write_job(top_folder, top, top, "in/ref.v.boxes", hints, options)
        jobs = [("top", top_folder, top, f"{len(placed)} boxes")]

        # each kept module alone
        # The module alone, under the name of its RTL, as its own synthesis
        # writes it, so that the stages of that synthesis can guide the proof.
        for module, box in sorted(renamed.items()):
            rtl_module, params = boxes[box]
            job_folder = os.path.join(folder, module)
            values = dict(param.split("=", 1) for param in params)
            unit_stages = ""
            if options["unit_stages"]:
                try:
                    unit_stages = options["unit_stages"].format(**values)
                except KeyError as error:
                    raise Failure(f"unit_stages names {error}, which {module} lacks") from error
                if not os.path.isdir(unit_stages):
                    raise Failure(f"stages {unit_stages} of {module} are missing")
            hints = prepare(job_folder, unit_stages)
            reference(job_folder, rtl_module, params, [], options)
            alone = re.sub(r"^module\s+\\?%s\b" % re.escape(module), f"module {rtl_module}",
                           modules[module], count=1)
            with open(os.path.join(job_folder, "in", "netlist.v"), "w", encoding="utf-8") as handle:
                handle.write(alone)
            write_job(job_folder, rtl_module, rtl_module, None, hints, options)
            instances = [instance for instance, placed_module in placed.items()
                         if placed_module == module]
            jobs.append((module, job_folder, module, " ".join(params) + " at " + " ".join(instances)))
    except Failure as error:
        print(f"ERROR {error}")
        print(f"FAIL equiv {name}")
        sys.exit(1)

    unknown = set(options["jobs"]) - {label for label, _, _, _ in jobs}
    if unknown:
        print(f"ERROR jobs {' '.join(sorted(unknown))} do not exist")
        print(f"FAIL equiv {name}")
        sys.exit(1)
    if options["jobs"]:
        jobs = [job for job in jobs if job[0] in options["jobs"]]

    def run(job):
        label, job_folder, _, note = job
        print(f"job {label}: {note}, budget {options['wall']} s", flush=True)
        code, wall, report = check(job_folder)
        resources = report.get("resources", {})
        verdict = report.get("verdict", "no report")
        print(f"job {label}: exit {code}, {verdict}, {wall:.0f} s, "
              f"peak {resources.get('peak_rss_mb', '?')} MB", flush=True)
        return label, code, verdict, wall, resources.get("peak_rss_mb")

    with ThreadPoolExecutor(max_workers=max(1, int(options["parallel"]))) as pool:
        results = list(pool.map(run, jobs))
    status = 0 if all(code == 0 for _, code, _, _, _ in results) else 1

    print()
    print(f"{'job':<28}{'exit':>6}  {'verdict':<18}{'wall (s)':>10}{'peak (MB)':>11}")
    for label, code, verdict, wall, peak in results:
        peak_text = "?" if peak is None else str(peak)
        print(f"{label:<28}{code:>6}  {verdict:<18}{wall:>10.0f}{peak_text:>11}")
    if options["jobs"]:
        print(f"\nonly the jobs {' '.join(options['jobs'])} were run")
    print(f"\n{'PASS' if status == 0 else 'FAIL'} equiv {name} ({len(results)} jobs, "
          f"budget {options['wall']} s each)")
    sys.exit(status)


if __name__ == "__main__":
    main()
