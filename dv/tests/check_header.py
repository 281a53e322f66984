#!/usr/bin/env python3
"""Check sw/nbf_regs.h against the register map and line flags of the interface specification."""

import argparse
import ast
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


class SpecError(Exception):
    pass


def parse_list_tables(text):
    """Return [(title, rows)] for every list-table, each row a list of cell strings."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        base = len(match.group(1))
        title = match.group(2).strip()
        i += 1
        rows = []
        cell_indent = None
        while i < len(lines):
            line = lines[i]
            stripped = line.strip()
            indent = len(line) - len(line.lstrip())
            if stripped and indent <= base:
                break
            if stripped.startswith(":"):
                i += 1
                continue
            row_match = re.match(r"^(\s*)\* - ?(.*)$", line)
            cell_match = re.match(r"^(\s*)- ?(.*)$", line)
            if row_match:
                rows.append([row_match.group(2).strip()])
                cell_indent = len(row_match.group(1)) + 2
            elif cell_match and rows and len(cell_match.group(1)) == cell_indent:
                rows[-1].append(cell_match.group(2).strip())
            elif stripped and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + stripped).strip()
            i += 1
        tables.append((title, rows))
    return tables


def titled_table(tables, title):
    found = [rows for name, rows in tables if name == title]
    if len(found) != 1:
        raise SpecError(f"expected one table titled '{title}', found {len(found)}")
    return found[0][1:]


def names_in(cell):
    return re.findall(r"``([^`]+)``", cell)


def parse_int(text):
    text = text.strip()
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def parse_flags(rows):
    flags = {}
    for row in rows:
        if len(row) != 3:
            raise SpecError(f"line flags row has {len(row)} cells: {row}")
        bit = parse_int(row[0])
        names = names_in(row[1])
        if bit is None or len(names) != 1:
            raise SpecError(f"unparsable line flags row: {row}")
        flags[names[0]] = bit
    return flags


def parse_register_map(rows, flags):
    """Return (registers, coef, fields): registers {name: (offset, reset or None)}."""
    registers = {}
    fields = []
    coef = None
    flag_names = [name for name, _ in sorted(flags.items(), key=lambda item: item[1])]
    for row in rows:
        if len(row) != 5:
            raise SpecError(f"register map row has {len(row)} cells: {row}")
        offset_cell, name_cell, _access, reset_cell, fields_cell = row
        span = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\s*-\s*(0x[0-9A-Fa-f]+))?", offset_cell)
        if not span:
            raise SpecError(f"unparsable offset '{offset_cell}' in row {row}")
        start = int(span.group(1), 16)
        end = int(span.group(2), 16) if span.group(2) else None
        names = names_in(name_cell)

        if end is None:
            if len(names) != 1 or not re.fullmatch(r"[A-Z0-9_]+", names[0]):
                raise SpecError(f"unparsable register name in row {row}")
            reset = parse_int(reset_cell)
            if reset is None:
                raise SpecError(f"unparsable reset '{reset_cell}' for {names[0]}")
            registers[names[0]] = (start, reset)
            for item in fields_cell.split(";"):
                field = re.match(r"\s*(\d+)(?::(\d+))?\s+``([A-Z0-9_]+)``", item)
                if field:
                    high = int(field.group(1))
                    low = int(field.group(2)) if field.group(2) else high
                    fields.append((names[0], field.group(3), low, high))
            continue

        count = (end - start) // 4 + 1
        if (end - start) % 4 != 0:
            raise SpecError(f"range {offset_cell} is not word aligned")
        coef_match = [re.fullmatch(r"([A-Z0-9_]+)\[(\d+)\]", name) for name in names]
        if len(names) == 1 and coef_match[0]:
            if int(coef_match[0].group(2)) != count:
                raise SpecError(f"{names[0]} does not fill {offset_cell}")
            coef = (coef_match[0].group(1), start, count)
            continue
        if names and all(re.fullmatch(r"[A-Z0-9_]+_LO/HI", name) for name in names):
            expanded = []
            for name in names:
                stem = name[: -len("_LO/HI")]
                expanded += [stem + "_LO", stem + "_HI"]
        elif name_cell.strip() == "counters":
            listed = names_in(fields_cell)
            if len(listed) < 2 or "one per flag" not in fields_cell:
                raise SpecError(f"unparsable counter row {row}")
            expanded = listed[:2] + ["CNT_" + name for name in flag_names]
            for name in listed[2:]:
                if name not in expanded:
                    raise SpecError(f"counter {name} named in the text is not a flag counter")
            for name, where in re.findall(r"``(CNT_[A-Z0-9_]+)`` at (0x[0-9A-Fa-f]+)", fields_cell):
                if start + 4 * expanded.index(name) != int(where, 16):
                    raise SpecError(f"{name} is said to be at {where}, which the order contradicts")
        else:
            raise SpecError(f"unparsable register range row {row}")
        if len(expanded) != count:
            raise SpecError(f"range {offset_cell} holds {count} registers, row names {len(expanded)}")
        reset = parse_int(reset_cell)
        if reset is None:
            raise SpecError(f"unparsable reset '{reset_cell}' in row {row}")
        for index, name in enumerate(expanded):
            registers[name] = (start + 4 * index, reset)
    return registers, coef, fields


def parse_tuser(rows):
    for row in rows:
        if row and row[0] == "``m_axis_tuser_o``":
            bits = re.findall(r"bit (\d+) ``([A-Z0-9_]+)``", row[-1])
            if not bits:
                raise SpecError(f"unparsable TUSER row {row}")
            return {name: int(bit) for bit, name in bits}
    raise SpecError("no m_axis_tuser_o row in the output stream table")


def evaluate(expression, defines, depth=0):
    """Evaluate a C integer expression made of literals, macros and simple operators."""
    if depth > 20:
        raise ValueError("macro nesting too deep")
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)(?:[uU]?[lL]{0,2}|[lL]{1,2}[uU]?)\b", r"\1", expression)
    tree = ast.parse(text.strip(), mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id not in defines:
                raise ValueError(f"unknown name {node.id}")
            return evaluate(defines[node.id], defines, depth + 1)
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, (ast.Invert, ast.USub)):
            value = walk(node.operand)
            return ~value if isinstance(node.op, ast.Invert) else -value
        if isinstance(node, ast.BinOp):
            operators = {
                ast.LShift: lambda a, b: a << b,
                ast.RShift: lambda a, b: a >> b,
                ast.BitOr: lambda a, b: a | b,
                ast.BitAnd: lambda a, b: a & b,
                ast.Add: lambda a, b: a + b,
                ast.Sub: lambda a, b: a - b,
                ast.Mult: lambda a, b: a * b,
            }
            for kind, function in operators.items():
                if isinstance(node.op, kind):
                    return function(walk(node.left), walk(node.right))
        raise ValueError(f"unsupported expression '{expression}'")

    return walk(tree)


def parse_header(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = text.replace("\\\n", " ")
    defines = {}
    for match in re.finditer(r"^[ \t]*#[ \t]*define[ \t]+(NBF_\w+)(\(?)[ \t]*(.*)$", text, flags=re.M):
        name, function_like, body = match.groups()
        if function_like:
            continue
        if body.strip():
            defines[name] = body.strip()
    return defines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", type=Path, default=REPO / "doc" / "interface.rst")
    parser.add_argument("--header", type=Path, default=REPO / "sw" / "nbf_regs.h")
    args = parser.parse_args()

    problems = []
    try:
        tables = parse_list_tables(args.spec.read_text())
        flags = parse_flags(titled_table(tables, "Line flags"))
        registers, coef, fields = parse_register_map(titled_table(tables, "Register map"), flags)
        tuser = parse_tuser([row for _, rows in tables for row in rows[1:]])
    except (OSError, SpecError) as error:
        print(f"check_header: cannot read the specification: {error}")
        return 1

    try:
        defines = parse_header(args.header.read_text())
    except OSError as error:
        print(f"check_header: cannot read the header: {error}")
        return 1

    def expect(name, value):
        if name not in defines:
            problems.append(f"{name} missing (expected {value:#x})")
            return
        try:
            actual = evaluate(defines[name], defines)
        except (ValueError, SyntaxError) as error:
            problems.append(f"{name} cannot be evaluated: {error}")
            return
        if actual != value:
            problems.append(f"{name} is {actual:#x}, the specification gives {value:#x}")

    for name, (offset, reset) in registers.items():
        expect(f"NBF_REG_{name}", offset)
        if reset != 0 or f"NBF_{name}_RESET" in defines:
            expect(f"NBF_{name}_RESET", reset)
    if coef is None:
        problems.append("the register map has no coefficient array row")
    else:
        expect(f"NBF_REG_{coef[0]}_BASE", coef[1])
        expect(f"NBF_{coef[0]}_COUNT", coef[2])
    for register, field, low, high in fields:
        expect(f"NBF_{register}_{field}_SHIFT", low)
        expect(f"NBF_{register}_{field}_MASK", ((1 << (high - low + 1)) - 1) << low)
    for name, bit in flags.items():
        expect(f"NBF_FLAG_{name}_BIT", bit)
    for name, bit in tuser.items():
        expect(f"NBF_TUSER_{name}_BIT", bit)

    known = {f"NBF_REG_{name}" for name in registers}
    if coef is not None:
        known.add(f"NBF_REG_{coef[0]}_BASE")
    for name in defines:
        if name.startswith("NBF_REG_") and name not in known:
            problems.append(f"{name} is not a register of the specification")

    if problems:
        for problem in problems:
            print(f"check_header: {problem}")
        print(f"check_header: FAILED with {len(problems)} problem(s)")
        return 1
    print(f"check_header: OK ({len(registers)} registers, {len(fields)} fields, "
          f"{len(flags)} line flags, {len(tuser)} TUSER bits)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
