#!/usr/bin/env python3
"""Prints the header macros that the register map of doc/interface.rst implies."""
import re
import sys

FIELD_TITLE = re.compile(r"^\*\*([A-Z0-9_]+(?: and [A-Z0-9_]+)*)\*\*$")


class MapError(Exception):
    pass


def section(lines, title):
    for index, line in enumerate(lines[:-1]):
        if line.strip() == title and re.fullmatch(r"-{3,}", lines[index + 1].strip()):
            end = index + 2
            while end < len(lines) - 1 and not re.fullmatch(r"-{3,}", lines[end + 1].strip()):
                end += 1
            return index + 2, end
    raise MapError(f"no section '{title}'")


def border(line):
    return bool(re.fullmatch(r"=+( +=+)*", line.rstrip())) and line.strip() != ""


def read_table(lines, start):
    spans = [match.span() for match in re.finditer(r"=+", lines[start])]
    columns = len(spans)

    def cut(line):
        cells = []
        for number, (left, right) in enumerate(spans):
            last = number == columns - 1
            text = line[left:] if last else line[left:right]
            if not last and len(line) > right and line[right] != " ":
                raise MapError(f"line {start + 1}: text runs over a column edge: {line.strip()}")
            cells.append(text.strip())
        return cells

    index = start + 1
    header = []
    while not border(lines[index]):
        header.append(cut(lines[index]))
        index += 1
    names = [" ".join(cells[number] for cells in header).strip() for number in range(columns)]
    rows = []
    index += 1
    while not border(lines[index]):
        line = lines[index]
        if not line.strip():
            raise MapError(f"line {index + 1}: blank line inside a table")
        cells = cut(line)
        if cells[0]:
            rows.append((index + 1, cells))
        elif rows:
            for number, text in enumerate(cells):
                if text:
                    rows[-1][1][number] = (rows[-1][1][number] + " " + text).strip()
        else:
            raise MapError(f"line {index + 1}: continuation without a row")
        index += 1
    return [dict(zip(names, cells), line=number) for number, cells in rows], index + 1


def tables(lines, start, end):
    title = None
    index = start
    while index < end:
        line = lines[index].strip()
        match = FIELD_TITLE.match(line)
        if match:
            title = match.group(1).split(" and ")
        if border(lines[index]):
            rows, index = read_table(lines, index)
            yield title, rows
            title = None
            continue
        index += 1


def number(text, where):
    text = text.replace(",", "")
    try:
        return int(text, 0)
    except ValueError:
        raise MapError(f"{where}: '{text}' is not a number") from None


def bits(text, where):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise MapError(f"{where}: '{text}' is not a bit range")
    msb = int(match.group(1))
    lsb = int(match.group(2)) if match.group(2) else msb
    if msb < lsb or msb > 31:
        raise MapError(f"{where}: bit range {text} is out of order or past bit 31")
    return msb, lsb


