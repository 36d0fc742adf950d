#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# draw.py : draw one-line RTL fault sites and their faults
# -----------------------------------------------------------------------------
"""Draws lines with shuf from the units' RTL, half of them control lines, and
picks each line's fault from a fixed list of operators. Rows are appended to
mutants.tsv; rows already in the table are never redrawn or changed. A line
that a test must be shown to reach can be named with --at instead of drawn;
its fault still comes from the same operator list."""

import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
NOTE = ("# Deliberate test bugs: each row is one fault, applied only to a copy of the tree "
        "by run.py, never to the design itself.")

# fixed operator list: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("invert-assign", r"(?<![=!<>])(<=|=)(?!=)\s*", r"\1 ~"),
]

CONTROL_RE = re.compile(r"\b(if|case|valid|ready|grant|lock|busy|full|empty|hit|state|credit)\b|==|!=|&&|\|\|")
SKIP_RE = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|logic|typedef|`)|\$")


def candidates(files):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP_RE.search(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_RE.search(code) else "data"
            rows.append((str(path), number, kind, text))
    return rows


def shuf(items, seed, count):
    if not items:
        return []
    numbered = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"], capture_output=True).stdout
    seed_file = pathlib.Path("/tmp") / f"mutant-seed-{seed}"
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=numbered, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(text, seed):
    code, sep, comment = text.partition("//")
    order = list(range(len(OPERATORS)))
    # rotate the operator list by the line so faults spread over operators
    start = seed % len(order)
    for index in order[start:] + order[:start]:
        name, pattern, replacement = OPERATORS[index]
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            if new_code != code:
                return name, new_code + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True,
                        help="unit=test,... where test is unit:<bench list>, cocotb:<unit job> or top:<job name>")
    parser.add_argument("--file-tests", default="",
                        help="file=test,... overriding the unit's test for one source file")
    parser.add_argument("--files", default="",
                        help="comma list of sources that alone form the pool, for a share drawn "
                             "from one part of a unit")
    parser.add_argument("--at", default="",
                        help="comma list of file:line, named rows instead of a draw")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()

    units = dict(item.split("=", 1) for item in args.units.split(","))
    file_tests = dict(item.split("=", 1) for item in args.file_tests.split(",") if item)
    rows = []
    if TABLE.exists():
        lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
        rows = [line.split("\t") for line in lines[1:] if line.strip()]
    taken = {(row[3], row[4]) for row in rows}
    # a row that did not build leaves the table, so number after the highest id
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    if args.at:
        named = []
        for item in args.at.split(","):
            path, _, number = item.rpartition(":")
            unit = pathlib.Path(path).parent.name
            if unit not in units or (path, number) in taken:
                print(f"{item}: unit not given or line already in the table")
                return 1
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            kind = "control" if CONTROL_RE.search(text.split("//")[0]) else "data"
            named.append((unit, path, int(number), kind, text))
        return write_rows(rows, named, next_id, units, file_tests)

    pool = []
    for unit in sorted(units):
        files = sorted(pathlib.Path(f"rtl/{unit}").glob("*.sv"))
        if args.files:
            files = [f for f in files if str(f) in args.files.split(",")]
        pool += [(unit,) + c for c in candidates(files) if (c[0], str(c[1])) not in taken]
    control = [p for p in pool if p[3] == "control"]
    data = [p for p in pool if p[3] == "data"]
    half = args.count // 2
    drawn = shuf(control, args.seed, half) + shuf(data, args.seed + 1, args.count - half)
    return write_rows(rows, drawn, next_id, units, file_tests)


def write_rows(rows, drawn, next_id, units, file_tests):
    for unit, path, number, kind, text in drawn:
        operator, new = mutate(text, number)
        if operator is None:
            print(f"{path}:{number}: no operator applies, no row")
            continue
        rows.append([f"M{next_id:02d}", unit, kind, path, str(number), operator,
                     text.strip(), new.strip(), file_tests.get(path, units[unit])])
        next_id += 1

    with TABLE.open("w") as handle:
        handle.write(NOTE + "\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows in {TABLE.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
