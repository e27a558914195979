#!/usr/bin/env python3
"""Compare the C register header with the register map tables of the interface document."""

import argparse
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

REGISTER_BITS = 32
ADDRESS_SPACE = 1 << 12
ACCESS_TYPES = ("RO", "RW", "WO", "RW1C", "WC")
WRITABLE = ("RW", "WO", "RW1C", "WC")
SECTION = "Registers"
TABLE_TITLE = "Register map"
COLUMNS = ("Offset", "Name", "Access", "Reset", "Fields")
PREFIX = "COO_LLC_"
NUMBER = r"0x[0-9A-Fa-f]+|[0-9]+"


class MapError(Exception):
    pass


@dataclass
class Field:
    name: str  # empty for a field the table gives only a description
    msb: int
    lsb: int
    access: str
    values: dict = field(default_factory=dict)  # meaning -> value, from "(0 fill, 1 write-back)"

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    offset: int
    name: str
    access: str
    reset: int
    fields: list
    line: int
    index: str = ""  # letter of a register repeated per index, as in "0x100 + 0x20 c" and "FL_CAP[c]"
    stride: int = 0
    count: int = 1
    same_as: str = ""  # register whose fields this one repeats

    @property
    def mask(self):
        return sum(item.mask for item in self.fields)

    def instances(self):
        """(name, offset) of every copy, FL_CAP[0] to FL_CAP[3] for an indexed register."""
        if not self.index:
            return [(self.name, self.offset)]
        return [(f"{self.name}[{number}]", self.offset + number * self.stride) for number in range(self.count)]

    def writable_fields(self):
        return [item for item in self.fields if item.access in WRITABLE]


# DOCUMENT
def section_lines(lines, title):
    """Lines of the section with the given title, up to the next heading of the same level."""
    for index in range(len(lines) - 1):
        underline = lines[index + 1]
        if lines[index].strip() == title and re.fullmatch(r"([=\-~^\"'`#*+])\1{2,}", underline.strip()):
            level = underline.strip()[0]
            end = len(lines)
            for after in range(index + 2, len(lines) - 1):
                mark = lines[after + 1].strip()
                if lines[after].strip() and re.fullmatch(re.escape(level) + r"{3,}", mark):
                    end = after
                    break
            return index + 2, lines[index + 2:end]
    raise MapError(f"no section titled {title!r}")


def list_tables(lines, first_line):
    """Yield (title, first line number, rows) for every list-table, each row a list of (line, cell)."""
    index = 0
    while index < len(lines):
        match = re.match(r"(\s*)\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        indent = len(match.group(1))
        title = match.group(2).strip()
        start = first_line + index
        index += 1
        rows = []
        cell = None
        while index < len(lines):
            text = lines[index]
            stripped = text.strip()
            depth = len(text) - len(text.lstrip())
            if stripped and depth <= indent:
                break
            if not stripped or (stripped.startswith(":") and not rows):
                index += 1
                continue
            row_match = re.match(r"\*\s+-\s*(.*)$", stripped)
            cell_match = re.match(r"-\s*(.*)$", stripped)
            if row_match:
                cell = [first_line + index, row_match.group(1)]
                rows.append([cell])
            elif cell_match and rows:
                cell = [first_line + index, cell_match.group(1)]
                rows[-1].append(cell)
            elif cell is not None:
                cell[1] = f"{cell[1]} {stripped}".strip()
            else:
                raise MapError(f"line {first_line + index}: unparsed table line {stripped!r}")
            index += 1
        yield title, start, [[(line, text) for line, text in row] for row in rows]


def number(text):
    if not re.fullmatch(r"0x[0-9A-Fa-f]+|[0-9]+", text):
        raise ValueError(text)
    return int(text, 0)


def split_top_level(text):
    """Split a fields cell at commas outside parentheses that start a new bit range."""
    parts = []
    depth = 0
    start = 0
    for index, char in enumerate(text):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == "," and depth == 0 and re.match(r",\s*\[", text[index:]):
            parts.append(text[start:index].strip())
            start = index + 1
    parts.append(text[start:].strip())
    return parts


def parse_values(text):
    """Named values of a field, from '0 fill, 1 write-back'."""
    values = {}
    for item in text.split(","):
        match = re.fullmatch(r"\s*([0-9]+|0x[0-9A-Fa-f]+)\s+([A-Za-z][\w\- ]*?)\s*", item)
        if not match:
            raise ValueError(item)
        values[match.group(2)] = int(match.group(1), 0)
    return values


def parse_fields(text, access):
    fields = []
    for part in split_top_level(text):
        match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]\s*(.*)", part)
        if not match:
            raise ValueError(f"field {part!r}")
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        rest = match.group(3)
        # A name may be followed by its values or a note in parentheses, then by a sentence after a
        # colon or a full stop, or by a phrase that opens with a preposition ("LOW_WATER for classes
        # 0 to 3"). Any other lower-case text makes the whole cell a description ("LOW_WATER is set
        # when ..." names a field of another register).
        name_match = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\s+\((.*?)\))?(?:[:.]\s+\S.*|\s+(?:for|of|in|per)\s.*)?",
                                  rest)
        if name_match:
            note = name_match.group(2)
            try:
                values = parse_values(note) if note and re.match(r"[0-9]", note) else {}
            except ValueError:
                raise ValueError(f"values of {name_match.group(1)}: {note!r}") from None
            fields.append(Field(name_match.group(1), msb, lsb, access, values))
        elif re.match(r"[A-Z][A-Z0-9_]*(\s+[^a-z\s]|$)", rest):
            raise ValueError(f"text after field {rest.split()[0]}: {rest!r}")
        elif rest:
            fields.append(Field("", msb, lsb, access))
        else:
            raise ValueError(f"field {part!r} has neither a name nor a description")
    return fields


