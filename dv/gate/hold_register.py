#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# hold_register.py : netlist copy whose output register ignores reset
# -----------------------------------------------------------------------------
"""Usage: hold_register.py NETLIST PORT OUT

Writes a copy of a flat ASAP7 netlist in which the register that drives the
output PORT, through buffers and inverters only, takes its own output as its
next value. The register then keeps its start value through reset: a
deliberate fault that the gate-level reset test must catch. Exits 2 when the
port has no such register."""

import re
import sys

INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\)\s*;",
                      re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()\s]+(?:\s*\[\d+\])?)?\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(\\\S+\s|[^=\s]+)\s*=\s*(\\\S+\s|[^;\s]+)\s*;", re.MULTILINE)

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK"}
PASS_CELLS = re.compile(r"^(BUFx|HB\dx|INVx)")
REGISTER_CELLS = re.compile(r"^DFFH")


def fail(text):
    print(f"ERROR {text}")
    sys.exit(2)


def net_name(text):
    return text.strip()


def main():
    if len(sys.argv) != 4:
        fail(__doc__.splitlines()[0])
    source, port, target = sys.argv[1:]
    text = open(source).read()

    drivers = {}
    instances = {}
    for match in INSTANCE.finditer(text):
        cell, name, body = match.group(1), match.group(2), match.group(3)
        if cell in ("module", "input", "output", "wire", "assign"):
            continue
        pins = {pin: net_name(net) for pin, net in PIN.findall(body) if net}
        instances[name] = (cell, pins, match.start(3), match.end(3))
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                drivers[net] = name
    aliases = {net_name(left): net_name(right) for left, right in ASSIGN.findall(text)}

    # walk back from the port through assigns, buffers and inverters
    net, seen = port, set()
    while True:
        if net in seen:
            fail(f"loop at {net}")
        seen.add(net)
        if net in aliases:
            net = aliases[net]
            continue
        name = drivers.get(net)
        if name is None:
            fail(f"no cell drives {net} on the way back from {port}")
        cell, pins, _, _ = instances[name]
        if REGISTER_CELLS.match(cell):
            break
        if not PASS_CELLS.match(cell) or "A" not in pins:
            fail(f"{port} is driven through {cell} {name}, not by a register")
        net = pins["A"]

    output_pin = "QN" if "QN" in pins else "Q"
    if "D" not in pins or output_pin not in pins:
        fail(f"register {name} ({cell}) has no D or output pin")
    held = "hold_register_d"
    body_start, body_end = instances[name][2], instances[name][3]
    body = text[body_start:body_end]
    body = re.sub(r"\.D\s*\([^()]*\)", f".D({held})", body, count=1)

    # a QN register needs an inverter to hold its value
    extra = f"  wire {held};\n"
    if output_pin == "QN":
        extra += f"  INVx1_ASAP7_75t_R hold_register_inv ( .A({pins['QN']} ), .Y({held}) );\n"
    else:
        extra += f"  assign {held} = {pins['Q']} ;\n"
    copy = text[:body_start] + body + text[body_end:]
    end = copy.find("endmodule", body_start)
    if end < 0:
        fail("no endmodule after the register")
    copy = copy[:end] + extra + copy[end:]
    with open(target, "w") as handle:
        handle.write(copy)
    print(f"{name} ({cell}) drives {port}; its D now holds {pins[output_pin]}")


if __name__ == "__main__":
    main()
