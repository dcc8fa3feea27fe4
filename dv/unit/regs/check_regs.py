#!/usr/bin/env python3
# =============================================================================
# check_regs.py : register header against the interface datasheet
# =============================================================================

import argparse
import re
import sys

WORD = 0xFFFFFFFF
ACCESS_TYPES = ("RO", "RW", "W1C", "WO", "WC")
ATTRIBUTE_SUFFIXES = ("_ACCESS", "_RESET_MASK", "_RESET", "_MASK", "_VALUE")

# IRQ_STATUS and IRQ_ENABLE share their bit macros under one prefix
FIELD_PREFIX = {"IRQ_STATUS": "IRQ", "IRQ_ENABLE": "IRQ"}

# indexed register blocks and the header macro that gives their count
BLOCK_COUNT = {"Queue registers": "VZ_NUM_QUEUES", "Modulus table entry": "VZ_NUM_MODULI"}


class ParseError(Exception):
    pass


# =============================================================================
# Results
# =============================================================================

class Results:
    def __init__(self, verbose):
        self.passed = 0
        self.failed = 0
        self.verbose = verbose

    def check(self, item, problems):
        if problems:
            self.failed += 1
            for problem in problems:
                print("FAIL %s: %s" % (item, problem))
        else:
            self.passed += 1
            if self.verbose:
                print("PASS %s" % item)


# =============================================================================
# Header
# =============================================================================

def c_to_python(text):
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", text)
    return text.replace("/", "//")


def read_header(path):
    text = open(path).read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)

    # macros become Python values and functions
    namespace = {"__builtins__": {}}
    pending = {}
    names = []
    for match in re.finditer(r"^[ \t]*#[ \t]*define[ \t]+(\w+)(\([^)]*\))?[ \t]*(.*)$", text, re.M):
        name, params, body = match.group(1), match.group(2), match.group(3).strip()
        if not body:
            continue
        names.append(name)
        if params is not None:
            namespace[name] = eval("lambda %s: %s" % (params[1:-1], c_to_python(body)), namespace)
        else:
            pending[name] = c_to_python(body)
    while pending:
        progress = False
        for name, body in list(pending.items()):
            try:
                namespace[name] = eval(body, namespace)
            except NameError:
                continue
            del pending[name]
            progress = True
        if not progress:
            raise ParseError("header macros that cannot be evaluated: %s" % ", ".join(sorted(pending)))

    # enumerations
    enums = {}
    for match in re.finditer(r"enum\s+(\w+)\s*\{(.*?)\}", text, re.S):
        members = {}
        value = -1
        for item in match.group(2).split(","):
            item = item.strip()
            if not item:
                continue
            if "=" in item:
                name, expr = (part.strip() for part in item.split("=", 1))
                value = eval(c_to_python(expr), namespace)
            else:
                name = item
                value += 1
            members[name] = value
        enums[match.group(1)] = members

    macros = {name: namespace[name] for name in names}
    return macros, enums


def field_mask(name, macro, macros):
    """Bits of a register that a field macro selects."""
    if isinstance(macro, int):
        return macro & WORD
    if macro(0) != 0:
        # an indexed bit, one per queue
        mask = 0
        for index in range(macros["VZ_NUM_QUEUES"]):
            mask |= macro(index)
        return mask & WORD
    outputs = [macro(1 << bit) & WORD for bit in range(32)]
    inputs = [bit for bit in range(32) if outputs[bit]]
    if not inputs:
        raise ParseError("field macro %s selects no bit" % name)
    first_out = (outputs[inputs[0]] & -outputs[inputs[0]]).bit_length() - 1
    if first_out < inputs[0]:
        # an extractor takes the register value and shifts the field down
        return sum(1 << bit for bit in inputs)
    return macro(WORD) & WORD


def contiguous(mask):
    if mask == 0:
        return False
    low = mask & -mask
    return ((mask + low) & mask) == 0


# =============================================================================
# Document
# =============================================================================

def sections(lines):
    """Heading titles with their line numbers and levels."""
    heads = []
    for number in range(1, len(lines)):
        under = lines[number]
        title = lines[number - 1].strip()
        if title and re.fullmatch(r"(=+|-+|#+)", under) and len(under) >= len(title):
            heads.append((number - 1, title, under[0]))
    return heads