def parse_access(text, fields):
    """Apply 'RO, RW1C on bit 0' to the fields and return the register's own access."""
    parts = [part.strip() for part in text.split(",")]
    if parts[0] not in ACCESS_TYPES:
        raise ValueError(f"access {parts[0]!r}")
    for item in fields:
        item.access = parts[0]
    for part in parts[1:]:
        match = re.fullmatch(r"(\w+) on bits? (\d+|\[(\d+):(\d+)\])", part)
        if not match or match.group(1) not in ACCESS_TYPES:
            raise ValueError(f"access {part!r}")
        if match.group(3) is None:
            msb = lsb = int(match.group(2))
        else:
            msb, lsb = int(match.group(3)), int(match.group(4))
        covered = [item for item in fields if lsb <= item.lsb and item.msb <= msb]
        if sum(item.width for item in covered) != msb - lsb + 1:
            raise ValueError(f"access {part!r} does not cover whole fields")
        for item in covered:
            item.access = match.group(1)
    return parts[0]


def read_register_map(path, counts=None):
    """Registers of the register map tables, or MapError with one line per problem.

    counts gives the number of copies of registers repeated per index letter, {"c": 4}.
    """
    registers, problems, _ = parse_register_map(path, counts)
    if problems:
        raise MapError("\n".join(problems))
    return registers


def parse_offset(text, name, counts):
    """Offset, index letter, stride and copies of a row, from "0x014" or "0x100 + 0x20 c" with "FL_CAP[c]"."""
    name_match = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\[([a-z])\])?", name)
    if not name_match:
        raise ValueError(f"name {name!r}")
    index = name_match.group(2) or ""
    if not index:
        return name, number(text), "", 0, 1
    offset_match = re.fullmatch(rf"({NUMBER})\s*\+\s*(?:({NUMBER})\s+)?([a-z])", text)
    if not offset_match or offset_match.group(3) != index:
        raise ValueError(f"offset {text!r} of {name} does not step by index {index}")
    if index not in counts:
        raise ValueError(f"{name} repeats per index {index}, whose count is not given")
    stride = int(offset_match.group(2), 0) if offset_match.group(2) else 1
    return name_match.group(1), int(offset_match.group(1), 0), index, stride, counts[index]


