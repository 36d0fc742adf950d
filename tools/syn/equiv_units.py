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
# Box pins that the other side never reads
# -----------------------------------------------------------------------------
# A bank input that the bank's netlist never reads, and a bank output that the
# top's netlist never reads, may have lost their drivers in the layout. Such a
# bit is tied to 0 on both sides of the job that compares it, and the job of
# the reading side still proves that its netlist equals its RTL with that pin
# free, so the RTL cannot depend on the bit either. Every job must pass for
# the cut to hold.
EXPR_TOKEN = re.compile(r"\s*(\\\S+|[A-Za-z_][\w$]*|\d+\s*'\s*[sS]?[bBhHdDoO]\s*[0-9a-fA-FxXzZ_?]+"
                        r"|\d+|[\[\]:{},])")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg|tri|supply0|supply1)\b")
RANGE = re.compile(r"^\s*(?:input|output|inout|wire|reg)\s*(?:signed\s*)?(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?"
                   r"\s*(.*?)\s*$", re.S)


def statements(module_text):
    """The module's statements after its header, each without its ';'."""
    header_end = module_text.index(";") + 1
    body = module_text[header_end:module_text.rindex("endmodule")]
    return module_text[:header_end], [part for part in body.split(";") if part.strip()]


def declared_ranges(parts):
    """Name to (direction or None, list of bit indices, MSB first; [None] for a scalar)."""
    ranges = {}
    for part in parts:
        match = DECLARATION.match(part)
        if not match:
            continue
        kind = match.group(1)
        found = RANGE.match(part)
        if not found:
            raise Failure(f"declaration '{part.strip()[:80]}' cannot be read")
        left, right, names = found.groups()
        if left is None:
            bits = [None]
        else:
            left, right = int(left), int(right)
            step = -1 if left >= right else 1
            bits = list(range(left, right + step, step))
        for name in re.findall(r"\\\S+|[A-Za-z_][\w$]*", names):
            direction = kind if kind in ("input", "output", "inout") else None
            known = ranges.get(name)
            if known and known[0] and not direction:
                continue
            ranges[name] = (direction, bits)
    return ranges


def expression_bits(text, ranges):
    """Bits of a connection, MSB first: (name, index) or ('', constant bit)."""
    tokens = EXPR_TOKEN.findall(text)
    if "".join(token.strip() for token in tokens) != re.sub(r"\s+", "", text):
        raise Failure(f"connection '{text.strip()[:80]}' cannot be read")
    position = 0

    def take():
        nonlocal position
        token = tokens[position].strip()
        position += 1
        return token

    def peek():
        return tokens[position].strip() if position < len(tokens) else ""

    def constant(token):
        width, _, rest = token.replace(" ", "").partition("'")
        rest = rest.lstrip("sS")
        radix, digits = rest[0].lower(), rest[1:].replace("_", "")
        if any(char in "xXzZ?" for char in digits):
            raise Failure(f"constant {token} holds x or z")
        value = int(digits, {"b": 2, "h": 16, "d": 10, "o": 8}[radix])
        return [("", (value >> bit) & 1) for bit in range(int(width) - 1, -1, -1)]

    def item():
        token = take()
        if token == "{":
            if re.match(r"^\d+$", peek()) and tokens[position + 1].strip() == "{":
                count = int(take())
                inner = item()
                if take() != "}":
                    raise Failure(f"replication in '{text.strip()[:80]}' has no end")
                return inner * count
            bits = item()
            while peek() == ",":
                take()
                bits += item()
            if take() != "}":
                raise Failure(f"concatenation in '{text.strip()[:80]}' has no end")
            return bits
        if "'" in token:
            return constant(token)
        if re.match(r"^\d+$", token):
            raise Failure(f"unsized constant {token} in a connection")
        if peek() == "[":
            take()
            left = int(take())
            right = left
            if peek() == ":":
                take()
                right = int(take())
            if take() != "]":
                raise Failure(f"select of {token} has no end")
            step = -1 if left >= right else 1
            return [(token, index) for index in range(left, right + step, step)]
        if token not in ranges:
            raise Failure(f"net {token} is not declared")
        return [(token, index) for index in ranges[token][1]]

    bits = item() if tokens else []
    if position != len(tokens):
        raise Failure(f"connection '{text.strip()[:80]}' has more after its end")
    return bits


INSTANCE_HEAD = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")


PLAIN_NAME = re.compile(r"\\\S+|[A-Za-z_][\w$]*")
EXPRESSION_BODY = re.compile(r"(?:\\\S+|[^()\\])*")


