# -----------------------------------------------------------------------------
# test_reg_header.py : register header against the specification's map
# -----------------------------------------------------------------------------

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "iv_l2_regs.h"

PREFIX = "IV_L2_"

# index ranges of the map's parameters
INDEX_RANGES = {"t": range(16), "c": range(4), "p": range(16), "b": range(8), "n": range(1, 20)}

# header macros that no table row names
HELPERS = {"IV_L2_REGS_H", "IV_L2_DESC_BASE", "IV_L2_DESC_STRIDE", "IV_L2_DESC",
           "IV_L2_ADDR_LO", "IV_L2_ADDR_HI"}

# field values given in the meaning text, as header prefix and value names
ENUMS = {("MAINT_CTRL", "OP"): ("MAINT_OP_", {"clean": "CLEAN", "invalidate": "INVALIDATE",
                                              "clean-invalidate": "CLEAN_INV", "none": None}),
         ("RAS_INJECT", "TARGET"): ("RAS_TARGET_", {"data": "DATA", "tag": "TAG",
                                                     "state": "STATE"})}

# unit table sources and their header macros
UNIT_SOURCES = {"engine port": "UNIT_PORT", "host port": "UNIT_HOST",
                "memory masters": "UNIT_MEM", "bank": "UNIT_BANK"}

ACCESS_TYPES = {"RO", "RW", "W1C", "W1S", "WC", "WO"}


class ParseError(Exception):
    pass


# =============================================================================
# Specification
# =============================================================================
def register_section(text):
    start = re.search(r"^14 Registers\n=+\n", text, re.M)
    end = re.search(r"^15 Reset and Initialization\n=+\n", text, re.M)
    if not start or not end:
        raise ParseError("register section 14 not found in the specification")
    return text[start.end():end.start()]


def list_tables(section):
    """Every list-table of the section as (lead-in text, header, rows)."""
    tables = []
    lines = section.splitlines()
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        lead = " ".join(lines[max(0, index - 4):index])
        index += 1
        rows = []
        while index < len(lines) and (lines[index].startswith("   ") or not lines[index].strip()):
            line = lines[index]
            index += 1
            if not line.strip() or line.lstrip().startswith(":"):
                continue
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("   * -") and not line[6:].strip():
                rows.append([""])
            elif line.startswith("     - ") or line.rstrip() == "     -":
                if not rows:
                    raise ParseError(f"table cell before any row: {line!r}")
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            else:
                raise ParseError(f"table line not understood: {line!r}")
        if not rows:
            raise ParseError(f"empty table after: {lead!r}")
        width = len(rows[0])
        for row in rows:
            if len(row) != width:
                raise ParseError(f"row of {len(row)} cells in a table of {width}: {row}")
        tables.append((lead, [cell.strip("`") for cell in rows[0]], rows[1:]))
    return tables


def names(cell):
    return re.findall(r"``([^`]+)``", cell)


def offset_values(expression):
    """Every offset of a map row, keyed by its index tuple."""
    letters = sorted(set(re.findall(r"\b([tcpbn])\b", expression)),
                     key=lambda letter: expression.index(letter))
    python = re.sub(r"(0x[0-9A-Fa-f]+|\d+) ([tcpbn])\b", r"\1*\2", expression)
    if not re.fullmatch(r"[0-9A-Fa-fx+* tcpbn]+", python):
        raise ParseError(f"offset not understood: {expression!r}")
    return letters, evaluate_all(python, letters)


def evaluate_all(python, letters):
    result = {}

    def walk(bound, rest):
        if not rest:
            result[tuple(bound[letter] for letter in letters)] = eval(python, {}, dict(bound))
            return
        for value in INDEX_RANGES[rest[0]]:
            walk({**bound, rest[0]: value}, rest[1:])

    walk({}, letters)
    return result