def parse_register_map(path, counts=None):
    """Registers that parsed and the problems of the tables, or MapError when there is no table."""
    counts = counts or {}
    path = Path(path)
    if not path.is_file():
        raise MapError(f"{path}: missing")
    lines = path.read_text().splitlines()
    try:
        first, body = section_lines(lines, SECTION)
    except MapError as error:
        raise MapError(f"{path}: {error}") from None
    tables = [table for table in list_tables(body, first + 1) if table[0].startswith(TABLE_TITLE)]
    if not tables:
        raise MapError(f"{path}: no list-table titled {TABLE_TITLE!r} in section {SECTION}")
    problems = []
    registers = []
    unparsed = []  # names of rows that did not parse
    for title, start, rows in tables:
        if not rows or tuple(text for _, text in rows[0]) != COLUMNS:
            problems.append(f"{path}:{start}: table {title!r} does not have the columns {', '.join(COLUMNS)}")
            continue
        if len(rows) == 1:
            problems.append(f"{path}:{start}: table {title!r} has no rows")
        for row in rows[1:]:
            line = row[0][0]
            cells = [text for _, text in row]
            if len(cells) != len(COLUMNS):
                problems.append(f"{path}:{line}: row has {len(cells)} cells, expected {len(COLUMNS)}")
                unparsed.append(cells[1] if len(cells) > 1 else cells[0])
                continue
            offset_text, name, access_text, reset_text, fields_text = cells
            try:
                name, offset, index, stride, count = parse_offset(offset_text, name, counts)
                reset = number(reset_text)
                same = re.fullmatch(r"same fields as ([A-Z][A-Z0-9_]*)", fields_text)
                fields = [] if same else parse_fields(fields_text, "")
                access = parse_access(access_text, fields)
            except ValueError as error:
                problems.append(f"{path}:{line}: unparsed row: {error}")
                unparsed.append(re.sub(r"\[.*", "", name))
                continue
            registers.append(Register(offset, name, access, reset, fields, line, index, stride, count,
                                      same.group(1) if same else ""))
    by_name = {register.name: register for register in registers}
    for register in registers:
        if not register.same_as:
            continue
        model = by_name.get(register.same_as)
        if model is None or model.same_as:
            problems.append(f"{path}:{register.line}: {register.name} repeats the fields of {register.same_as},"
                            " which has no fields of its own in the table")
            continue
        register.fields = [Field(item.name, item.msb, item.lsb, register.access, dict(item.values))
                           for item in model.fields]
    for register in registers:
        problems += [f"{path}:{register.line}: {text}" for text in check_register(register)]
    problems += duplicates(registers, "the document", lambda text: f"{path}: {text}")
    return registers, problems, unparsed


def check_register(register):
    name = register.name
    for copy, offset in register.instances():
        if offset % 4 or offset >= ADDRESS_SPACE:
            yield f"{copy}: offset {offset:#05x} is not a word-aligned APB offset"
    used = 0
    for item in register.fields:
        label = f"{name}.{item.name or f'[{item.msb}:{item.lsb}]'}"
        if item.msb < item.lsb or item.msb >= REGISTER_BITS:
            yield f"{label}: bits [{item.msb}:{item.lsb}] are outside the register"
            continue
        if used & item.mask:
            yield f"{label}: overlaps another field"
        used |= item.mask
        for meaning, value in item.values.items():
            if value >> item.width:
                yield f"{label}: value {value} ({meaning}) does not fit {item.width} bits"
    names = [item.name for item in register.fields if item.name]
    for item in sorted({item for item in names if names.count(item) > 1}):
        yield f"{name}.{item}: named twice"
    unnamed = [item for item in register.fields if not item.name]
    if len(unnamed) > 1:
        yield f"{name}: {len(unnamed)} fields have no name, so the header cannot name them"
    if register.reset >> REGISTER_BITS or register.reset & ~used:
        yield f"{name}: reset value {register.reset:#010x} sets bits outside its fields"


def duplicates(registers, where, describe):
    problems = []
    by_offset = {}
    by_name = {}
    for register in registers:
        for copy, offset in register.instances():
            by_offset.setdefault(offset, []).append(copy)
        by_name.setdefault(register.name, []).append(register.offset)
    for offset, names in sorted(by_offset.items()):
        if len(names) > 1:
            problems.append(describe(f"{' and '.join(names)} share offset {offset:#05x} in {where}"))
    for name, offsets in sorted(by_name.items()):
        if len(offsets) > 1:
            problems.append(describe(f"{name} is listed {len(offsets)} times in {where}"))
    return problems


