#!/usr/bin/env python3
"""Check sw/nbf_flow_regs.h and the register constants of rtl/nbf_flow_pkg.sv against the
register map, stream formats, block flags and interrupt events of the I/Q and color-flow
processor interface specification."""

import argparse
import re
import sys
from pathlib import Path

from check_header import SpecError, evaluate, names_in, parse_header, parse_int
from check_header import parse_list_tables, parse_tuser, titled_table

REPO = Path(__file__).resolve().parents[2]
PREFIX = "NBF_FLOW_"


def parse_bits(rows, what):
    """Return {name: bit} from a table of bit, name and description rows."""
    bits = {}
    for row in rows:
        if len(row) != 3:
            raise SpecError(f"{what} row has {len(row)} cells: {row}")
        bit = parse_int(row[0])
        names = names_in(row[1])
        if bit is None or len(names) != 1:
            raise SpecError(f"unparsable {what} row: {row}")
        bits[names[0]] = bit
    return bits


def parse_fields(cell):
    """Return {(low, high): name or None} for the bit ranges that open the items of a cell."""
    fields = {}
    for item in cell.split(";"):
        match = re.match(r"\s*(?:write 1 to bit\s+)?(\d+)(?::(\d+))?(?=[\s,.]|$)\s*"
                         r"(?:``([A-Za-z0-9_]+)``)?", item)
        if not match:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        if low > high or high > 63:
            raise SpecError(f"bad bit range in '{item.strip()}'")
        fields[(low, high)] = match.group(3)
    return fields


def field_name(name):
    """The header name a specification field must have, or None when any name will do.

    A one-letter name (``D``, ``W``) is the symbol of a formula, not a field name."""
    if name is None or len(name) < 2:
        return None
    return name.upper()


def parse_register_map(rows):
    """Return (registers, counters, coef, fields): registers {name: (offset, reset, cell)}."""
    registers = {}
    counters = []
    coef = None
    fields = {}
    for row in rows:
        if len(row) != 5:
            raise SpecError(f"register map row has {len(row)} cells: {row}")
        offset_cell, name_cell, _access, reset_cell, fields_cell = row
        span = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\s*-\s*(0x[0-9A-Fa-f]+))?", offset_cell)
        if not span:
            raise SpecError(f"unparsable offset '{offset_cell}' in row {row}")
        start = int(span.group(1), 16)
        reset = parse_int(reset_cell)
        if reset is None:
            raise SpecError(f"unparsable reset '{reset_cell}' in row {row}")
        names = names_in(name_cell)
        if span.group(2) is None:
            if len(names) != 1 or not re.fullmatch(r"[A-Z0-9_]+", names[0]):
                raise SpecError(f"unparsable register name in row {row}")
            registers[names[0]] = (start, reset, fields_cell)
            fields[names[0]] = parse_fields(fields_cell)
            continue
        end = int(span.group(2), 16)
        if (end - start) % 4 != 0:
            raise SpecError(f"range {offset_cell} is not word aligned")
        count = (end - start) // 4 + 1
        array = re.fullmatch(r"([A-Z0-9_]+)\[(\d+)\]", names[0]) if len(names) == 1 else None
        if array:
            if int(array.group(2)) != count:
                raise SpecError(f"{names[0]} does not fill {offset_cell}")
            coef = (array.group(1), start, count, reset)
            fields[array.group(1)] = parse_fields(fields_cell)
            continue
        listed = names_in(fields_cell)
        if name_cell.strip() != "counters" or "4 bytes apart" not in fields_cell:
            raise SpecError(f"unparsable register range row {row}")
        if count != len(listed):
            raise SpecError(f"range {offset_cell} does not hold the {len(listed)} counters named")
        for index, name in enumerate(listed):
            registers[name] = (start + 4 * index, reset, "")
            counters.append(name)
    return registers, counters, coef, fields


