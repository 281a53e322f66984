#!/usr/bin/env python3
"""Check sw/nbf_tx_regs.h and the register constants of rtl/nbf_tx_pkg.sv against the
register map, event flags and interrupt events of the transmit interface specification."""

import argparse
import re
import sys
from pathlib import Path

from check_header import SpecError, evaluate, names_in, parse_header, parse_int
from check_header import parse_list_tables, titled_table

REPO = Path(__file__).resolve().parents[2]
PREFIX = "NBF_TX_"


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
        match = re.match(r"\s*(?:write 1 to bit\s+)?(\d+)(?::(\d+))?(?=[\s,.]|$)\s*(?:``([A-Z0-9_]+)``)?",
                         item)
        if not match:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        if low > high or high > 31:
            raise SpecError(f"bad bit range in '{item.strip()}'")
        fields[(low, high)] = match.group(3)
    return fields


def parse_register_map(rows):
    """Return (registers, counters, fields): registers {name: (offset, reset)}."""
    registers = {}
    counters = []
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
        if span.group(2) is None:
            names = names_in(name_cell)
            if len(names) != 1 or not re.fullmatch(r"[A-Z0-9_]+", names[0]):
                raise SpecError(f"unparsable register name in row {row}")
            registers[names[0]] = (start, reset)
            fields[names[0]] = parse_fields(fields_cell)
            continue
        end = int(span.group(2), 16)
        listed = names_in(fields_cell)
        if name_cell.strip() != "counters" or "4 bytes apart" not in fields_cell:
            raise SpecError(f"unparsable register range row {row}")
        if (end - start) % 4 != 0 or (end - start) // 4 + 1 != len(listed):
            raise SpecError(f"range {offset_cell} does not hold the {len(listed)} counters named")
        for index, name in enumerate(listed):
            registers[name] = (start + 4 * index, reset)
            counters.append(name)
    return registers, counters, fields