def connections(part):
    """Pin name to (start, end) of its expression in one instance statement,
    read pin by pin from the end of the instance's name."""
    head = INSTANCE_HEAD.match(part)
    if not head:
        raise Failure(f"statement '{part.strip()[:80]}' is no instance")
    found = {}
    index = head.end()
    length = len(part)
    while True:
        while index < length and (part[index].isspace() or part[index] == ","):
            index += 1
        if index >= length:
            raise Failure(f"pin list of {head.group(2)} has no end")
        if part[index] == ")":
            return found
        if part[index] != ".":
            raise Failure(f"pin list of {head.group(2)} is not by name")
        name = PLAIN_NAME.match(part, index + 1)
        if not name:
            raise Failure(f"pin of {head.group(2)} has no name")
        index = name.end()
        while index < length and part[index].isspace():
            index += 1
        if index >= length or part[index] != "(":
            raise Failure(f"pin {name.group(0)} of {head.group(2)} has no connection")
        body = EXPRESSION_BODY.match(part, index + 1)
        if body.end() >= length or part[body.end()] != ")":
            raise Failure(f"connection of {name.group(0)} of {head.group(2)} cannot be read")
        found[name.group(0)] = (index + 1, body.end())
        index = body.end() + 1


def instance_name(part):
    match = INSTANCE_HEAD.match(part)
    return (match.group(1), match.group(2).strip().lstrip("\\")) if match else (None, None)


def used_bits(parts, ranges):
    """How often each bit appears in the connections and assigns of a module."""
    uses = {}
    for part in parts:
        if DECLARATION.match(part):
            continue
        stripped = part.strip()
        if stripped.startswith("assign"):
            sides = stripped[len("assign"):].split("=", 1)
            if len(sides) != 2:
                raise Failure(f"assign '{stripped[:80]}' cannot be read")
            expressions = sides
        else:
            _, instance = instance_name(part)
            if instance is None:
                raise Failure(f"statement '{stripped[:80]}' cannot be read")
            expressions = [part[start:end] for start, end in connections(part).values()]
        for expression in expressions:
            for bit in expression_bits(expression, ranges):
                if bit[0]:
                    uses[bit] = uses.get(bit, 0) + 1
    return uses


def unread_inputs(module_text):
    """Input bits of a module that nothing inside it reads."""
    _, parts = statements(module_text)
    ranges = declared_ranges(parts)
    uses = used_bits(parts, ranges)
    return {(name, index) for name, (direction, bits) in ranges.items() if direction == "input"
            for index in bits if (name, index) not in uses}


def unread_box_outputs(top_text, placed, module_ports):
    """Output bits of each kept instance that the top never reads: the net
    at the pin has no other use and is no output of the top."""
    _, parts = statements(top_text)
    ranges = declared_ranges(parts)
    uses = used_bits(parts, ranges)
    top_outputs = {(name, index) for name, (direction, bits) in ranges.items()
                   if direction == "output" for index in bits}
    unread = {}
    for part in parts:
        _, instance = instance_name(part)
        if instance not in placed:
            continue
        ports = module_ports[placed[instance]]
        pins = connections(part)
        left = set()
        for name, (direction, bits) in ports.items():
            if direction != "output":
                continue
            if name not in pins:
                left |= {(name, index) for index in bits}
                continue
            start, end = pins[name]
            nets = expression_bits(part[start:end], ranges)
            if nets and len(nets) != len(bits):
                raise Failure(f"pin {name} of {instance} has {len(nets)} bits for {len(bits)}")
            for index, net in zip(bits, nets or [("", 0)] * len(bits)):
                if not nets or (net[0] and uses.get(net, 0) < 2 and net not in top_outputs):
                    left.add((name, index))
        unread[instance] = left
    return unread


def bit_text(bit):
    name, index = bit
    if not name:
        return f"1'b{index}"
    return name + (" " if name.startswith("\\") else "") + ("" if index is None else f"[{index}]")


def tie_box_inputs(module_text, instance_bits, instance_widths):
    """The module with the given input bits of each instance tied to 0."""
    header, parts = statements(module_text)
    ranges = declared_ranges(parts)
    changed = 0
    for number, part in enumerate(parts):
        _, instance = instance_name(part)
        bits = instance_bits.get(instance)
        if not bits:
            continue
        pins = connections(part)
        edits = []
        for name in sorted({name for name, _ in bits}):
            if name not in pins:
                raise Failure(f"pin {name} of {instance} is not connected")
            start, end = pins[name]
            nets = expression_bits(part[start:end], ranges)
            order = instance_widths[instance][name][1]
            if len(nets) != len(order):
                raise Failure(f"pin {name} of {instance} has {len(nets)} bits for {len(order)}")
            tied = [("", 0) if (name, index) in bits else net for index, net in zip(order, nets)]
            edits.append((start, end, "{ " + ", ".join(bit_text(bit) for bit in tied) + " }"))
            changed += sum(1 for index in order if (name, index) in bits)
        for start, end, text in sorted(edits, reverse=True):
            part = part[:start] + text + part[end:]
        parts[number] = part
    return header + ";".join(parts) + ";\nendmodule\n", changed