def parse_layout(rows, what):
    """Return {(low, high): name or None} from a table of bit range and field rows."""
    layout = {}
    for row in rows:
        if len(row) != 2:
            raise SpecError(f"{what} row has {len(row)} cells: {row}")
        span = parse_fields(row[0])
        if len(span) != 1:
            raise SpecError(f"unparsable bit range in {what} row {row}")
        names = names_in(row[1])
        (low, high), _ = span.popitem()
        if row[1].strip() == "0":
            continue
        layout[(low, high)] = names[0] if names else None
    return layout


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def parse_package(text):
    """Return the register constants of nbf_flow_pkg."""
    text = re.sub(r"//[^\n]*", "", text)
    package = {
        "offsets": {name: int(value.replace("_", ""), 16) for name, value in re.findall(
            r"localparam\s+logic\s*\[11:0\]\s*FlowReg(\w+)\s*=\s*12'h([0-9A-Fa-f_]+)\s*;", text)},
        "words": {name: parse_int(("0x" if base == "h" else "") + value.replace("_", ""))
                  for name, base, value in re.findall(
                      r"localparam\s+logic\s*\[31:0\]\s*Flow(\w+)\s*=\s*32'([hd])([0-9A-Fa-f_]+)\s*;",
                      text)},
        "ints": {name: int(value) for name, value in re.findall(
            r"localparam\s+int\s+unsigned\s+Flow(\w+)\s*=\s*(\d+)\s*;", text)},
    }

    def enum(type_name):
        match = re.search(r"typedef\s+enum\s+logic\s*\[\d+:0\]\s*\{([^{}]*)\}\s*" + type_name + r"\s*;",
                          text, flags=re.S)
        if not match:
            raise SpecError(f"no enum {type_name} in the package")
        return {name: int(value) for name, value in
                re.findall(r"(\w+)\s*=\s*\d+'d(\d+)", match.group(1))}

    def members(type_name):
        """Return {name: (low, high)} of a packed struct of plain logic members."""
        match = re.search(r"typedef\s+struct\s+packed\s*\{([^{}]*)\}\s*" + type_name + r"\s*;",
                          text, flags=re.S)
        if not match:
            raise SpecError(f"no struct {type_name} in the package")
        found = re.findall(r"logic\s*(?:\[(\d+):0\])?\s*(\w+)\s*;", match.group(1))
        if len(found) != match.group(1).count(";"):
            raise SpecError(f"{type_name} has members that are not plain logic")
        layout = {}
        position = 0
        for high, name in reversed(found):
            width = int(high) + 1 if high else 1
            layout[name] = (position, position + width - 1)
            position += width
        return layout

    package["counters"] = enum("flow_counter_e")
    package["irqs"] = enum("flow_irq_e")
    package["structs"] = {name: members(name) for name in ("flow_flags_t", "flow_depth_flags_t")}
    return package


def check_package(package, spec):
    registers, counters, coef = spec["registers"], spec["counters"], spec["coef"]
    problems = []
    offsets = dict(package["offsets"])
    for key, name, where in (("CntBase", counters[0], registers[counters[0]][0]),
                             ("CoefBase", coef[0], coef[1])):
        value = offsets.pop(key, None)
        if value != where:
            problems.append(f"package FlowReg{key} is {value}, the specification puts {name} "
                            f"at {where:#x}")
    words = dict(package["words"])
    for name, (offset, reset, cell) in registers.items():
        if name in counters:
            continue
        found = [pkg for pkg in offsets if pkg.lower() == name.replace("_", "").lower()]
        if len(found) != 1:
            problems.append(f"package has no single FlowReg constant for {name}")
            continue
        key = found[0]
        if offsets.pop(key) != offset:
            problems.append(f"package FlowReg{key} differs from {name} at {offset:#x}")
        if name in ("ID", "VERSION"):
            value = words.pop(f"{key}Value", None)
            if value != reset:
                problems.append(f"package Flow{key}Value is {value}, reset is {reset:#x}")
            continue
        value = words.pop(f"{key}Reset", None)
        if value is None:
            # A reset given by a parameter (BEAMS resets to NBEAM) has no package constant
            if reset != 0 and "``NBEAM``" not in cell:
                problems.append(f"package has no Flow{key}Reset for the reset {reset:#x} of {name}")
        elif value != reset:
            problems.append(f"package Flow{key}Reset is {value:#x}, {name} resets to {reset:#x}")
    for leftover in offsets:
        problems.append(f"package FlowReg{leftover} is not a register of the specification")
    for leftover in words:
        if leftover.endswith("Reset") or leftover.endswith("Value"):
            problems.append(f"package Flow{leftover} belongs to no register of the specification")

    expected = {f"Cnt{camel(name[len('CNT_'):])}": index for index, name in enumerate(counters)}
    if package["counters"] != expected:
        problems.append(f"package flow_counter_e {package['counters']} differs from {expected}")
    expected = {f"Irq{camel(name)}": bit for name, bit in spec["irqs"].items()}
    if package["irqs"] != expected:
        problems.append(f"package flow_irq_e {package['irqs']} differs from {expected}")

    # Both flag words fill bits 63:48 of their beat
    flag_base = min(spec["depth_flags"].values())
    depth_flags = {name: bit - flag_base for name, bit in spec["depth_flags"].items()}
    for struct, bits in (("flow_flags_t", spec["flags"]), ("flow_depth_flags_t", depth_flags)):
        layout = dict(package["structs"][struct])
        width = max(high for _low, high in layout.values()) + 1
        for name, bit in bits.items():
            if layout.pop(name.lower(), None) != (bit, bit):
                problems.append(f"package {struct} has no one-bit {name.lower()} at bit {bit}")
        rest = [member for member in layout if member != "reserved"]
        if rest or width != 16:
            problems.append(f"package {struct} has {width} bits and the members {rest} beside "
                            f"the flags of the specification")

    for register, prefix in (("CTRL", "Ctrl"), ("STATUS", "Status")):
        for (low, _high), name in spec["fields"][register].items():
            if name is None:
                continue
            if package["ints"].get(f"{prefix}{camel(name)}") != low:
                problems.append(f"package Flow{prefix}{camel(name)} differs from {register} bit {low}")
    for name, bit in spec["tuser"].items():
        if package["ints"].get(f"Tuser{camel(name)}") != bit:
            problems.append(f"package FlowTuser{camel(name)} differs from TUSER bit {bit}")
    for key, value in (("NumCounters", len(counters)), ("NumIrqs", len(spec["irqs"])),
                       ("LogDepth", spec["log_depth"]), ("NumCoefs", coef[2]),
                       ("ApbAddrW", spec["apb"]["paddr_i"]), ("ApbDataW", spec["apb"]["pwdata_i"])):
        if package["ints"].get(key) != value:
            problems.append(f"package Flow{key} is {package['ints'].get(key)}, expected {value}")
    return problems