def register_map(lines):
    start, end = section(lines, "Register map")
    found = list(tables(lines, start, end))
    if not found:
        raise MapError("no table in the register map section")
    _, rows = found[0]
    registers = {}
    for row in rows:
        where = f"doc/interface.rst:{row['line']}"
        for key in ("Offset", "Name", "Access", "Reset"):
            if not row.get(key):
                raise MapError(f"{where}: no {key} in the register map row")
        name = row["Name"]
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name) or name in registers:
            raise MapError(f"{where}: bad or repeated register name '{name}'")
        offset = number(row["Offset"], where)
        if offset % 4 or offset in (entry["offset"] for entry in registers.values()):
            raise MapError(f"{where}: offset {row['Offset']} is unaligned or repeated")
        if row["Access"] not in ("RO", "RW", "W1C", "WO"):
            raise MapError(f"{where}: unknown access '{row['Access']}'")
        registers[name] = dict(offset=offset, access=row["Access"],
                               reset=number(row["Reset"], where), fields={}, field_resets=True)

    for title, rows in found[1:]:
        for row in rows:
            where = f"doc/interface.rst:{row['line']}"
            owners = [row["Register"]] if "Register" in row else title
            if not owners:
                raise MapError(f"{where}: field table without a register")
            field = row.get("Field") or row.get("Register")
            if not field or not re.fullmatch(r"[A-Z][A-Z0-9_]*", field):
                raise MapError(f"{where}: bad field name '{field}'")
            msb, lsb = bits(row.get("Bits", ""), where)
            for owner in owners:
                if owner not in registers:
                    raise MapError(f"{where}: register {owner} is not in the register map")
                register = registers[owner]
                if field in register["fields"]:
                    raise MapError(f"{where}: field {owner}.{field} listed twice")
                if "Access" in row and row["Access"] != register["access"]:
                    raise MapError(f"{where}: {owner}.{field} is {row['Access']}, "
                                   f"the register is {register['access']}")
                reset = number(row["Reset"], where) if "Reset" in row else None
                if reset is None:
                    register["field_resets"] = False
                elif reset >> (msb - lsb + 1):
                    raise MapError(f"{where}: reset {reset} does not fit {owner}.{field}")
                register["fields"][field] = (msb, lsb, reset, where)
    return registers


def frame_codes(lines):
    start, end = section(lines, "Frame reports")
    codes = {}
    for _, rows in tables(lines, start, end):
        if not rows or "Code" not in rows[0] or "Status" not in rows[0]:
            continue
        for row in rows:
            where = f"doc/interface.rst:{row['line']}"
            if not re.fullmatch(r"FRAME_[A-Z_]+", row["Status"]):
                raise MapError(f"{where}: bad status name '{row['Status']}'")
            codes[row["Status"]] = number(row["Code"], where)
    if not codes:
        raise MapError("no status table in the frame reports section")
    return codes


def macros(registers, codes):
    out = {}

    def put(name, value, where):
        if name in out and out[name] != value:
            raise MapError(f"{where}: {name} would be both 0x{out[name]:x} and 0x{value:x}")
        out[name] = value

    for name, register in registers.items():
        put(f"ALR_REG_{name}", register["offset"], name)
        put(f"ALR_{name}_RESET", register["reset"], name)
        taken = 0
        composed = 0
        for field, (msb, lsb, reset, where) in register["fields"].items():
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            if taken & mask:
                raise MapError(f"{where}: {name}.{field} overlaps another field")
            taken |= mask
            composed |= (reset or 0) << lsb
            if name == "CLK_FORCE":
                if msb != lsb:
                    raise MapError(f"{where}: clock force field {field} is wider than one bit")
                put(f"ALR_UNIT_{field}", lsb, where)
                continue
            if mask == 0xFFFFFFFF:
                continue
            prefix = "ALR_IRQ" if name in ("IRQ_STATUS", "IRQ_ENABLE") else f"ALR_{name}"
            # a lone field named like its register takes the register's name alone
            if field != name or len(register["fields"]) > 1:
                prefix += f"_{field}"
            put(f"{prefix}_SHIFT", lsb, where)
            put(f"{prefix}_MASK", mask, where)
        if register["fields"] and register["field_resets"] and composed != register["reset"]:
            raise MapError(f"{name}: the field resets give 0x{composed:08x}, the register map "
                           f"0x{register['reset']:08x}")
        if register["fields"] and register["reset"] & ~taken:
            raise MapError(f"{name}: reset 0x{register['reset']:08x} sets bits of no field")
        if name == "CLK_FORCE":
            put("ALR_UNIT_COUNT", len(register["fields"]), name)
            put("ALR_CLK_FORCE_MASK", taken, name)
    for status, code in codes.items():
        put(f"ALR_{status}", code, status)
    return out


def main():
    lines = open(sys.argv[1]).read().split("\n")
    try:
        registers = register_map(lines)
        values = macros(registers, frame_codes(lines))
    except MapError as error:
        print(f"register map: {error}", file=sys.stderr)
        return 1
    for name, value in values.items():
        print(f"{name} 0x{value:08x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