def bit_range(bits):
    """(high, low) of a bit cell, or None for a build-dependent width."""
    if re.fullmatch(r"``[A-Z_]+``-1:0", bits):
        return None
    match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
    if not match:
        raise ParseError(f"bits not understood: {bits!r}")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def parse_spec(text):
    section = register_section(text)
    tables = list_tables(section)
    spec = {"access": set(), "map": [], "fields": [], "enums": [], "codes": [], "units": [],
            "irq": [], "sizes": {}}
    for lead, header, rows in tables:
        if header == ["Type", "Meaning"]:
            spec["access"] = {row[0] for row in rows}
        elif header == ["Offset", "Register", "Type", "Reset", "Section"]:
            for offset, register, access, reset, _ in rows:
                (name,) = names(register)
                spec["map"].append((name, offset, access, reset))
        elif header == ["Register", "Bits", "Field", "Meaning"]:
            current = []
            for register, bits, field, meaning in rows:
                if register:
                    current = names(register)
                    if not current:
                        raise ParseError(f"register cell not understood: {register!r}")
                    if len(current) == 2 and current[1].startswith("_"):
                        current = [current[0], current[0].rsplit("_", 1)[0] + current[1]]
                fields = names(field) or ["none"]
                spec["fields"].append((current, bits, fields[0], meaning))
        elif header == ["Code", "Name", "Status bit", "Event"]:
            for code, name, _, _ in rows:
                spec["codes"].append((int(code), names(name)[0]))
        elif header == ["Unit", "Source"]:
            for unit, source in rows:
                spec["units"].append((unit, source))
        elif header == ["Bit", "Name", "Set by"]:
            for bit, name, _ in rows:
                spec["irq"].append((int(bit), names(name)[0]))
        elif header == ["Event", "Address", "Info"]:
            # contents of a log entry, no register layout
            continue
        else:
            raise ParseError(f"table not understood, header {header}")

    for letter, size in (("t", "NUM_TABLES"), ("c", "NUM_CLASSES")):
        match = re.search(rf"``{letter}`` (?:is )?an? \w+ \(0 to (\d+)\)", section)
        if not match:
            raise ParseError(f"range of ``{letter}`` not found in section 14.2")
        spec["sizes"][size] = int(match.group(1)) + 1
    match = re.search(r"written to an? (\d+)-entry log", section)
    if not match:
        raise ParseError("log depth not found in section 14.7")
    spec["sizes"]["ERR_LOG_DEPTH"] = int(match.group(1))
    for kind in ("map", "fields", "codes", "units", "irq"):
        if not spec[kind]:
            raise ParseError(f"no {kind} table in section 14")
    return spec


# =============================================================================
# Header
# =============================================================================
DEFINE = re.compile(r"#define\s+(\w+)(\(([\w, ]*)\))?\s+(.*?)\s*(?:/\*\s*(.*?)\s*\*/)?$")


def parse_header(text):
    """Every macro as name -> (parameters, body, comment), in file order."""
    macros = {}
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if not stripped or re.fullmatch(r"/\*.*\*/", stripped):
            continue
        if stripped in ("#ifndef IV_L2_REGS_H", "#define IV_L2_REGS_H", "#endif"):
            continue
        match = DEFINE.fullmatch(stripped)
        if not match or not match.group(4):
            raise ParseError(f"header line {number} not understood: {line!r}")
        name, _, params, body, comment = match.groups()
        if name in macros:
            raise ParseError(f"header line {number}: {name} defined twice")
        params = [p.strip() for p in params.split(",")] if params else None
        macros[name] = (params, body, comment)
    return macros


def python_body(body):
    body = body.replace("(unsigned)", "")
    body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
    if not re.fullmatch(r"[\w\s()+*<>&|,~-]+", body):
        raise ParseError(f"macro body not understood: {body!r}")
    return body


def header_namespace(macros):
    scope = {"__builtins__": {}}
    for name, (params, body, _) in macros.items():
        if name == "IV_L2_REGS_H":
            continue
        source = python_body(body)
        try:
            if params is None:
                scope[name] = eval(source, scope)
            else:
                scope[name] = eval(f"lambda {', '.join(params)}: {source}", scope)
        except Exception as error:
            raise ParseError(f"macro {name} not evaluated: {error}") from error
    del scope["__builtins__"]
    return scope