def tie_outputs(module_text, bits):
    """The module with the given output bits tied to 0: the port is driven
    from a copy of its net with those bits left out."""
    if not bits:
        return module_text
    header, parts = statements(module_text)
    ranges = declared_ranges(parts)
    names = sorted({name for name, _ in bits})
    inner = {name: (name + "__cut " if name.startswith("\\") else name + "__cut") for name in names}
    patterns = {name: re.compile((re.escape(name) + r"(?=\s)") if name.startswith("\\") else
                                 (r"(?<![\w$\\.])" + re.escape(name) + r"(?![\w$])"))
                for name in names}
    declared = set()
    for number, part in enumerate(parts):
        match = DECLARATION.match(part)
        if match and match.group(1) == "output":
            continue
        for name in names:
            if name in part and patterns[name].search(part):
                part = patterns[name].sub(lambda _, name=name: inner[name].rstrip(), part)
                if match:
                    declared.add(name)
        parts[number] = part
    wires = []
    extra = []
    for name in names:
        direction, order = ranges.get(name, (None, None))
        if direction != "output":
            raise Failure(f"{name} is not an output of the module")
        width = "" if order == [None] else f"[{order[0]}:{order[-1]}] "
        if name not in declared:
            wires.append(f"\n  wire {width}{inner[name]}")
        kept = [("", 0) if (name, index) in bits else (inner[name].rstrip(), index) for index in order]
        extra.append(f"\n  assign {name}{' ' if name.startswith(chr(92)) else ''}= "
                     "{ " + ", ".join(bit_text(bit) for bit in kept) + " }")
    # the checker wants every name declared before its first use
    return header + ";".join(wires + parts + extra) + ";\nendmodule\n"


def write_bits(path, bits):
    with open(path, "w", encoding="utf-8") as handle:
        for bit in sorted(bits, key=lambda bit: (bit[0], -1 if bit[1] is None else bit[1])):
            handle.write(bit_text(bit).strip() + "\n")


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

        # pins that the reading side never reads
        module_ports = {}
        cut_inputs = {}
        for module in sorted(set(placed.values())):
            ranges = declared_ranges(statements(modules[module])[1])
            module_ports[module] = {name: entry for name, entry in ranges.items() if entry[0]}
            cut_inputs[module] = unread_inputs(modules[module])
        unread_outputs = unread_box_outputs(modules[top], placed, module_ports)
        cut_outputs = {}
        for instance, module in placed.items():
            cut_outputs[module] = cut_outputs.get(module, unread_outputs[instance]) & unread_outputs[instance]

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
        tied = {instance: cut_inputs[module] for instance, module in placed.items()}
        widths = {instance: module_ports[module] for instance, module in placed.items()}
        top_text, cut_count = tie_box_inputs(top_text, tied, widths)
        ref_path = os.path.join(top_folder, "in", "ref.v")
        with open(ref_path, encoding="utf-8") as handle:
            ref_text = handle.read()
        ref_top, ref_count = tie_box_inputs(ref_modules[top], tied, widths)
        if ref_count != cut_count:
            raise Failure(f"{cut_count} box input bits tied in the netlist, {ref_count} in the reference")
        with open(ref_path, "w", encoding="utf-8") as handle:
            handle.write(ref_text.replace(ref_modules[top], ref_top))
        write_bits(os.path.join(top_folder, "left_out.txt"),
                   {(f"{instance} {name}", index) for instance, bits in tied.items() for name, index in bits})

        kept_text = "".join(top_text if module == top else modules[module]
                            for module in order if module not in renamed)
        with open(os.path.join(top_folder, "in", "netlist.v"), "w", encoding="utf-8") as handle:
            handle.write(kept_text)
        write_job(top_folder, top, top, "in/ref.v.boxes", hints, options)
        jobs = [("top", top_folder, top, f"{len(placed)} boxes, {cut_count} box input bits that no bank reads tied")]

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
            ref_path = os.path.join(job_folder, "in", "ref.v")
            with open(ref_path, encoding="utf-8") as handle:
                ref_text = handle.read()
            ref_modules, _ = split_modules(ref_text)
            if rtl_module not in ref_modules:
                raise Failure(f"reference of {module} has no module {rtl_module}")
            with open(ref_path, "w", encoding="utf-8") as handle:
                handle.write(ref_text.replace(ref_modules[rtl_module],
                                              tie_outputs(ref_modules[rtl_module], cut_outputs[module])))
            write_bits(os.path.join(job_folder, "left_out.txt"), cut_outputs[module])
            alone = re.sub(r"^module\s+\\?%s\b" % re.escape(module), f"module {rtl_module}",
                           tie_outputs(modules[module], cut_outputs[module]), count=1)
            with open(os.path.join(job_folder, "in", "netlist.v"), "w", encoding="utf-8") as handle:
                handle.write(alone)
            write_job(job_folder, rtl_module, rtl_module, None, hints, options)
            instances = [instance for instance, placed_module in placed.items()
                         if placed_module == module]
            jobs.append((module, job_folder, module, " ".join(params) + " at " + " ".join(instances)
                         + f", {len(cut_outputs[module])} output bits that the top does not read tied"))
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
