#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

PREFIX = "TUL_"
GUARD = "TUL_REGS_H"
TABLE_COLUMNS = ("offset", "name", "access")
ACCESS = {"RO", "RW", "RW1C"}

# Function-like helpers of the header, compared as text with blanks removed
HELPERS = {
    "TUL_CLASS_REG(c,offset)": "(TUL_CLASS_BASE+TUL_CLASS_STRIDE*(c)+(offset))",
    "TUL_LIST_REG(offset,i)": "((offset)+TUL_LIST_STRIDE*(i))",
}


class CheckError(Exception):
    pass


# SPECIFICATION

def read_list_tables(lines, start, end):
    """Returns (line number, header cells, rows) for each list-table between start and end."""
    tables = []
    number = start
    while number < end:
        if lines[number].strip() != ".. list-table::":
            number += 1
            continue
        table_line = number + 1
        number += 1
        while number < end and (lines[number].strip().startswith(":") or not lines[number].strip()):
            number += 1
        rows = []
        row_indent = None
        while number < end:
            line = lines[number]
            if not line.strip():
                number += 1
                if number < end and lines[number].strip() and row_indent is not None \
                        and len(lines[number]) - len(lines[number].lstrip()) < row_indent:
                    break
                continue
            indent = len(line) - len(line.lstrip())
            text = line.strip()
            if row_indent is None:
                if not text.startswith("* - "):
                    raise CheckError(f"line {number + 1}: expected a table row, found: {text}")
                row_indent = indent
            if indent < row_indent:
                break
            if indent == row_indent and (text.startswith("* - ") or text == "* -"):
                rows.append([(number + 1, text[3:].strip())])
            elif indent == row_indent + 2 and (text.startswith("- ") or text == "-"):
                rows[-1].append((number + 1, text[1:].strip()))
            elif indent > row_indent + 2 and rows:
                line_number, cell = rows[-1][-1]
                rows[-1][-1] = (line_number, (cell + " " + text).strip())
            else:
                raise CheckError(f"line {number + 1}: cannot place this line in the table: {text}")
            number += 1
        if not rows:
            raise CheckError(f"line {table_line}: empty list-table")
        header = [cell.lower() for _, cell in rows[0]]
        tables.append((table_line, header, rows[1:]))
    return tables


def parse_number(text):
    text = text.replace("_", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"[0-9]+", text):
        return int(text)
    return None


FIELD_ITEM = re.compile(r"^\[(\d+)(?::(\d+))?\]\s*(.*)$")


def parse_fields(register, text, line):
    """Returns [(name, hi, lo)] for the bit fields named in a fields cell."""
    items = [item.strip() for item in re.split(r",\s*(?=\[)", text)]
    fields = []
    for item in items:
        match = FIELD_ITEM.match(item)
        if not match:
            if item.startswith("["):
                raise CheckError(f"line {line}: cannot read a field of {register}: {item}")
            continue
        hi = int(match.group(1))
        lo = int(match.group(2)) if match.group(2) is not None else hi
        if hi < lo:
            raise CheckError(f"line {line}: bad bit range in {register}: {item}")
        # Bits of a wider value held across two registers, such as [63:32], are no field
        if hi > 31:
            continue
        rest = match.group(3)
        named = re.match(r"^``([A-Z][A-Z0-9_]*)``", rest)
        if named:
            name = named.group(1)
        else:
            words = re.match(r"^([a-z][a-z ]*[a-z])\b", rest.split(",")[0].strip())
            name = words.group(1).upper().replace(" ", "_") if words else None
        fields.append([name, hi, lo, bool(named)])
    unnamed = [field for field in fields if not field[3]]
    if len(unnamed) == 1 and len(fields) == 1:
        unnamed[0][0] = None
    elif any(field[0] is None for field in unnamed):
        raise CheckError(f"line {line}: cannot name the fields of {register}: {text}")
    return [(name, hi, lo) for name, hi, lo, _ in fields]


def parse_reset(register, text, fields, line):
    text = text.strip()
    if not text:
        return None
    value = parse_number(text)
    if value is not None:
        return value
    pairs = re.findall(r"``([A-Z][A-Z0-9_]*)``\s+(\S+)", text)
    if pairs and re.fullmatch(r"(\s*``[A-Z][A-Z0-9_]*``\s+\S+\s*,?)+", text):
        value = 0
        by_name = {name: lo for name, _, lo in fields}
        for name, number in pairs:
            if name not in by_name or parse_number(number) is None:
                raise CheckError(f"line {line}: cannot read the reset of {register}: {text}")
            value |= parse_number(number) << by_name[name]
        return value
    raise CheckError(f"line {line}: cannot read the reset of {register}: {text}")