def section_text(lines, title):
    heads = sections(lines)
    for position, (start, name, level) in enumerate(heads):
        if name == title:
            end = len(lines)
            for later in heads[position + 1:]:
                if later[2] == level or (level == "-" and later[2] == "="):
                    end = later[0]
                    break
            return start, end
    raise ParseError("no section %r" % title)


def list_tables(lines, start, end):
    """Every list-table in lines[start:end]: (title, line, rows, text before it)."""
    tables = []
    number = start
    previous = start
    while number < end:
        match = re.match(r"\.\. list-table::\s*(.*)$", lines[number].strip())
        if not match:
            number += 1
            continue
        title = match.group(1)
        first = number
        rows = []
        number += 1
        while number < end:
            line = lines[number]
            if line.strip() == "" or line.lstrip().startswith(":"):
                number += 1
                if rows and line.strip() == "" and (number >= end or not lines[number].startswith("   ")):
                    break
                continue
            if not line.startswith("   "):
                break
            row_match = re.match(r"   \* - ?(.*)$", line)
            cell_match = re.match(r"     - ?(.*)$", line)
            if row_match:
                rows.append([row_match.group(1).strip()])
            elif cell_match and rows:
                rows[-1].append(cell_match.group(1).strip())
            elif rows and re.match(r"       \S", line):
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            else:
                raise ParseError("line %d of table %r cannot be parsed: %r" % (number + 1, title,
                                                                            line))
            number += 1
        tables.append((title, first + 1, rows, "\n".join(lines[previous:first])))
        previous = number
    return tables


def split_fields(cell):
    """Top-level pieces of a Fields cell that start a bit range."""
    pieces = []
    depth = 0
    current = ""
    position = 0
    while position < len(cell):
        char = cell[position]
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        if depth == 0 and cell.startswith(", [", position):
            pieces.append(current)
            current = ""
            position += 2
            continue
        current += char
        position += 1
    pieces.append(current)
    return [piece.strip() for piece in pieces]


def parse_fields(cell):
    """Fields of one register as (name or None, mask); one unnamed word when no range."""
    same = re.fullmatch(r"same bits as ([A-Z][A-Z0-9_]*)", cell)
    if same:
        return ("same", same.group(1))
    if not cell.startswith("["):
        return [(None, WORD)]
    fields = []
    used = 0
    for piece in split_fields(cell):
        match = re.match(r"\[(\d+)(?::(\d+))?\]\s*(.*)$", piece)
        if not match:
            raise ParseError("field %r has no bit range" % piece)
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        if high > 31 or low > high:
            raise ParseError("field %r has a bad bit range" % piece)
        mask = ((1 << (high - low + 1)) - 1) << low
        if mask & used:
            raise ParseError("field %r overlaps another field" % piece)
        used |= mask
        name = re.match(r"([A-Z][A-Z0-9_]*)(?=\s|\(|$)", match.group(3))
        fields.append((name.group(1) if name else None, mask))
    return fields


def parse_reset(cell, access, fields):
    """Reset value and the bits it covers, or None when nothing is reset."""
    if cell == "":
        if access != {"WO"}:
            raise ParseError("blank reset value on a register that is not write-only")
        return None
    if cell == "undefined":
        return None
    if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", cell):
        return int(cell, 0), None
    value = 0
    mask = 0
    by_name = {name: bits for name, bits in fields if name}
    for piece in cell.split(","):
        piece = piece.strip()
        if piece == "other fields undefined":
            continue
        match = re.fullmatch(r"([A-Z][A-Z0-9_]*) (0x[0-9A-Fa-f]+|\d+)", piece)
        if not match or match.group(1) not in by_name:
            raise ParseError("reset value %r cannot be parsed" % cell)
        bits = by_name[match.group(1)]
        low = (bits & -bits).bit_length() - 1
        value |= (int(match.group(2), 0) << low) & bits
        mask |= bits
    return value, mask


class Register:
    def __init__(self, table, line, name, offset, access, reset_cell, fields_cell, block):
        self.table = table
        self.line = line
        self.name = name
        self.offset = offset
        self.access = access
        self.reset_cell = reset_cell
        self.fields_cell = fields_cell
        self.block = block
        self.fields = None
        self.reset = None