# HEADER
def read_header(path, prefix=PREFIX):
    """Defines of the header as {name: (value, line)}, or MapError naming every unparsed line.

    A register repeated per index is a macro of the index, "#define P_FL_CAP(c) (0x108u + 0x20u * (c))",
    whose value is the pair (offset, stride).
    """
    path = Path(path)
    if not path.is_file():
        raise MapError(f"{path}: missing")
    defines = {}
    problems = []
    guard = None
    in_comment = False
    for line_number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_comment = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text, in_comment = text.split("/*", 1)[0], True
        text = re.sub(r"//.*", "", text).strip()
        if not text:
            continue
        if re.fullmatch(r"#ifndef\s+\w+", text) and guard is None:
            guard = text.split()[1]
            continue
        if text == f"#define {guard}" or text == "#endif":
            continue
        match = re.fullmatch(rf"#define\s+(\w+)\s+({NUMBER})[uU]?", text)
        indexed = re.fullmatch(rf"#define\s+(\w+)\((\w+)\)\s+\(\s*({NUMBER})[uU]?\s*\+\s*({NUMBER})[uU]?"
                               r"\s*\*\s*\(\2\)\s*\)", text)
        match = match or indexed
        if not match or not match.group(1).startswith(prefix):
            problems.append(f"{path}:{line_number}: unparsed line {raw.strip()!r}")
            continue
        name = match.group(1)[len(prefix):]
        if name in defines:
            problems.append(f"{path}:{line_number}: {prefix}{name} is defined again"
                            f" (first on line {defines[name][1]})")
            continue
        if indexed:
            defines[name] = ((int(indexed.group(3), 0), int(indexed.group(4), 0)), line_number)
        else:
            defines[name] = (int(match.group(2), 0), line_number)
    if in_comment:
        problems.append(f"{path}: comment not closed")
    if guard is None:
        problems.append(f"{path}: no include guard")
    if problems:
        raise MapError("\n".join(problems))
    return defines


# COMPARISON
def register_prefix(base, registers):
    """Longest register name that base equals or starts with, then the rest after it."""
    for name in sorted(registers, key=len, reverse=True):
        if base == name:
            return name, ""
        if base.startswith(name + "_"):
            return name, base[len(name) + 1:]
    return None, base


def group_prefix(base, registers):
    """Registers named by a shared prefix (IRQ for IRQ_STATUS and IRQ_ENABLE), then the field."""
    words = base.split("_")
    for cut in range(len(words) - 1, 0, -1):
        prefix = "_".join(words[:cut]) + "_"
        group = [name for name in registers if name.startswith(prefix)]
        if len(group) > 1:
            return group, "_".join(words[cut:])
    return [], base


def spelled(word, meaning):
    """True when a constant suffix names a meaning, in full or by its initials."""
    words = re.split(r"[\s\-]+", meaning.upper())
    return word in ("_".join(words), "".join(words), "".join(item[0] for item in words))