def expected_defines(spec_path):
    lines = Path(spec_path).read_text().splitlines()
    try:
        start = next(i for i, line in enumerate(lines)
                     if line.strip() == "Registers" and i + 1 < len(lines)
                     and set(lines[i + 1].strip()) == {"-"})
    except StopIteration:
        raise CheckError("no Registers section in the specification")
    end = next((i for i in range(start + 2, len(lines))
                if i + 1 < len(lines) and lines[i].strip() and set(lines[i + 1].strip()) == {"-"}
                and len(lines[i + 1].strip()) >= len(lines[i].strip())), len(lines))
    section = "\n".join(lines[start:end])

    expected = {}
    layout = re.search(r"at (0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) x c\b", section)
    entries = re.search(r"index i runs from 0 to (\d+)", section)
    if not layout or not entries:
        raise CheckError("the class block layout or the list index range is missing")
    expected["TUL_CLASS_BASE"] = int(layout.group(1), 16)
    expected["TUL_CLASS_STRIDE"] = int(layout.group(2), 16)
    expected["TUL_LIST_ENTRIES"] = int(entries.group(1)) + 1

    tables = [table for table in read_list_tables(lines, start, end)
              if tuple(table[1][:3]) == TABLE_COLUMNS]
    if len(tables) < 4:
        raise CheckError(f"expected 4 register tables, found {len(tables)}")

    list_stride = set()
    registers = 0
    for table_line, header, rows in tables:
        has_reset = "reset" in header
        fields_column = header.index("fields")
        for row in rows:
            if len(row) != len(header):
                raise CheckError(f"line {row[0][0]}: {len(row)} cells, expected {len(header)}")
            line = row[0][0]
            offset_text = row[0][1]
            name_match = re.fullmatch(r"``([A-Z][A-Z0-9_]*)``", row[1][1])
            if not name_match:
                raise CheckError(f"line {line}: cannot read the register name: {row[1][1]}")
            name = name_match.group(1)
            if row[2][1] not in ACCESS:
                raise CheckError(f"line {line}: unknown access {row[2][1]} for {name}")
            window = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+) x i", offset_text)
            relative = re.fullmatch(r"\+(0x[0-9A-Fa-f]+)", offset_text)
            plain = re.fullmatch(r"0x[0-9A-Fa-f]+", offset_text)
            if window:
                offset = int(window.group(1), 16)
                list_stride.add(int(window.group(2)))
            elif relative:
                offset = int(relative.group(1), 16)
            elif plain:
                offset = int(offset_text, 16)
            else:
                raise CheckError(f"line {line}: cannot read the offset of {name}: {offset_text}")
            if offset % 4:
                raise CheckError(f"line {line}: {name} is not word aligned")
            fields = parse_fields(name, row[fields_column][1], line)
            defines = {f"{PREFIX}{name}_OFFSET": offset}
            for field, hi, lo in fields:
                stem = f"{PREFIX}{name}" + (f"_{field}" if field else "")
                defines[f"{stem}_SHIFT"] = lo
                defines[f"{stem}_MASK"] = ((1 << (hi - lo + 1)) - 1) << lo
            if has_reset:
                reset = parse_reset(name, row[header.index("reset")][1], fields, line)
                if reset is not None:
                    defines[f"{PREFIX}{name}_RESET"] = reset
            for key, value in defines.items():
                if key in expected:
                    raise CheckError(f"line {line}: {key} defined twice by the tables")
                expected[key] = value
            registers += 1
    if len(list_stride) != 1:
        raise CheckError(f"the list windows disagree on their stride: {sorted(list_stride)}")
    expected["TUL_LIST_STRIDE"] = list_stride.pop()
    return expected, registers


# HEADER

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    return re.sub(r"//.*", "", text)


def header_defines(header_path):
    text = strip_comments(Path(header_path).read_text())
    defines = {}
    helpers = {}
    guard = []
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        if line in (f"#ifndef {GUARD}", f"#define {GUARD}", "#endif") or \
                re.fullmatch(r"#endif\s*", line):
            guard.append(line)
            continue
        function = re.fullmatch(r"#define\s+(TUL_\w+\([\w\s,]*\))\s+(.+)", line)
        if function:
            helpers[re.sub(r"\s", "", function.group(1))] = re.sub(r"\s", "", function.group(2))
            continue
        match = re.fullmatch(r"#define\s+(TUL_[A-Z0-9_]+)\s+\(?\s*(0x[0-9A-Fa-f]+|[0-9]+)[uU]?\s*\)?",
                             line)
        if not match:
            raise CheckError(f"{header_path}:{number}: cannot read: {line}")
        if match.group(1) in defines:
            raise CheckError(f"{header_path}:{number}: {match.group(1)} defined twice")
        defines[match.group(1)] = int(match.group(2), 0)
    if guard.count(f"#ifndef {GUARD}") != 1 or guard.count(f"#define {GUARD}") != 1:
        raise CheckError(f"{header_path}: include guard {GUARD} missing")
    return defines, helpers