def parse_package(text):
    """Return the register constants of nbf_tx_pkg."""
    text = re.sub(r"//[^\n]*", "", text)
    package = {
        "offsets": {name: int(value.replace("_", ""), 16) for name, value in re.findall(
            r"localparam\s+logic\s*\[11:0\]\s*TxReg(\w+)\s*=\s*12'h([0-9A-Fa-f_]+)\s*;", text)},
        "values": {name: int(value.replace("_", ""), 16) for name, value in re.findall(
            r"localparam\s+logic\s*\[31:0\]\s*Tx(\w+)Value\s*=\s*32'h([0-9A-Fa-f_]+)\s*;", text)},
        "ints": {name: int(value) for name, value in re.findall(
            r"localparam\s+int\s+unsigned\s+Tx(\w+)\s*=\s*(\d+)\s*;", text)},
    }

    def enum(type_name):
        match = re.search(r"typedef\s+enum\s+logic\s*\[\d+:0\]\s*\{([^{}]*)\}\s*" + type_name + r"\s*;",
                          text, flags=re.S)
        if not match:
            raise SpecError(f"no enum {type_name} in the package")
        return {name: int(value) for name, value in
                re.findall(r"(\w+)\s*=\s*\d+'d(\d+)", match.group(1))}

    def members(type_name):
        match = re.search(r"typedef\s+struct\s+packed\s*\{([^{}]*)\}\s*" + type_name + r"\s*;",
                          text, flags=re.S)
        if not match:
            raise SpecError(f"no struct {type_name} in the package")
        names = re.findall(r"logic\s+(\w+)\s*;", match.group(1))
        if len(names) != match.group(1).count(";"):
            raise SpecError(f"{type_name} has members wider than one bit")
        return {name: len(names) - 1 - index for index, name in enumerate(names)}

    package["counters"] = enum("tx_counter_e")
    package["irqs"] = enum("tx_irq_e")
    package["flags"] = members("tx_flags_t")
    package["status"] = members("tx_status_t")
    return package


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def check_package(package, registers, counters, fields, flags, irqs, log_depth):
    problems = []
    offsets = dict(package["offsets"])
    counter_base = offsets.pop("CntBase", None)
    if counters and counter_base != registers[counters[0]][0]:
        problems.append(f"package TxRegCntBase is {counter_base}, the specification puts "
                        f"{counters[0]} at {registers[counters[0]][0]:#x}")
    for name, (offset, reset) in registers.items():
        if name in counters:
            continue
        key = name.replace("_", "").lower()
        found = [pkg for pkg in offsets if pkg.lower() == key]
        if not found:
            found = [pkg for pkg in offsets if key.startswith(pkg.lower())]
        if len(found) != 1:
            problems.append(f"package has no single TxReg constant for {name}")
            continue
        if offsets.pop(found[0]) != offset:
            problems.append(f"package TxReg{found[0]} differs from {name} at {offset:#x}")
        if name in ("ID", "VERSION"):
            value = package["values"].get(camel(name))
            if value != reset:
                problems.append(f"package Tx{camel(name)}Value is {value}, reset is {reset:#x}")
    for leftover in offsets:
        problems.append(f"package TxReg{leftover} is not a register of the specification")

    expected_counters = {camel(name[len("CNT_"):]): index for index, name in enumerate(counters)}
    expected_counters = {f"Cnt{name}": index for name, index in expected_counters.items()}
    if package["counters"] != expected_counters:
        problems.append(f"package tx_counter_e {package['counters']} differs from {expected_counters}")
    expected_irqs = {f"Irq{camel(name)}": bit for name, bit in irqs.items()}
    if package["irqs"] != expected_irqs:
        problems.append(f"package tx_irq_e {package['irqs']} differs from {expected_irqs}")
    expected_flags = {name.lower(): bit for name, bit in flags.items()}
    if package["flags"] != expected_flags:
        problems.append(f"package tx_flags_t {package['flags']} differs from {expected_flags}")
    expected_status = {name.lower(): low for (low, _high), name in fields["STATUS"].items()}
    if package["status"] != expected_status:
        problems.append(f"package tx_status_t {package['status']} differs from {expected_status}")
    for (low, _high), name in fields["CTRL"].items():
        if package["ints"].get(f"Ctrl{camel(name)}") != low:
            problems.append(f"package TxCtrl{camel(name)} differs from CTRL bit {low}")
    for key, value in (("NumCounters", len(counters)), ("NumIrqs", len(irqs)),
                       ("LogDepth", log_depth)):
        if package["ints"].get(key) != value:
            problems.append(f"package Tx{key} is {package['ints'].get(key)}, expected {value}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", type=Path, default=REPO / "doc" / "tx_interface.rst")
    parser.add_argument("--header", type=Path, default=REPO / "sw" / "nbf_tx_regs.h")
    parser.add_argument("--package", type=Path, default=REPO / "rtl" / "nbf_tx_pkg.sv")
    args = parser.parse_args()

    try:
        spec = args.spec.read_text()
        tables = parse_list_tables(spec)
        flags = parse_bits(titled_table(tables, "Event flags"), "event flags")
        irqs = parse_bits(titled_table(tables, "Interrupt events"), "interrupt events")
        registers, counters, fields = parse_register_map(titled_table(tables, "Register map"))
        depth = re.search(r"The log holds\s+(\d+)\s+entries", spec)
        if not depth:
            raise SpecError("no error log depth")
        log_depth = int(depth.group(1))
        if not counters or "STATUS" not in fields or "CTRL" not in fields:
            raise SpecError("the register map lacks the counters, CTRL or STATUS")
    except (OSError, SpecError) as error:
        print(f"check_tx_header: cannot read the specification: {error}")
        return 1

    try:
        defines = parse_header(args.header.read_text())
        problems = check_package(parse_package(args.package.read_text()), registers, counters,
                                 fields, flags, irqs, log_depth)
    except (OSError, SpecError) as error:
        print(f"check_tx_header: cannot read the header or the package: {error}")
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
    for name, (offset, reset) in registers.items():
        expect(f"{PREFIX}REG_{name}", offset)
        if reset != 0 or f"{PREFIX}{name}_RESET" in defines:
            expect(f"{PREFIX}{name}_RESET", reset)
    expect(f"{PREFIX}CNT_COUNT", len(counters))
    expect(f"{PREFIX}ERRLOG_DEPTH", log_depth)
    known = {f"{PREFIX}REG_{name}" for name in registers}
    for name in defines:
        if name.startswith(f"{PREFIX}REG_") and name not in known:
            problems.append(f"{name} is not a register of the specification")

    # Flags and interrupts
    for group, bits in (("FLAG", flags), ("IRQ", irqs)):
        for name, bit in bits.items():
            expect(f"{PREFIX}{group}_{name}_BIT", bit)
            if f"{PREFIX}{group}_{name}" in defines:
                expect(f"{PREFIX}{group}_{name}", 1 << bit)
    expect(f"{PREFIX}FLAG_COUNT", len(flags))
    expect(f"{PREFIX}IRQ_ALL_MASK", (1 << len(irqs)) - 1)

    # Fields: every header mask of a register is a range of the specification,
    # named alike where the specification names it, and every range has a mask
    header_fields = {name: {} for name in registers}
    by_length = sorted(registers, key=len, reverse=True)
    for define in defines:
        if not (define.startswith(PREFIX) and define.endswith("_MASK")):
            continue
        rest = define[len(PREFIX):-len("_MASK")]
        owner = next((name for name in by_length if rest.startswith(name + "_")), None)
        if owner is None:
            if define != f"{PREFIX}IRQ_ALL_MASK":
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
            elif ranges[span] is not None and ranges[span] != field:
                problems.append(f"{PREFIX}{name}_{field}_MASK should be named {ranges[span]}")
        for span, field in ranges.items():
            if span not in header_fields[name]:
                label = field or f"bits {span[1]}:{span[0]}"
                problems.append(f"{name} field {label} has no mask in the header")

    if problems:
        for problem in problems:
            print(f"check_tx_header: {problem}")
        print(f"check_tx_header: FAILED with {len(problems)} problem(s)")
        return 1
    field_count = sum(len(ranges) for ranges in fields.values())
    print(f"check_tx_header: OK ({len(registers)} registers, {field_count} fields, "
          f"{len(flags)} event flags, {len(irqs)} interrupts, package constants)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