def compare(registers, defines, header="header", unparsed=(), prefix=PREFIX):
    """Mismatches between the registers and the defines, leaving out registers whose row did not parse."""
    by_name = {register.name: register for register in registers}
    problems = []
    found = set()  # (register, field) pairs the header gives
    values_found = set()  # (register, field, meaning) of the value constants the header gives
    positions = {}  # (register, field) -> {"SHIFT": (value, line), "MASK": ...}

    def fail(line, text):
        problems.append(f"{header}:{line}: {text}")

    unmatched = []  # defines that may belong to a row that did not parse

    header_offsets = {}
    for name, (value, line) in sorted(defines.items(), key=lambda item: item[1][1]):
        full = prefix + name
        if any(name == skip or name.startswith(skip + "_") for skip in unparsed):
            continue
        if name in by_name:
            register = by_name[name]
            found.add((name, None))
            if register.index:
                if not isinstance(value, tuple):
                    fail(line, f"{full} is a number, but {name} repeats per index {register.index}"
                               f" ({register.offset:#05x} + {register.stride:#x} {register.index})")
                    continue
                if value != (register.offset, register.stride):
                    fail(line, f"{full} is {value[0]:#05x} + {value[1]:#x} {register.index}, the document gives"
                               f" {register.offset:#05x} + {register.stride:#x} {register.index}")
                for copy in range(register.count):
                    header_offsets.setdefault(value[0] + copy * value[1], []).append(f"{name}[{copy}]")
                continue
            if isinstance(value, tuple):
                fail(line, f"{full} takes an index, but the document gives {name} one offset")
                continue
            header_offsets.setdefault(value, []).append(name)
            if value != register.offset:
                fail(line, f"{full} is {value:#05x}, the document gives offset {register.offset:#05x}")
            continue
        if isinstance(value, tuple):
            unmatched.append(f"{header}:{line}: {full} takes an index but names no register of the document")
            continue

        suffix_match = re.fullmatch(r"(\w+)_(SHIFT|MASK)", name)
        if suffix_match:
            base, kind = suffix_match.groups()
            register, rest = register_prefix(base, by_name)
            targets = [register] if register else []
            if not targets:
                targets, rest = group_prefix(base, by_name)
            if not targets:
                unmatched.append(f"{header}:{line}: {full} names no register of the document")
                continue
            for target in targets:
                positions.setdefault((target, rest), {})[kind] = (value, line, full)
            continue

        if name.endswith("_RESET") and name[:-len("_RESET")] in by_name:
            register = by_name[name[:-len("_RESET")]]
            if value != register.reset:
                fail(line, f"{full} is {value:#010x}, the document gives reset {register.reset:#010x}")
            continue
        if name.endswith("_VALUE") and name[:-len("_VALUE")] in by_name:
            register = by_name[name[:-len("_VALUE")]]
            if register.access != "RO" or any(item.access != "RO" for item in register.fields):
                fail(line, f"{full} gives a constant value of {register.name}, which is not RO")
            elif value != register.reset:
                fail(line, f"{full} is {value:#010x}, the document gives {register.reset:#010x}")
            continue

        register, rest = register_prefix(name, by_name)
        matched = False
        if register:
            for item in by_name[register].fields:
                if item.name and rest.startswith(item.name + "_"):
                    word = rest[len(item.name) + 1:]
                    meanings = [meaning for meaning in item.values if spelled(word, meaning)]
                    if not meanings:
                        fail(line, f"{full}: {register}.{item.name} has no value named {word} in the document")
                        matched = True
                        break
                    values_found.add((register, item.name, meanings[0]))
                    if value != item.values[meanings[0]]:
                        fail(line, f"{full} is {value}, the document gives {item.values[meanings[0]]}"
                                   f" for {meanings[0]}")
                    matched = True
                    break
        if not matched:
            unmatched.append(f"{header}:{line}: {full} is not an offset, field position, reset or field value"
                             " of the document")

    for offset, names in sorted(header_offsets.items()):
        if len(names) > 1:
            problems.append(f"{header}: {' and '.join(names)} share offset {offset:#05x}")

    for (register, rest), pair in sorted(positions.items()):
        label = f"{register}.{rest}" if rest else register
        fields = by_name[register].fields
        target = next((item for item in fields if item.name == rest), None) if rest else None
        if not rest:
            unnamed = [item for item in fields if not item.name]
            target = unnamed[0] if len(unnamed) == 1 else None
        any_line = min(entry[1] for entry in pair.values())
        if target is None:
            unmatched.append(f"{header}:{any_line}: {label} is not a field of the document")
            continue
        found.add((register, target.name))
        missing = {"SHIFT", "MASK"} - set(pair)
        if missing:
            given = next(iter(pair.values()))[2]
            problem = f"{header}:{any_line}: {given} has no matching _{missing.pop()}"
            if problem not in problems:
                problems.append(problem)
        if "MASK" in pair:
            mask, line, full = pair["MASK"]
            low = (mask & -mask).bit_length() - 1
            if mask == 0 or mask >> REGISTER_BITS:
                problems.append(f"{header}:{line}: {full} {mask:#010x} is not a mask of a 32-bit register")
            elif (mask >> low) & ((mask >> low) + 1):
                problems.append(f"{header}:{line}: {full} {mask:#010x} is not contiguous")
            elif mask != target.mask:
                problems.append(f"{header}:{line}: {full} is {mask:#010x}, the document gives {label}"
                                f" [{target.msb}:{target.lsb}] ({target.mask:#010x})")
            if "SHIFT" in pair and mask and pair["SHIFT"][0] != low:
                problems.append(f"{header}:{pair['SHIFT'][1]}: {pair['SHIFT'][2]} is {pair['SHIFT'][0]},"
                                f" but its mask starts at bit {low}")
        if "SHIFT" in pair and pair["SHIFT"][0] != target.lsb:
            shift, line, full = pair["SHIFT"]
            problems.append(f"{header}:{line}: {full} is {shift}, the document gives {label} from bit {target.lsb}")

    if unparsed and unmatched:
        problems.append(f"{header}: {len(unmatched)} defines that match no register are not listed, because"
                        f" the document has rows that did not parse ({', '.join(unparsed)})")
    else:
        problems += unmatched
    for register in registers:
        if (register.name, None) not in found:
            problems.append(f"{header}: no offset for {register.name} ({prefix}{register.name})")
        for item in register.fields:
            if item.name and (register.name, item.name) not in found:
                problems.append(f"{header}: no _SHIFT and _MASK for field {register.name}.{item.name}")
            elif not item.name and item.width < REGISTER_BITS and (register.name, "") not in found:
                problems.append(f"{header}: no _SHIFT and _MASK for the [{item.msb}:{item.lsb}] field"
                                f" of {register.name}")
            # A register that repeats another's fields takes its value constants from that register. A
            # one-bit field is given by its mask alone, so its values need no constant.
            if register.same_as or item.width == 1:
                continue
            for meaning, value in item.values.items():
                if (register.name, item.name, meaning) not in values_found:
                    problems.append(f"{header}: no constant for {register.name}.{item.name} value {value}"
                                    f" ({meaning})")
    return problems


