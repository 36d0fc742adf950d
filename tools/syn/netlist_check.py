#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# netlist_check.py : completeness of a hierarchical gatesyn netlist
# -----------------------------------------------------------------------------
"""Usage: netlist_check.py NETLIST TOP LIBS EXPECT..

LIBS is a space-separated list of Liberty files (plain or .gz). Each EXPECT is
PATTERN=COUNT: the top must hold exactly COUNT instances of modules whose name
matches PATTERN (fnmatch). Every instantiated module must be defined in the
netlist or be a cell of the libraries. Exits 1 on a failed check, 2 on an
unreadable input, and prints one line per module kept below the top."""

import fnmatch
import gzip
import re
import sys
from collections import Counter

DECLARATIONS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
                "tri", "wand", "wor", "logic", "tri0", "tri1", "defparam", "specify"}
NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"


def fail(text, code=1):
    print(f"ERROR {text}")
    sys.exit(code)


def liberty_cells(paths):
    cells = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        try:
            with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
                cells.update(re.findall(r"^\s*cell\s*\(\s*\"?([^\"\s)]+)\"?\s*\)", handle.read(), re.M))
        except OSError as error:
            fail(f"library unreadable: {error}", 2)
    return cells


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def read_modules(path):
    """Module name -> Counter of instantiated module names."""
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = strip_comments(handle.read())
    except OSError as error:
        fail(f"netlist unreadable: {error}", 2)
    modules = {}
    for match in re.finditer(rf"\bmodule\s+({NAME})(.*?)\bendmodule\b", text, re.S):
        name, body = match[1], match[2]
        header_end = body.find(";")
        if header_end < 0:
            fail(f"module {name} has no header", 2)
        uses = Counter()
        for statement in body[header_end + 1:].split(";"):
            statement = statement.strip()
            if not statement:
                continue
            first = re.match(rf"({NAME})", statement)
            if not first or first[1] in DECLARATIONS:
                continue
            rest = statement[first.end():].lstrip()
            if rest.startswith("#"):
                depth = 0
                for index, char in enumerate(rest):
                    depth += (char == "(") - (char == ")")
                    if char == ")" and depth == 0:
                        rest = rest[index + 1:].lstrip()
                        break
            if not re.match(rf"{NAME}\s*(\[[^\]]*\]\s*)?\(", rest):
                fail(f"statement in {name} not understood: {statement[:80]}", 2)
            uses[first[1]] += 1
        if name in modules:
            fail(f"module {name} is defined twice")
        modules[name] = uses
    return modules


def main():
    if len(sys.argv) < 4:
        fail(__doc__, 2)
    netlist, top, libs = sys.argv[1:4]
    expects = []
    for word in sys.argv[4:]:
        pattern, _, count = word.partition("=")
        if not count.isdigit():
            fail(f"expectation '{word}' is not PATTERN=COUNT", 2)
        expects.append((pattern, int(count)))
    if not expects:
        fail("no PATTERN=COUNT given", 2)

    cells = liberty_cells(libs.split())
    modules = read_modules(netlist)
    if top not in modules:
        fail(f"top {top} is not defined in {netlist}")

    errors = []
    for name, uses in sorted(modules.items()):
        for used in uses:
            if used not in modules and used not in cells:
                errors.append(f"{name} instantiates {used}, which is neither defined nor a library cell")

    # every module reached from the top, with its count of placements
    placed = Counter()
    pending = [(top, 1)]
    while pending:
        name, count = pending.pop()
        for used, number in modules[name].items():
            if used in modules:
                placed[used] += count * number
                pending.append((used, count * number))
    unused = sorted(set(modules) - set(placed) - {top})
    if unused:
        errors.append(f"modules defined but not placed: {' '.join(unused)}")

    for pattern, count in expects:
        found = sum(number for used, number in modules[top].items()
                    if used in modules and fnmatch.fnmatchcase(used, pattern))
        line = f"{top} places {found} instances of {pattern} (expected {count})"
        print(line)
        if found != count:
            errors.append(line)

    top_cells = sum(number for used, number in modules[top].items() if used in cells)
    print(f"module {top:<40} placed {1:>3}  cells {top_cells}")
    for name in sorted(placed):
        own = sum(number for used, number in modules[name].items() if used in cells)
        print(f"module {name:<40} placed {placed[name]:>3}  cells {own}")

    for error in errors:
        print(f"ERROR {error}")
    print("netlist complete" if not errors else "netlist INCOMPLETE")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