def read_registers(lines):
    start, end = section_text(lines, "Register map")
    registers = []
    row_errors = []
    for title, line, rows, before in list_tables(lines, start, end):
        if not rows:
            row_errors.append(("table %r" % title, "no rows"))
            continue
        columns = [cell.lower() for cell in rows[0]]
        needed = ("offset", "name", "access", "reset", "fields")
        missing = [column for column in needed if column not in columns]
        if missing:
            row_errors.append(("table %r" % title, "no %s column" % ", ".join(missing)))
            continue
        block = None
        match = re.search(r"\((\d+) to (\d+)\) has [^.]*?registers at (0x[0-9A-Fa-f]+) \+ "
                          r"(0x[0-9A-Fa-f]+)\*(\w)", before)
        if match:
            block = (int(match.group(1)), int(match.group(2)), int(match.group(3), 16),
                     int(match.group(4), 16), title)
        for row in rows[1:]:
            cells = dict(zip(columns, row))
            item = "%s row %r" % (title, row[1] if len(row) > 1 else row)
            if len(row) != len(columns):
                row_errors.append((item, "%d cells, expected %d" % (len(row), len(columns))))
                continue
            try:
                name = cells["name"]
                if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                    raise ParseError("register name %r" % name)
                offset_match = re.fullmatch(r"(\+?)(0x[0-9A-Fa-f]+)", cells["offset"])
                if not offset_match or bool(offset_match.group(1)) != (block is not None):
                    raise ParseError("offset %r" % cells["offset"])
                access = {token.strip() for token in cells["access"].split(",")}
                if not access or not access <= set(ACCESS_TYPES):
                    raise ParseError("access type %r" % cells["access"])
                registers.append(Register(title, line, name, int(offset_match.group(2), 16), access,
                                          cells["reset"], cells["fields"], block))
            except ParseError as error:
                row_errors.append((item, str(error)))
    return registers, row_errors


def read_enum_table(lines, title, code_column, name_column):
    """Code and name pairs of a list-table, with ranges such as '8, 9' and '0x20 to 0x25'."""
    pairs = []
    for table_title, _, rows, _ in list_tables(lines, 0, len(lines)):
        if table_title != title:
            continue
        for row in rows[1:]:
            codes_cell = row[code_column]
            names = [name.strip() for name in row[name_column].split(",")]
            span = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+) to (0x[0-9A-Fa-f]+|\d+)", codes_cell)
            if span:
                codes = list(range(int(span.group(1), 0), int(span.group(2), 0) + 1))
            else:
                codes = [int(code.strip(), 0) for code in codes_cell.split(",")]
            if len(codes) != len(names):
                raise ParseError("table %r row %r: %d codes for %d names" % (title, row, len(codes),
                                                                            len(names)))
            pairs.extend(zip(codes, names))
    if not pairs:
        raise ParseError("no table %r" % title)
    return pairs


# =============================================================================
# Comparison
# =============================================================================

def header_stem(name, macros):
    """Header name of a register; FAULT_REC0 is element 0 of VZ_FAULT_REC(w)."""
    if "VZ_" + name in macros:
        return name, None
    match = re.fullmatch(r"([A-Z_]*[A-Z])(\d+)", name)
    if match and callable(macros.get("VZ_" + match.group(1))):
        return match.group(1), int(match.group(2))
    return name, None


def field_macros(registers, macros):
    """Field macros of every field prefix, each assigned to its longest matching prefix."""
    prefixes = set()
    for register in registers:
        prefixes.add(header_stem(register.name, macros)[0])
        prefixes.add(FIELD_PREFIX.get(register.name, register.name))
    owned = {prefix: {} for prefix in prefixes}
    for name, macro in macros.items():
        if not name.startswith("VZ_") or name[3:] in prefixes:
            continue
        best = None
        for prefix in prefixes:
            if name[3:].startswith(prefix + "_") and (best is None or len(prefix) > len(best)):
                best = prefix
        if best is None:
            continue
        field = name[3 + len(best) + 1:]
        if any(name.endswith(suffix) and name == "VZ_" + best + suffix for suffix in ATTRIBUTE_SUFFIXES):
            continue
        owned[best][field] = name
    return owned