# REGISTER RTL
def rtl_number(text):
    """Value of a Verilog constant such as 32'h434F_4D43, or None when it is not a plain number."""
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9A-Fa-f_]+)|(\d+)", text.strip())
    if not match:
        return None
    if match.group(3):
        return int(match.group(3))
    return int(match.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(1)])


def case_offsets(label):
    """Offsets that a case label matches, wildcard bits (?) expanded: 12'b0001_0??0_0000 gives four."""
    match = re.fullmatch(r"(\d+)'([hb])([0-9A-Fa-f_?]+)", label)
    if not match:
        raise ValueError(label)
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    bits = digits if base == "b" else "".join("????" if digit == "?" else f"{int(digit, 16):04b}"
                                              for digit in digits)
    if len(bits) > width or re.search(r"[^01?]", bits):
        raise ValueError(label)
    offsets = [0]
    for bit in bits.rjust(width, "0"):
        offsets = [value * 2 + choice for value in offsets for choice in ((0, 1) if bit == "?" else (int(bit),))]
    return offsets


def read_rtl(path):
    """Decoded offsets {offset: (register, line)} and reset constants {register: (value, line)} of the RTL.

    The offsets come from the case labels of the function named decode, each followed by the REG_ name
    it selects, and the constants from localparams named after a register with _VALUE.
    """
    path = Path(path)
    if not path.is_file():
        raise MapError(f"{path}: missing")
    lines = path.read_text().splitlines()
    problems = []
    start = next((index for index, text in enumerate(lines)
                  if re.match(r"\s*function\b.*\bdecode\s*\(", text)), None)
    if start is None:
        raise MapError(f"{path}: no function named decode")
    end = next((index for index in range(start, len(lines)) if re.match(r"\s*endfunction\b", lines[index])), None)
    if end is None:
        raise MapError(f"{path}:{start + 1}: decode has no endfunction")
    labels = []  # (line, label, text up to the next label)
    for index in range(start, end):
        text = re.sub(r"//.*", "", lines[index])
        match = re.match(r"\s*([0-9]+'[hb][0-9A-Fa-f_?]+)\s*:(.*)$", text)
        if match:
            labels.append([index + 1, match.group(1), match.group(2)])
        elif re.match(r"\s*default\s*:", text):
            labels.append([index + 1, None, ""])
        elif labels:
            labels[-1][2] += " " + text
        elif re.match(r"\s*[0-9]+'", text):
            problems.append(f"{path}:{index + 1}: unparsed line {lines[index].strip()!r}")
    decode = {}
    for line, label, body in labels:
        if label is None:
            continue
        names = sorted(set(re.findall(r"\bREG_([A-Z][A-Z0-9_]*)", body)))
        if len(names) != 1 or names == ["NONE"]:
            problems.append(f"{path}:{line}: case {label} does not select exactly one register")
            continue
        try:
            offsets = case_offsets(label)
        except ValueError:
            problems.append(f"{path}:{line}: unparsed case label {label}")
            continue
        for offset in offsets:
            if offset in decode:
                problems.append(f"{path}:{line}: offset {offset:#05x} is decoded again"
                                f" (first on line {decode[offset][1]})")
            decode.setdefault(offset, (names[0], line))
    if not decode:
        problems.append(f"{path}:{start + 1}: decode selects no register")
    constants = {}
    for index, text in enumerate(lines):
        match = re.match(r"\s*localparam\b.*?\b([A-Z][A-Z0-9_]*)_VALUE\s*=\s*([^;]+);", text)
        if not match:
            continue
        value = rtl_number(match.group(2))
        if value is None:
            problems.append(f"{path}:{index + 1}: {match.group(1)}_VALUE is not a plain number")
            continue
        constants[match.group(1)] = (value, index + 1)
    if problems:
        raise MapError("\n".join(problems))
    return decode, constants