def compile_header(header_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if not compiler:
        raise CheckError("no C compiler to check the header with")
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "use.c"
        source.write_text(f'#include "{Path(header_path).resolve()}"\n'
                          f'#include "{Path(header_path).resolve()}"\n'
                          "unsigned int use(unsigned int c, unsigned int i) {\n"
                          "  return TUL_CLASS_REG(c, TUL_IDLE_SLOPE_OFFSET)\n"
                          "      + TUL_LIST_REG(TUL_ADMIN_ENTRY_CTRL_OFFSET, i);\n}\n")
        result = subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-pedantic",
                                 "-fsyntax-only", str(source)], capture_output=True, text=True)
        if result.returncode != 0:
            raise CheckError("the header does not compile:\n" + result.stderr)


# REGISTER FILE RTL

RTL_WORD = re.compile(r"localparam\s+logic\s*\[(\d+):0\]\s+(Word|Class)(\w+)\s*=\s*\d+'h([0-9A-Fa-f]+)\s*;")


def rtl_offsets(rtl_path):
    """Returns {(block, squashed name): byte offset} for the address words the RTL decodes."""
    offsets = {}
    for match in RTL_WORD.finditer(strip_comments(Path(rtl_path).read_text())):
        block = "global" if match.group(2) == "Word" else "class"
        name = match.group(3).upper()
        offsets[(block, name)] = int(match.group(4), 16) * 4
    if not any(block == "global" for block, _ in offsets) or \
            not any(block == "class" for block, _ in offsets):
        raise CheckError(f"{rtl_path}: no Word or Class address constants found")
    return offsets


def compare_rtl(offsets, found):
    """Each address word of the RTL must be a header register at the same offset."""
    squashed = {}
    for name, value in found.items():
        if name.endswith("_OFFSET"):
            squashed[name[len(PREFIX):-len("_OFFSET")].replace("_", "")] = value
    problems = []
    for (block, name), offset in sorted(offsets.items()):
        candidates = [name] + ([f"CLASS{name}"] if block == "class" else [])
        value = next((squashed[key] for key in candidates if key in squashed), None)
        if value is None:
            problems.append(f"RTL {block} word {name} has no register in the header")
        elif block == "class" and value >= found.get("TUL_CLASS_STRIDE", 0):
            problems.append(f"RTL class word {name} matches a global register")
        elif value != offset:
            problems.append(f"RTL {block} word {name} at {offset:#x}, header {value:#x}")
    return problems


def main():
    parser = argparse.ArgumentParser(
        description="Compare the C register header with the register tables of the specification "
                    "and with the address words that the register file decodes.")
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--header", default="sw/tul_regs.h")
    parser.add_argument("--rtl", default="rtl/tul_regfile_pkg.sv")
    args = parser.parse_args()

    try:
        for path in (args.spec, args.header, args.rtl):
            if not Path(path).is_file():
                raise CheckError(f"{path} is missing")
        expected, registers = expected_defines(args.spec)
        found, helpers = header_defines(args.header)
        compile_header(args.header)
        offsets = rtl_offsets(args.rtl)
    except CheckError as error:
        print(f"check_regs_header: ERROR {error}")
        return 1

    problems = []
    for name in sorted(expected.keys() - found.keys()):
        problems.append(f"missing in the header: {name} = {expected[name]:#x}")
    for name in sorted(found.keys() - expected.keys()):
        problems.append(f"not in the specification: {name} = {found[name]:#x}")
    for name in sorted(expected.keys() & found.keys()):
        if expected[name] != found[name]:
            problems.append(f"{name}: header {found[name]:#x}, specification {expected[name]:#x}")
    for name, body in HELPERS.items():
        if helpers.get(name) != body:
            problems.append(f"helper {name} missing or different")
    for name in helpers.keys() - HELPERS.keys():
        problems.append(f"unknown helper {name}")
    problems += compare_rtl(offsets, found)

    for problem in problems:
        print(f"check_regs_header: ERROR {problem}")
    if problems:
        return 1
    print(f"check_regs_header: {registers} registers and {len(expected)} defines match, "
          f"and the {len(offsets)} address words of {args.rtl}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