# =============================================================================
# Comparison
# =============================================================================
def compare(spec_text, header_text):
    spec = parse_spec(spec_text)
    macros = parse_header(header_text)
    values = header_namespace(macros)
    errors = []
    used = set(HELPERS)

    def get(name):
        full = PREFIX + name
        used.add(full)
        return values.get(full)

    def expect(name, wanted, what):
        value = get(name)
        if value is None:
            errors.append(f"{what}: header has no {PREFIX}{name}")
        elif value != wanted:
            errors.append(f"{what}: header {PREFIX}{name} is {value:#x}, specification {wanted:#x}")

    # sizes
    for name, size in spec["sizes"].items():
        expect(name, size, "size")

    # offsets, access types and reset values
    for name, offset, access, reset in spec["map"]:
        base = name.split("(")[0]
        letters, offsets = offset_values(offset)
        macro = get(base)
        if macro is None:
            errors.append(f"{name}: header has no {PREFIX}{base}")
            continue
        for index, wanted in offsets.items():
            got = macro(*index) if letters else macro
            if got != wanted:
                errors.append(f"{name}{index if letters else ''}: header offset {got:#06x}, "
                              f"specification {wanted:#06x}")
        kinds = [kind.strip() for kind in access.split(",")]
        if not set(kinds) <= spec["access"]:
            errors.append(f"{name}: access {access!r} is not a type of section 14.1")
        comment = macros[PREFIX + base][2]
        if comment != access:
            errors.append(f"{name}: header access comment {comment!r}, specification {access!r}")
        reset_macro = PREFIX + base + "_RESET"
        if reset in ("build", "all ways"):
            continue
        if re.fullmatch(r"0x[0-9A-Fa-f]+|0", reset):
            wanted = int(reset, 16)
            if reset_macro in values:
                expect(base + "_RESET", wanted, name)
            elif wanted != 0:
                errors.append(f"{name}: header has no {reset_macro} for reset {reset}")
            continue
        reset_letters, resets = offset_values(reset)
        if not reset_letters or reset_macro not in values:
            errors.append(f"{name}: reset {reset!r} has no header {reset_macro}")
            continue
        used.add(reset_macro)
        for index, wanted in resets.items():
            got = values[reset_macro](*index)
            if got != wanted:
                errors.append(f"{name}{index}: header reset {got:#x}, specification {wanted:#x}")

    # fields
    for registers, bits, field, meaning in spec["fields"]:
        bases = [register.split("(")[0] for register in registers]
        what = f"{'/'.join(bases)}.{field}"
        enum = ENUMS.get((bases[0], field))
        if enum:
            prefix, aliases = enum
            pairs = re.findall(r"(\d+) ([a-z-]+)", meaning)
            if not pairs:
                errors.append(f"{what}: no values found in {meaning!r}")
            for value, word in pairs:
                if word not in aliases:
                    errors.append(f"{what}: value name {word!r} has no header alias")
                elif aliases[word]:
                    expect(prefix + aliases[word], int(value), what)
        if len(bases) == 2:
            parts = [part.strip() for part in bits.split(",")]
            if parts != ["31:6", "7:0"] or not bases[0].endswith("_LO") \
                    or not bases[1].endswith("_HI"):
                errors.append(f"{what}: address pair with bits {bits!r} not understood")
                continue
            expect("ADDR_LO_MASK", mask(31, 6), what)
            expect("ADDR_HI_MASK", mask(7, 0), what)
            continue
        (base,) = bases
        parametric = re.fullmatch(r"(\d+)([a-z])\+(\d+):\1\2", bits)
        if parametric:
            step, letter, extra = int(parametric.group(1)), parametric.group(2), \
                int(parametric.group(3))
            name = f"{base}_{field.split('(')[0]}"
            shift, field_mask = get(name + "_SHIFT"), get(name + "_MASK")
            if shift is None or field_mask is None:
                errors.append(f"{what}: header has no {PREFIX}{name}_SHIFT and _MASK")
                continue
            for index in INDEX_RANGES[letter]:
                if shift(index) != step * index or \
                        field_mask(index) != mask(step * index + extra, step * index):
                    errors.append(f"{what}: header field wrong at {letter} = {index}")
            continue
        span = bit_range(bits)
        if span is None:
            continue
        high, low = span
        if (high, low) == (31, 0):
            continue
        name = base if "[" in field or field == "none" else f"{base}_{field}"
        if high == low:
            expect(name, 1 << low, what)
            continue
        expect(name + "_MASK", mask(high, low), what)
        if low != 0 or PREFIX + name + "_SHIFT" in values:
            expect(name + "_SHIFT", low, what)

    # error codes
    for code, name in spec["codes"]:
        expect("ERR_" + name, code, f"error code {name}")

    # unit numbers
    for unit, source in spec["units"]:
        macro_name = next((macro for words, macro in UNIT_SOURCES.items() if words in source), None)
        if macro_name is None:
            errors.append(f"unit source {source!r} not understood")
            continue
        span = re.fullmatch(r"(\d+)(?: to (\d+))?", unit)
        if not span:
            errors.append(f"unit {unit!r} not understood")
            continue
        first = int(span.group(1))
        last = int(span.group(2)) if span.group(2) else first
        macro = get(macro_name)
        if macro is None:
            errors.append(f"unit {source}: header has no {PREFIX}{macro_name}")
        elif callable(macro):
            got = [macro(index) for index in range(last - first + 1)]
            if got != list(range(first, last + 1)):
                errors.append(f"unit {source}: header gives {got}, specification {first} to {last}")
            size = {"UNIT_PORT": "MAX_PORTS", "UNIT_BANK": "MAX_BANKS"}[macro_name]
            expect(size, last - first + 1, f"unit {source}")
        elif macro != first or last != first:
            errors.append(f"unit {source}: header {macro}, specification {unit}")

    # interrupt bits
    for bit, name in spec["irq"]:
        expect("IRQ_" + name, 1 << bit, f"interrupt bit {name}")

    unused = sorted(set(macros) - used)
    if unused:
        errors.append(f"header macros that no register table names: {', '.join(unused)}")
    return errors