def compare_rtl(registers, decode, constants, rtl="RTL"):
    """Mismatches between the document's offsets and constant resets and those of the register RTL."""
    problems = []
    documented = {}
    for register in registers:
        for copy, offset in register.instances():
            documented[offset] = (register, copy)
    for offset, (register, copy) in sorted(documented.items()):
        if offset not in decode:
            problems.append(f"{rtl}: {copy} at {offset:#05x} is not decoded")
        elif decode[offset][0] != register.name:
            problems.append(f"{rtl}:{decode[offset][1]}: {offset:#05x} selects REG_{decode[offset][0]},"
                            f" the document gives {copy}")
    for offset, (name, line) in sorted(decode.items()):
        if offset not in documented:
            problems.append(f"{rtl}:{line}: REG_{name} is decoded at {offset:#05x}, which the document does"
                            " not list")
    by_name = {register.name: register for register in registers}
    for name, (value, line) in sorted(constants.items()):
        register = by_name.get(name)
        if register is None:
            problems.append(f"{rtl}:{line}: {name}_VALUE names no register of the document")
        elif value != register.reset:
            problems.append(f"{rtl}:{line}: {name}_VALUE is {value:#010x}, the document gives reset"
                            f" {register.reset:#010x}")
    # The value of a read-only register with a nonzero reset can only come from a constant.
    for register in registers:
        if register.access == "RO" and register.reset and register.name not in constants:
            problems.append(f"{rtl}: no {register.name}_VALUE constant for the reset {register.reset:#010x}"
                            f" of read-only {register.name}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--doc", default="doc/interface.rst")
    parser.add_argument("--header", default="include/coo_llc_regs.h")
    parser.add_argument("--prefix", default=PREFIX, help="prefix of every define of the header")
    parser.add_argument("--rtl", help="register block whose decode offsets and reset constants are compared too")
    parser.add_argument("--index", action="append", default=[], metavar="LETTER=COUNT",
                        help="copies of the registers repeated per index LETTER, for example c=4")
    args = parser.parse_args()
    counts = {}
    for item in args.index:
        match = re.fullmatch(r"([a-z])=([1-9][0-9]*)", item)
        if not match:
            parser.error(f"--index {item!r} is not LETTER=COUNT")
        counts[match.group(1)] = int(match.group(2))
    problems = []
    registers = defines = None
    unparsed = []
    try:
        registers, problems, unparsed = parse_register_map(args.doc, counts)
    except MapError as error:
        problems += str(error).splitlines()
    try:
        defines = read_header(args.header, args.prefix)
    except MapError as error:
        problems += str(error).splitlines()
    if registers is not None and defines is not None:
        problems += compare(registers, defines, args.header, unparsed, args.prefix)
    decode = constants = None
    if args.rtl:
        try:
            decode, constants = read_rtl(args.rtl)
        except MapError as error:
            problems += str(error).splitlines()
        if registers is not None and decode is not None:
            if unparsed:
                problems.append(f"{args.rtl}: not compared, because the document has rows that did not parse"
                                f" ({', '.join(unparsed)})")
            else:
                problems += compare_rtl(registers, decode, constants, args.rtl)
    problems = list(dict.fromkeys(problems))
    for problem in problems:
        print(f"registers: {problem}")
    if problems:
        checked = f"{args.header} and {args.rtl}" if args.rtl else args.header
        print(f"registers: {len(problems)} mismatches between {checked} and {args.doc}")
        return 1
    fields = sum(len(register.fields) for register in registers)
    print(f"registers: {args.header} matches {args.doc} ({len(registers)} registers, {fields} fields,"
          f" {len(defines)} defines)")
    if args.rtl:
        print(f"registers: {args.rtl} decodes the offsets of {args.doc} ({len(decode)} offsets, reset constants"
              f" of {', '.join(sorted(constants)) or 'no register'})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