def read_spec(path):
    text = path.read_text()
    tables = parse_list_tables(text)
    registers, counters, coef, fields = parse_register_map(titled_table(tables, "Register map"))
    if not counters or coef is None or "STATUS" not in fields or "CTRL" not in fields:
        raise SpecError("the register map lacks the counters, the FIR bank, CTRL or STATUS")
    depth = re.search(r"The log holds\s+(\d+)\s+entries", text)
    if not depth:
        raise SpecError("no error log depth")
    ports = [row for _, rows in tables for row in rows[1:]]
    apb = {}
    for name in ("paddr_i", "pwdata_i"):
        width = re.search(r"``" + name + r"``\s*\((\d+)\)", text)
        if not width:
            raise SpecError(f"no width of {name}")
        apb[name] = int(width.group(1))
    beat = parse_layout(titled_table(tables, "Flow data beat"), "flow data beat")
    if not any(low == high for low, high in beat):
        raise SpecError("the flow data beat has no flag bits")
    return {
        "registers": registers,
        "counters": counters,
        "coef": coef,
        "fields": fields,
        "flags": parse_bits(titled_table(tables, "Block flags"), "block flags"),
        "irqs": parse_bits(titled_table(tables, "Interrupt events"), "interrupt events"),
        "log_depth": int(depth.group(1)),
        "tuser": parse_tuser(ports),
        "apb": apb,
        "eol": parse_layout(titled_table(tables, "End-of-line beat (``tdata``)"), "end-of-line beat"),
        "beat": {span: name for span, name in beat.items() if span[0] != span[1]},
        "depth_flags": {name: low for (low, high), name in beat.items() if low == high},
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", type=Path, default=REPO / "doc" / "flow_interface.rst")
    parser.add_argument("--header", type=Path, default=REPO / "sw" / "nbf_flow_regs.h")
    parser.add_argument("--package", type=Path, default=REPO / "rtl" / "nbf_flow_pkg.sv")
    args = parser.parse_args()

    try:
        spec = read_spec(args.spec)
    except (OSError, SpecError) as error:
        print(f"check_flow_header: cannot read the specification: {error}")
        return 1
    registers, counters, coef, fields = (spec["registers"], spec["counters"], spec["coef"],
                                         spec["fields"])

    try:
        defines = parse_header(args.header.read_text())
        problems = check_package(parse_package(args.package.read_text()), spec)
    except (OSError, SpecError) as error:
        print(f"check_flow_header: cannot read the header or the package: {error}")
        return 1

    def value_of(name):
        if name not in defines:
            return None
        try:
            return evaluate(defines[name], defines)
        except (ValueError, SyntaxError) as error:
            problems.append(f"{name} cannot be evaluated: {error}")
            return None

    def expect(name, value):
        actual = value_of(name)
        if name not in defines:
            problems.append(f"{name} missing (expected {value:#x})")
        elif actual is not None and actual != value:
            problems.append(f"{name} is {actual:#x}, the specification gives {value:#x}")

    # Offsets and resets
    for name, (offset, reset, _cell) in registers.items():
        expect(f"{PREFIX}REG_{name}", offset)
        if reset != 0 or f"{PREFIX}{name}_RESET" in defines:
            expect(f"{PREFIX}{name}_RESET", reset)
    coef_name, coef_base, coef_count, _coef_reset = coef
    expect(f"{PREFIX}REG_{coef_name}_BASE", coef_base)
    expect(f"{PREFIX}{coef_name}_COUNT", coef_count)
    expect(f"{PREFIX}CNT_COUNT", len(counters))
    expect(f"{PREFIX}ERRLOG_DEPTH", spec["log_depth"])
    known = {f"{PREFIX}REG_{name}" for name in registers} | {f"{PREFIX}REG_{coef_name}_BASE"}
    for name in defines:
        if name.startswith(f"{PREFIX}REG_") and name not in known:
            problems.append(f"{name} is not a register of the specification")

    # Flags, interrupts and TUSER bits
    for group, bits in (("FLAG", spec["flags"]), ("IRQ", spec["irqs"]), ("TUSER", spec["tuser"])):
        for name, bit in bits.items():
            expect(f"{PREFIX}{group}_{name}_BIT", bit)
            if group != "TUSER" and f"{PREFIX}{group}_{name}" in defines:
                expect(f"{PREFIX}{group}_{name}", 1 << bit)
    expect(f"{PREFIX}FLAG_COUNT", len(spec["flags"]))
    expect(f"{PREFIX}IRQ_ALL_MASK", (1 << len(spec["irqs"])) - 1)

    # End-of-line beat: every field is one 16-bit half word with its own shift
    widths = {high - low + 1 for low, high in spec["eol"]}
    if len(widths) != 1:
        problems.append(f"end-of-line beat fields have widths {sorted(widths)}")
    else:
        expect(f"{PREFIX}EOL_FIELD_MASK", (1 << widths.pop()) - 1)
    shifts = {value_of(name) for name in defines
              if name.startswith(f"{PREFIX}EOL_") and name.endswith("_SHIFT")}
    if shifts != {low for low, _high in spec["eol"]}:
        problems.append(f"{PREFIX}EOL_*_SHIFT give {sorted(shifts, key=str)}, the end-of-line "
                        f"beat has fields at {sorted(low for low, _ in spec['eol'])}")

    # Flow data beat
    widths = {high - low + 1 for low, high in spec["beat"]}
    if len(widths) != 1:
        problems.append(f"flow data beat fields have widths {sorted(widths)}")
    else:
        expect(f"{PREFIX}BEAT_FIELD_MASK", (1 << widths.pop()) - 1)
    for (low, _high), name in spec["beat"].items():
        if name is None:
            problems.append(f"flow data beat field at bit {low} has no name")
        else:
            expect(f"{PREFIX}BEAT_{name.upper()}_SHIFT", low)
    flag_base = min(spec["depth_flags"].values())
    expect(f"{PREFIX}BEAT_FLAGS_SHIFT", flag_base)
    for name, bit in spec["depth_flags"].items():
        expect(f"{PREFIX}DEPTH_{name}", 1 << (bit - flag_base))

    # Register fields: every header mask of a register is a range of the
    # specification, named alike where the specification names it, and every
    # range has a mask
    header_fields = {name: {} for name in fields}
    by_length = sorted(fields, key=len, reverse=True)
    for define in defines:
        if not (define.startswith(PREFIX) and define.endswith("_MASK")):
            continue
        if define.startswith(f"{PREFIX}REG_"):
            continue
        rest = define[len(PREFIX):-len("_MASK")]
        if rest in ("IRQ_ALL", "EOL_FIELD", "BEAT_FIELD"):
            continue
        owner = next((name for name in by_length if rest.startswith(name + "_")), None)
        if owner is None:
            problems.append(f"{define} belongs to no register of the specification")
            continue
        field = rest[len(owner) + 1:]
        mask = value_of(define)
        if mask is None:
            continue
        low = (mask & -mask).bit_length() - 1
        high = mask.bit_length() - 1
        if mask <= 0 or mask != ((1 << (high + 1)) - (1 << low)):
            problems.append(f"{define} is not one contiguous field")
            continue
        expect(f"{PREFIX}{owner}_{field}_SHIFT", low)
        header_fields[owner][(low, high)] = field
    for name, ranges in fields.items():
        for span, field in header_fields[name].items():
            if span not in ranges:
                problems.append(f"{PREFIX}{name}_{field}_MASK covers bits {span[1]}:{span[0]}, "
                                f"which the specification does not give")
            elif field_name(ranges[span]) not in (None, field):
                problems.append(f"{PREFIX}{name}_{field}_MASK should be named "
                                f"{field_name(ranges[span])}")
        for span, field in ranges.items():
            if span not in header_fields[name]:
                label = field or f"bits {span[1]}:{span[0]}"
                problems.append(f"{name} field {label} has no mask in the header")

    if problems:
        for problem in problems:
            print(f"check_flow_header: {problem}")
        print(f"check_flow_header: FAILED with {len(problems)} problem(s)")
        return 1
    field_count = sum(len(ranges) for ranges in fields.values())
    print(f"check_flow_header: OK ({len(registers)} registers, {coef_count} FIR bank entries, "
          f"{field_count} fields, {len(spec['flags'])} block flags, {len(spec['irqs'])} "
          f"interrupts, stream layouts, package constants)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