# =============================================================================
# Tests
# =============================================================================
def test_header_matches_specification():
    errors = compare(SPEC.read_text(), HEADER.read_text())
    assert not errors, "\n".join(errors)


def test_checker_finds_wrong_field():
    header = HEADER.read_text().replace("IV_L2_RAS_INJECT_BANK_MASK     0x00007000u",
                                        "IV_L2_RAS_INJECT_BANK_MASK     0x00003000u")
    assert header != HEADER.read_text()
    errors = compare(SPEC.read_text(), header)
    assert any("RAS_INJECT_BANK_MASK" in error for error in errors)


def test_checker_finds_wrong_offset_and_access():
    header = HEADER.read_text().replace("(0x0340u + (p) * 4u)", "(0x0344u + (p) * 4u)")
    header = header.replace("0x0700u  /* W1C */", "0x0700u  /* RW */")
    assert header.count("0x0344u") == 1 and "/* RW */" in header
    errors = compare(SPEC.read_text(), header)
    assert any(error.startswith("QUOTA(p)(0,)") for error in errors)
    assert any(error.startswith("IRQ_STATUS: header access") for error in errors)


def test_checker_finds_missing_and_extra_macros():
    header = HEADER.read_text().replace("#define IV_L2_ERR_CORRUPT_CHAIN", "#define IV_L2_ERR_CHAIN")
    errors = compare(SPEC.read_text(), header)
    assert any("no IV_L2_ERR_CORRUPT_CHAIN" in error for error in errors)
    assert any("IV_L2_ERR_CHAIN" in error and "no register table" in error for error in errors)


def test_checker_refuses_unparsed_header_line():
    header = HEADER.read_text().replace("#endif", "enum iv_l2_unit { IV_L2_UNIT_NONE };\n#endif")
    with pytest.raises(ParseError):
        compare(SPEC.read_text(), header)


def test_checker_refuses_unparsed_spec_row():
    spec = SPEC.read_text().replace("     - 14:12\n     - ``BANK``", "     - 14 to 12\n     - ``BANK``")
    assert spec != SPEC.read_text()
    with pytest.raises(ParseError):
        compare(spec, HEADER.read_text())