def check_register(register, macros, owned, by_name):
    problems = []
    stem, element = header_stem(register.name, macros)

    # name and offset
    macro = macros.get("VZ_" + stem)
    if macro is None:
        return ["no macro VZ_%s" % register.name]
    if register.block:
        first, last, base, stride, _ = register.block
        if not callable(macro):
            problems.append("VZ_%s takes no block index" % stem)
        else:
            for index in range(first, last + 1):
                expected = base + stride * index + register.offset
                if macro(index) != expected:
                    problems.append("VZ_%s(%d) is 0x%X, datasheet 0x%X" % (stem, index, macro(index),
                                                                            expected))
                    break
    elif element is not None:
        if macro(element) != register.offset:
            problems.append("VZ_%s(%d) is 0x%X, datasheet 0x%X" % (stem, element, macro(element),
                                                                    register.offset))
    elif callable(macro) or macro != register.offset:
        problems.append("VZ_%s is %s, datasheet 0x%X" % (stem, macro if callable(macro) else
                                                         "0x%X" % macro, register.offset))

    # access type
    access = macros.get("VZ_%s_ACCESS" % stem)
    expected = 0
    for token in register.access:
        expected |= macros.get("VZ_ACCESS_" + token, 0)
    if access is None:
        problems.append("no macro VZ_%s_ACCESS" % stem)
    elif any("VZ_ACCESS_" + token not in macros for token in register.access):
        problems.append("no access type macro for %s" % ", ".join(sorted(register.access)))
    elif access != expected:
        names = [token for token in ACCESS_TYPES if access & macros.get("VZ_ACCESS_" + token, 0)]
        problems.append("access %s, datasheet %s" % (", ".join(names) or "0x%X" % access,
                                                     ", ".join(sorted(register.access))))

    # defined bits
    defined = 0
    for _, bits in register.fields:
        defined |= bits
    mask = macros.get("VZ_%s_MASK" % stem)
    if mask is None:
        problems.append("no macro VZ_%s_MASK" % stem)
    elif mask != defined:
        problems.append("VZ_%s_MASK is 0x%08X, datasheet fields cover 0x%08X" % (stem, mask, defined))

    # reset value
    value = macros.get("VZ_%s_RESET" % stem)
    reset_mask = macros.get("VZ_%s_RESET_MASK" % stem, defined)
    if register.reset is None:
        if value is not None:
            problems.append("VZ_%s_RESET is defined, the datasheet gives no reset value" % stem)
    else:
        expected_value, expected_mask = register.reset
        expected_mask = defined if expected_mask is None else expected_mask
        if value is None:
            problems.append("no macro VZ_%s_RESET" % stem)
        elif value & expected_mask != expected_value or reset_mask != expected_mask:
            problems.append("reset 0x%08X under 0x%08X, datasheet 0x%08X under 0x%08X" % (
                value, reset_mask, expected_value, expected_mask))

    # fields
    prefix = FIELD_PREFIX.get(register.name, stem)
    header_fields = {}
    for field, macro_name in owned.get(prefix, {}).items():
        try:
            header_fields[field] = field_mask(macro_name, macros[macro_name], macros)
        except ParseError as error:
            problems.append(str(error))
    named = {name: bits for name, bits in register.fields if name}
    unnamed = [bits for name, bits in register.fields if not name]
    for name, bits in named.items():
        if name not in header_fields:
            problems.append("no field macro VZ_%s_%s" % (prefix, name))
        elif header_fields[name] != bits:
            problems.append("VZ_%s_%s covers 0x%08X, datasheet 0x%08X" % (prefix, name,
                                                                          header_fields[name], bits))
    for field, bits in header_fields.items():
        if field in named:
            continue
        if not contiguous(bits):
            problems.append("VZ_%s_%s covers 0x%08X, not one bit range" % (prefix, field, bits))
        elif bits not in unnamed:
            problems.append("VZ_%s_%s (0x%08X) is not a datasheet field" % (prefix, field, bits))
    if len(register.fields) > 1:
        for bits in unnamed:
            if bits not in header_fields.values():
                problems.append("no field macro for bits 0x%08X" % bits)
    return problems


def check_enum(results, kind, pairs, members, prefix, extra=()):
    seen = set()
    for code, name in pairs:
        macro = prefix + name
        seen.add(macro)
        if macro not in members:
            results.check("%s %s" % (kind, name), ["no enumerator %s" % macro])
        elif members[macro] != code:
            results.check("%s %s" % (kind, name), ["%s is %d, datasheet %d" % (macro, members[macro],
                                                                              code)])
        else:
            results.check("%s %s" % (kind, name), [])
    for macro in members:
        if macro not in seen and macro not in extra:
            results.check("%s %s" % (kind, macro), ["%s is not in the datasheet" % macro])


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("doc")
    parser.add_argument("header")
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()
    results = Results(args.verbose)

    try:
        lines = open(args.doc).read().splitlines()
        macros, enums = read_header(args.header)
        registers, row_errors = read_registers(lines)
    except (OSError, ParseError) as error:
        print("FAIL %s" % error)
        print("0 passed, 1 failed")
        return 1

    for item, problem in row_errors:
        results.check(item, [problem])
    if not registers:
        results.check("register tables", ["no registers found"])

    # fields and reset values, then the shared fields of "same bits as"
    by_name = {register.name: register for register in registers}
    parsed = []
    for register in registers:
        item = "%s %s" % (register.table, register.name)
        try:
            register.fields = parse_fields(register.fields_cell)
            parsed.append(register)
        except ParseError as error:
            results.check(item, [str(error)])
    for register in list(parsed):
        if isinstance(register.fields, tuple):
            other = by_name.get(register.fields[1])
            if other is None or other.fields is None or isinstance(other.fields, tuple):
                results.check("%s %s" % (register.table, register.name),
                              ["fields refer to %s, which has none" % register.fields[1]])
                parsed.remove(register)
            else:
                register.fields = other.fields
    for register in list(parsed):
        try:
            register.reset = parse_reset(register.reset_cell, register.access, register.fields)
        except ParseError as error:
            results.check("%s %s" % (register.table, register.name), [str(error)])
            parsed.remove(register)

    owned = field_macros(registers, macros)
    for register in parsed:
        results.check("%s %s" % (register.table, register.name),
                      check_register(register, macros, owned, by_name))

    # registers that the header has and the datasheet lacks
    stems = {header_stem(register.name, macros)[0] for register in registers}
    for name in sorted(macros):
        match = re.fullmatch(r"VZ_(\w+)_ACCESS", name)
        if match and match.group(1) not in stems:
            results.check(match.group(1), ["register in the header, not in the datasheet"])

    # block counts
    blocks = {register.block for register in registers if register.block}
    for first, last, _, _, title in sorted(blocks):
        count = BLOCK_COUNT.get(title)
        if count is None:
            results.check("table %r" % title, ["no header count for this block"])
        elif macros.get(count) != last - first + 1:
            results.check(count, ["%s is %s, datasheet %d" % (count, macros.get(count),
                                                             last - first + 1)])
        else:
            results.check(count, [])

    # codes seen by software
    try:
        causes = read_enum_table(lines, "Error causes", 0, 1)
        opcodes = read_enum_table(lines, "Opcodes", 0, 1)
        status_cell = None
        for title, _, rows, _ in list_tables(lines, 0, len(lines)):
            if title == "Completion record":
                status_cell = [row for row in rows if len(row) > 2 and row[2] == "STATUS"]
        if not status_cell:
            raise ParseError("no STATUS row in the completion record table")
        statuses = [(int(code), name) for code, name in
                    re.findall(r"(\d+) ([A-Z_]+)", status_cell[0][3])]
    except (ParseError, ValueError, IndexError) as error:
        results.check("code tables", [str(error)])
    else:
        check_enum(results, "cause", causes, enums.get("vz_cause", {}), "VZ_CAUSE_",
                   extra=("VZ_CAUSE_NONE",))
        check_enum(results, "opcode", opcodes, enums.get("vz_opcode", {}), "VZ_OP_")
        check_enum(results, "status", statuses, enums.get("vz_status", {}), "VZ_STATUS_")

    print("%d passed, %d failed" % (results.passed, results.failed))
    return 0 if results.failed == 0 and registers else 1


if __name__ == "__main__":
    sys.exit(main())
