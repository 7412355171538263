#!/usr/bin/env python3
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc/interface.rst"
HEADER = ROOT / "sw/rkb_regs.h"
REGFILE = ROOT / "rtl/control/rkb_regfile.sv"
PACKAGE = ROOT / "rtl/common/rkb_pkg.sv"
STATIC_CHECK = ROOT / "dv/unit/control/regs_h_check.c"

# header prefix of each named field of the multi-field registers and event words
FIELD_NAMES = {
    "CTRL": {"trigger source": "RKB_CTRL_TRIG", "cascade role": "RKB_CTRL_ROLE"},
    "CMD": {"ARM": "RKB_CMD_ARM", "STOP": "RKB_CMD_STOP", "COMMIT": "RKB_CMD_COMMIT",
            "SOFT_TRIGGER": "RKB_CMD_SOFT_TRIGGER", "RING_REARM": "RKB_CMD_RING_REARM"},
    "STATUS": {"running": "RKB_STATUS_RUNNING", "commit pending": "RKB_STATUS_COMMIT_PENDING",
               "active bank": "RKB_STATUS_ACTIVE_BANK", "event in flight": "RKB_STATUS_IN_FLIGHT",
               "DMA stopped": "RKB_STATUS_DMA_STOPPED", "DMA busy": "RKB_STATUS_DMA_BUSY",
               "event in flight[15:8]": "RKB_STATUS_EVENT",
               "firing in flight": "RKB_STATUS_FIRING"},
    "EV_CTRL": {"transmit mode": "RKB_EV_MODE", "lines": "RKB_EV_LINES", "dec 4": "RKB_EV_DEC4",
                "128 channels": "RKB_EV_CH128", "compound": "RKB_EV_COMPOUND",
                "firings": "RKB_EV_FIRINGS", "pattern": "RKB_EV_PATTERN",
                "window": "RKB_EV_WINDOW", "event shift": "RKB_EV_SHIFT",
                "cascade reference": "RKB_EV_CASCADE_REF", "ensemble": "RKB_EV_ENSEMBLE",
                "rtb": "RKB_EV_RTB", "reserved": None},
    "EV_TIMING": {"first due sample d_0": "RKB_EV_FIRST_SAMPLE",
                  "depth count": "RKB_EV_DEPTH_COUNT"},
    "EV_STEER": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_ORIGIN_STEP": {"z step": "RKB_EV_STEP_Z", "x step": "RKB_EV_STEP_X"},
    "EV_DIRECTION": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_DIRECTION_STEP": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_APERTURE": {"F-number": "RKB_EV_FNUM", "first transmit element": "RKB_EV_TX_FIRST",
                    "last transmit element": "RKB_EV_TX_LAST"},
    "EV_DIRECTIVITY": {"cosine of the directivity cutoff": "RKB_EV_CUTOFF"},
    "EV_ANGLE": {"angle tag for the record header": "RKB_EV_ANGLE",
                 "LINE_BASE": "RKB_EV_LINE_BASE", "LINE_STEP": "RKB_EV_LINE_STEP",
                 "reserved": None},
}

# registers whose single field mask is shared under another name
MASK_NAMES = {"GROUP_DELAY2": "RKB_GROUP_DELAY_MASK", "GROUP_DELAY4": "RKB_GROUP_DELAY_MASK",
              "FRAME_LEN_ACTIVE": "RKB_FRAME_LEN_MASK", "PATTERN_ERR": "RKB_PATTERN_ERR_MASK"}

# header count of each register range of the map
RANGE_COUNTS = {"DEAD_MASK": "RKB_DEAD_MASK_WORDS", "PATTERN_ERR": "RKB_AFE_LANES"}

# value lists in the specification and the header prefix of their names
ENUMS = [("CTRL", "trigger source", "RKB_TRIG"), ("CTRL", "cascade role", "RKB_ROLE"),
         ("TEST_PATTERN", "checker mode", "RKB_PATTERN"),
         ("EV_CTRL", "transmit mode", "RKB_MODE"), ("EV_CTRL", "compound", "RKB_COMPOUND")]

# tables: specification name, header prefix
TABLES = {"ELEMENT": "RKB_ELEMENT", "WINDOW": "RKB_WINDOW", "PATTERN": "RKB_PATTERN",
          "FIR": "RKB_FIR", "CHANNEL": "RKB_CHANNEL", "MAP": "RKB_MAP",
          "LINE_WEIGHT": "RKB_LINE_WEIGHT"}

# tables held as flops in the register file: header name of the reset value, and the
# header field mask, count and reset are checked against the specification and the RTL
REGFILE_TABLES = {"LINE_WEIGHT": "RKB_LINE_WEIGHT_ONE"}

errors = []


def fail(message):
    errors.append(message)


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# header

def parse_header(text):
    """Object and function-like macros, and the groups of names below each comment."""
    objects = {}
    functions = {}
    groups = []
    section = ""
    joined = re.sub(r"\\\n", " ", text)
    for line in joined.splitlines():
        comment = re.match(r"\s*/\*\s*(.*?)\s*\*/", line)
        if comment:
            section = comment.group(1)
            groups.append((section, []))
            continue
        if not line.strip():
            groups.append((section, []))
            continue
        match = re.match(r"#define\s+(RKB_\w+)(\(([^)]*)\))?\s+(.*)$", line)
        if not match or match.group(1) == "RKB_REGS_H":
            continue
        name, params, body = match.group(1), match.group(3), match.group(4).strip()
        if not groups:
            groups.append((section, []))
        groups[-1][1].append(name)
        if params is not None:
            functions[name] = ([p.strip() for p in params.split(",")], body)
        else:
            objects[name] = body
    return objects, functions, [group for group in groups if group[1]]


def evaluate(expression, objects, functions, depth=0):
    if depth > 20:
        raise ValueError("macro nesting too deep in " + expression)

    def call(match):
        name = match.group(1)
        params, body = functions[name]
        arguments = [a.strip() for a in match.group(2).split(",")]
        for param, argument in zip(params, arguments):
            body = re.sub(r"\b%s\b" % param, "(%s)" % argument, body)
        return "(%d)" % evaluate(body, objects, functions, depth + 1)

    text = expression
    while True:
        replaced = re.sub(r"\b(%s)\(([^()]*)\)" % "|".join(functions) if functions else r"$^",
                          call, text)
        if replaced == text:
            break
        text = replaced
    text = re.sub(r"\b(RKB_\w+)\b",
                  lambda m: "(%d)" % evaluate(objects[m.group(1)], objects, functions, depth + 1),
                  text)
    text = text.replace("(unsigned)", "")
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
    if not re.fullmatch(r"[\s0-9A-Fa-fx()+\-*<>|&~]*", text):
        raise ValueError("cannot evaluate " + expression)
    return int(eval(text, {"__builtins__": {}}))


# specification

def section(text, title, underline):
    match = re.search(r"^%s\n%s+\n" % (re.escape(title), re.escape(underline)), text, re.M)
    if not match:
        fail("specification: no section %s" % title)
        return ""
    rest = text[match.end():]
    end = re.search(r"^\S.*\n[=\-~]{3,}\n", rest, re.M)
    return rest[:end.start()] if end else rest


def grid_rows(block):
    """Rows of the first simple table in block, continuation lines joined per column."""
    lines = block.splitlines()
    borders = [i for i, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+", line.strip())]
    if len(borders) < 3:
        fail("specification: table not found")
        return []
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[borders[0]])]
    rows = []
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip():
            continue
        cells = []
        for index, (start, end) in enumerate(spans):
            stop = spans[index + 1][0] if index + 1 < len(spans) else len(line)
            cells.append(line[start:stop].strip())
        if cells[0]:
            rows.append(cells)
        elif rows:
            rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], cells)]
        else:
            fail("specification: continuation line before the first row: " + line)
    return rows


def parse_number(text):
    text = text.replace(",", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def field_list(text):
    """Fields as (high, low, description) from '[h:l] text' or '[b] text' items."""
    fields = []
    items = re.split(r"(?:^|(?<=[,.] ))(\[\d+(?::\d+)?\])", text)
    for index in range(1, len(items), 2):
        bits = [int(x) for x in items[index][1:-1].split(":")]
        high, low = bits[0], bits[-1]
        description = re.sub(r"\([^)]*\)", "", items[index + 1])
        description = description.split(",")[0].split(".")[0].strip()
        fields.append((high, low, description, items[index + 1]))
    return fields


def enum_values(description):
    match = re.search(r"\(([^)]*)\)", description)
    if not match:
        return {}
    values = {}
    for item in match.group(1).split(","):
        pair = re.match(r"\s*(\d+)\s+(.+)", item)
        if pair:
            word = pair.group(2).strip().split()[-1].upper()
            values.setdefault(word, set()).add(int(pair.group(1)))
    return values


def check(spec_path, header_path, regfile_path, package_path):
    """Every difference between the header, the specification and the RTL, as messages."""
    errors.clear()
    spec = spec_path.read_text()
    header = header_path.read_text()
    objects, functions, groups = parse_header(header)

    def group_of(name):
        return next((names for _, names in groups if name in names), [])

    def value(name):
        if name not in objects:
            fail("header: %s is missing" % name)
            return None
        try:
            return evaluate(objects[name], objects, functions)
        except (KeyError, ValueError, SyntaxError) as error:
            fail("header: %s: %s" % (name, error))
            return None

    def call(name, *arguments):
        if name not in functions:
            fail("header: %s() is missing" % name)
            return None
        return evaluate("%s(%s)" % (name, ", ".join(str(a) for a in arguments)), objects,
                        functions)

    def check_field(owner, high, low, prefix, need_shift=True):
        if high == low and prefix in objects:
            got = value(prefix)
            if got != 1 << low:
                fail("%s bit %d: header %s = %s" % (owner, low, prefix, hex(got or 0)))
            return
        got_mask = value(prefix + "_MASK")
        if got_mask is not None and got_mask != mask(high, low):
            fail("%s [%d:%d]: header %s_MASK = 0x%08X, specification 0x%08X" %
                 (owner, high, low, prefix, got_mask, mask(high, low)))
        shift_name = prefix + "_SHIFT"
        if shift_name in objects:
            if value(shift_name) != low:
                fail("%s [%d:%d]: header %s = %s" % (owner, high, low, shift_name,
                                                     objects[shift_name]))
        elif low != 0 and need_shift:
            fail("%s [%d:%d]: header has no %s" % (owner, high, low, shift_name))

    def check_fields(owner, fields, names):
        for high, low, description, _ in fields:
            key = description
            if key not in names and "%s[%d:%d]" % (key, high, low) in names:
                key = "%s[%d:%d]" % (key, high, low)
            if key in names and names[key] is None:
                continue
            if key == description and ("%s[%d:%d]" % (key, high, low)) in names:
                key = "%s[%d:%d]" % (key, high, low)
            if key not in names:
                fail("%s: field [%d:%d] %s has no header name in this test" %
                     (owner, high, low, description))
                continue
            check_field(owner, high, low, names[key])

    # register map
    register_block = section(spec, "Register map", "-")
    rows = grid_rows(register_block)
    if not rows:
        fail("specification: register map has no rows")
    registers = {}
    spec_registers = set()
    for offset_text, name, access, reset_text, fields_text in rows:
        offset = parse_number(offset_text)
        if offset is None:
            fail("specification: offset %s of %s" % (offset_text, name))
            continue
        table = re.fullmatch(r"(\w+) table( \((shadow|active)\))?", name)
        if table:
            base_name = {"shadow": "RKB_EVENT_BASE", "active": "RKB_EVENT_ACTIVE_BASE"}.get(
                table.group(3), TABLES.get(table.group(1), "RKB_" + table.group(1)) + "_BASE")
            spec_registers.add(base_name)
            if value(base_name) != offset:
                fail("%s: offset 0x%04X, header %s" % (name, offset, base_name))
            if table.group(1) in REGFILE_TABLES:
                stem = table.group(1)
                words = re.match(r"(\d+) words", fields_text)
                if not words:
                    fail("specification: %s table has no word count" % stem)
                elif value("RKB_%s_COUNT" % stem) != int(words.group(1)):
                    fail("%s table: %s words, header RKB_%s_COUNT" % (stem, words.group(1), stem))
                if value(REGFILE_TABLES[stem]) != parse_number(reset_text):
                    fail("%s table: reset %s, header %s" % (stem, reset_text,
                                                           REGFILE_TABLES[stem]))
            continue
        ranged = re.fullmatch(r"(\w+?)(\d+)\.\.(\d+)", name)
        if ranged:
            stem, first, last = ranged.group(1), int(ranged.group(2)), int(ranged.group(3))
            macro = "RKB_" + stem
            spec_registers.add(macro)
            for index in range(first, last + 1):
                got = call(macro, index)
                if got is not None and got != offset + 4 * (index - first):
                    fail("%s%d: offset 0x%04X, header %s(%d) = 0x%04X" %
                         (stem, index, offset + 4 * (index - first), macro, index, got))
            name = stem
            if stem in RANGE_COUNTS and value(RANGE_COUNTS[stem]) != last - first + 1:
                fail("%s: %d registers, header %s" % (stem, last - first + 1, RANGE_COUNTS[stem]))
        else:
            macro = "RKB_" + name
            spec_registers.add(macro)
            got = value(macro)
            if got is not None and got != offset:
                fail("%s: offset 0x%04X, header 0x%04X" % (name, offset, got))
        registers[name] = (offset, access, reset_text, fields_text)

        # reset values: ID and VERSION as _VALUE, other non-zero resets as _RESET
        reset = parse_number(reset_text)
        reset_name = "RKB_%s_%s" % (name, "VALUE" if access == "RO" and reset else "RESET")
        if reset is None:
            pass
        elif reset != 0 and value(reset_name) != reset:
            fail("%s: reset %s, header %s" % (name, reset_text, reset_name))

        # fields
        fields = field_list(fields_text)
        if name in FIELD_NAMES:
            check_fields(name, fields, FIELD_NAMES[name])
        elif len(fields) == 1:
            high, low, _, _ = fields[0]
            prefix = MASK_NAMES.get(name, "RKB_%s_MASK" % name)[:-5]
            check_field(name, high, low, prefix, need_shift=False)
        elif len(fields) > 1:
            fail("%s: several fields without header names in this test" % name)

    # every offset in the header's register block is in the map
    offset_block = next((names for title, names in groups if title.startswith("register offsets")),
                        [])
    if not offset_block:
        fail("header: no register offset block")
    for name in offset_block:
        if name not in spec_registers:
            fail("header: %s is not in the register map" % name)

    # every reset and identification value in the header belongs to a register
    for name in objects:
        stem = re.fullmatch(r"RKB_(\w+)_(RESET|VALUE)", name)
        if stem and stem.group(1) not in registers:
            fail("header: %s names no register of the map" % name)
        elif stem:
            reset = parse_number(registers[stem.group(1)][2])
            if reset is None or value(name) != reset:
                fail("header: %s = %s, specification reset %s" %
                     (name, objects[name], registers[stem.group(1)][2]))

    # value lists
    for owner, field, prefix in ENUMS:
        if owner.startswith("EV_"):
            text = event_words(spec).get(owner[3:], ("", ""))[1]
        else:
            text = registers.get(owner, (0, "", "", ""))[3]
        found = [raw for _, _, description, raw in field_list(text) if description == field]
        if not found:
            fail("specification: %s has no field %s" % (owner, field))
            continue
        values = enum_values(found[0])
        for word, numbers in values.items():
            if "%s_%s" % (prefix, word) not in objects:
                fail("%s %s: value %s (%s) has no header %s_%s" %
                     (owner, field, word.lower(), sorted(numbers), prefix, word))
            elif value("%s_%s" % (prefix, word)) not in numbers:
                fail("%s %s: header %s_%s = %s, specification %s" %
                     (owner, field, prefix, word, objects["%s_%s" % (prefix, word)],
                      sorted(numbers)))
        group = next((group_of("%s_%s" % (prefix, word)) for word in values
                      if "%s_%s" % (prefix, word) in objects), [])
        for name in group:
            if name.startswith(prefix + "_") and re.fullmatch(r"[A-Z]+", name[len(prefix) + 1:]):
                if name[len(prefix) + 1:] not in values:
                    fail("header: %s is not a value of %s %s" % (name, owner, field))

    # interrupt bits
    rows_interrupts = grid_rows(register_block[register_block.find("Interrupt bits"):])
    all_bits = 0
    spec_interrupts = set()
    for bit_text, name, _ in rows_interrupts:
        bit = parse_number(bit_text)
        spec_interrupts.add("RKB_INT_" + name)
        all_bits |= 1 << bit
        if value("RKB_INT_" + name) != 1 << bit:
            fail("interrupt %s: bit %d, header %s" % (name, bit, objects.get("RKB_INT_" + name)))
    if value("RKB_INT_ALL") != all_bits:
        fail("header: RKB_INT_ALL = %s, specification 0x%X" % (objects.get("RKB_INT_ALL"),
                                                               all_bits))
    for name in group_of("RKB_INT_ALL"):
        if name.startswith("RKB_INT_") and name != "RKB_INT_ALL" and name not in spec_interrupts:
            fail("header: %s is not an interrupt bit" % name)

    # table layouts
    tables_block = section(spec, "Tables", "-")
    for table, prefix in TABLES.items():
        match = re.search(r"^%s\s+(.*?)(?=^\S)" % table, tables_block + "\nEND", re.M | re.S)
        if not match:
            fail("specification: no layout of the %s table" % table)
            continue
        layout = " ".join(match.group(1).split())
        address = re.search(r"at (0x[0-9A-F]+) \+ (\d+)(\w)( \+ (\d+)(\w))?", layout)
        if not address:
            fail("specification: no address rule of the %s table" % table)
            continue
        if value(prefix + "_BASE") != int(address.group(1), 16):
            fail("%s table: base %s, header %s_BASE" % (table, address.group(1), prefix))
        if address.group(4) and prefix + "_STRIDE" in objects:
            if value(prefix + "_STRIDE") != int(address.group(2)):
                fail("%s table: stride %s, header %s_STRIDE" % (table, address.group(2), prefix))
        if table in REGFILE_TABLES:
            for high, low, _, _ in field_list(layout):
                check_field(table + " table", high, low, prefix, need_shift=False)

    # event entry words and their fields
    words = event_words(spec)
    for word_name, (number, fields_text) in words.items():
        macro = "RKB_EV_" + word_name
        if value(macro) != number:
            fail("event word %s: number %d, header %s" % (word_name, number, objects.get(macro)))
        fields = field_list(fields_text)
        owner = "EV_" + word_name
        if fields and owner in FIELD_NAMES:
            check_fields(owner, fields, FIELD_NAMES[owner])
        elif fields:
            fail("event word %s: fields without header names in this test" % word_name)
    for name in next((names for title, names in groups if title == "event entry word numbers"), []):
        if name[len("RKB_EV_"):] not in words:
            fail("header: %s is not an event entry word" % name)

    # the C compiler checks the header's syntax and the relations in regs_h_check.c
    compiler = shutil.which("cc")
    if compiler is None:
        fail("no C compiler to build %s" % STATIC_CHECK.name)
    else:
        with tempfile.TemporaryDirectory() as folder:
            result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror",
                                     "-I", str(header_path.parent), str(STATIC_CHECK), "-o",
                                     str(pathlib.Path(folder) / "regs_h_check")],
                                    capture_output=True, text=True, check=False)
            if result.returncode != 0:
                fail("%s does not build:\n%s" % (STATIC_CHECK.name, result.stderr))
            else:
                run = subprocess.run([str(pathlib.Path(folder) / "regs_h_check")],
                                     capture_output=True, text=True, check=False)
                if run.returncode != 0:
                    fail("%s exits with %d" % (STATIC_CHECK.name, run.returncode))

    # header registers and fields against the specification's, both ways
    header_registers = header_register_fields(objects, functions, groups, value, call)
    spec_fields = spec_register_fields(registers, rows_interrupts)
    for stem, fields in spec_fields.items():
        if stem in header_registers and header_registers[stem][1] != fields:
            fail("%s: specification fields %s, header fields %s" %
                 (stem, ranges_text(fields), ranges_text(header_registers[stem][1])))

    # header against the RTL map
    compare_rtl(regfile_path.read_text(), package_path.read_text(), header_registers, objects,
                value)

    summary = "%d registers, %d interrupt bits, %d event words checked" % (
        len(registers), len(spec_interrupts), len(words))
    return list(errors), summary


# register fields

# header count of each register range of the offset block
HEADER_RANGE_COUNTS = {"RKB_DEAD_MASK": "RKB_DEAD_MASK_WORDS", "RKB_PATTERN_ERR": "RKB_AFE_LANES"}

# field prefixes shared by several registers
FIELD_ALIASES = {"RKB_GROUP_DELAY": ["GROUP_DELAY2", "GROUP_DELAY4"],
                 "RKB_FRAME_LEN": ["FRAME_LEN", "FRAME_LEN_ACTIVE"],
                 "RKB_INT": ["INT_STATUS", "INT_ENABLE"]}

WHOLE_WORD = frozenset({(31, 0)})


def ranges_text(fields):
    return ", ".join("[%d:%d]" % field for field in sorted(fields, reverse=True)) or "none"


def mask_range(bits):
    """The (high, low) of a contiguous mask, None otherwise."""
    if bits <= 0:
        return None
    low = (bits & -bits).bit_length() - 1
    high = bits.bit_length() - 1
    return (high, low) if bits == mask(high, low) else None


def header_register_fields(objects, functions, groups, value, call):
    """Register stem to (offsets, fields) from the register part of the header."""
    registers = {}
    register_part = []
    for title, names in groups:
        if title.startswith("tables"):
            break
        register_part.append((title, names))
    if not register_part or len(register_part) == len(groups):
        fail("header: register part not found before the tables")

    for title, names in register_part:
        if not title.startswith("register offsets"):
            continue
        for name in names:
            if name in functions:
                if name not in HEADER_RANGE_COUNTS:
                    fail("header: register range %s has no count in this test" % name)
                    continue
                count = value(HEADER_RANGE_COUNTS[name])
                offsets = [call(name, index) for index in range(count or 0)]
            elif name in HEADER_RANGE_COUNTS.values():
                continue
            else:
                offsets = [value(name)]
            registers[name[len("RKB_"):]] = (offsets, set())

    for title, names in register_part:
        if title.startswith(("register offsets", "identification", "reset values")):
            continue
        for name in names:
            body = objects.get(name, "")
            if name.endswith("_MASK"):
                prefix = name[:-len("_MASK")]
            elif re.fullmatch(r"\(1u << \d+\)", body):
                prefix = name
            else:
                continue
            owners = next((stems for alias, stems in FIELD_ALIASES.items()
                           if prefix == alias or prefix.startswith(alias + "_")), None)
            if owners is None:
                matches = [stem for stem in registers
                           if prefix == "RKB_" + stem or prefix.startswith("RKB_" + stem + "_")]
                owners = [max(matches, key=len)] if matches else []
            if not owners:
                fail("header: %s is a field of no register" % name)
                continue
            field = mask_range(value(name) or 0)
            if field is None:
                fail("header: %s is not one contiguous field" % name)
                continue
            for stem in owners:
                if stem not in registers:
                    fail("header: %s belongs to %s, which has no offset" % (name, stem))
                    continue
                registers[stem][1].add(field)

    return {stem: (offsets, frozenset(fields) or WHOLE_WORD)
            for stem, (offsets, fields) in registers.items()}


def spec_register_fields(registers, interrupt_rows):
    """Register name to its fields in the specification, a whole word when none are listed."""
    interrupts = frozenset((int(bit), int(bit)) for bit, _, _ in interrupt_rows
                           if parse_number(bit) is not None)
    fields = {}
    for name, (_, _, _, fields_text) in registers.items():
        listed = frozenset((high, low) for high, low, _, _ in field_list(fields_text))
        if name.startswith("INT_"):
            listed = interrupts
        fields[name] = listed or WHOLE_WORD
    return fields


# RTL map

IRQ_REGISTERS = ("RegIntStatus", "RegIntEnable")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    # assertion macros name registers without decoding them
    return "\n".join(line for line in text.splitlines() if not line.lstrip().startswith("`"))


def clog2(number):
    return max(0, (number - 1).bit_length())


class Rtl:
    """Parameters, types and signals of the package and the register file."""

    def __init__(self, package, regfile):
        self.package = strip_comments(package)
        self.regfile = strip_comments(regfile)
        text = self.package + "\n" + self.regfile
        self.params = {}
        self.param_widths = {}
        for match in re.finditer(r"localparam\s+(int\s+unsigned|logic\s*(\[[^\]]*\])|\w+)\s+"
                                 r"(\w+)\s*(\[[^\]]*\])?\s*=\s*([^;]*);", text):
            self.params[match.group(3)] = match.group(5)
            if not match.group(4):
                self.param_widths[match.group(3)] = match.group(2)
        self.structs = {}
        for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;",
                                 self.package, re.S):
            members = {}
            for member in re.finditer(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;", match.group(1)):
                members[member.group(3)] = (member.group(1), member.group(2))
            self.structs[match.group(2)] = members
        self.local_tables = {}
        self.signals = {}
        for match in re.finditer(r"^\s*(?:input|output)?\s*(logic|\w+_t)\s*((?:\[[^\]]*\]\s*)*)"
                                 r"(\w+)\s*[,;]?\s*$", self.regfile, re.M):
            self.signals[match.group(3)] = (match.group(1), match.group(2))

    def evaluate(self, expression, depth=0):
        if depth > 20:
            raise ValueError("parameter nesting too deep in " + expression)
        text = expression.strip()
        text = re.sub(r"\b\d*'[dD]([0-9_]+)", lambda m: m.group(1).replace("_", ""), text)
        text = re.sub(r"\b\d*'[hH]([0-9A-Fa-f_]+)",
                      lambda m: str(int(m.group(1).replace("_", ""), 16)), text)
        text = re.sub(r"\$bits\((\w+)\)", lambda m: str(self.type_width(m.group(1))), text)
        text = text.replace("$clog2", "clog2")
        text = re.sub(r"\b([A-Za-z_]\w*)\b",
                      lambda m: m.group(1) if m.group(1) == "clog2" else
                      "(%d)" % self.evaluate(self.params[m.group(1)], depth + 1), text)
        if not re.fullmatch(r"(clog2|[\s0-9()+\-*/])*", text):
            raise ValueError("cannot evaluate " + expression)
        return int(eval(text.replace("/", "//"), {"__builtins__": {}, "clog2": clog2}))

    def dims(self, text):
        return [self.evaluate(high) - self.evaluate(low) + 1
                for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", text)]

    def type_width(self, type_name, dims_text=""):
        base = 1 if type_name == "logic" else None
        if type_name in self.structs:
            base = sum(self.type_width(kind, dims) for kind, dims in self.structs[type_name].values())
        if base is None:
            raise ValueError("unknown type " + type_name)
        for size in self.dims(dims_text):
            base *= size
        return base

    def width(self, operand):
        """Width of a signal, a selected element, a struct member or a parameter."""
        operand = operand.strip()
        member = re.fullmatch(r"(\w+)\.(\w+)", operand)
        if member:
            kind, _ = self.signals[member.group(1)]
            member_kind, member_dims = self.structs[kind][member.group(2)]
            return self.type_width(member_kind, member_dims)
        element = re.fullmatch(r"(\w+)\s*(\[.*\])?", operand, re.S)
        if not element:
            raise ValueError("cannot size " + operand)
        name = element.group(1)
        if name in self.signals:
            kind, dims_text = self.signals[name]
            sizes = self.dims(dims_text)
            if element.group(2):
                sizes = sizes[1:]
            width = self.type_width(kind)
            for size in sizes:
                width *= size
            return width
        if name in self.param_widths and not element.group(2):
            sizes = self.dims(self.param_widths[name] or "")
            return sizes[0] if sizes else 32
        raise ValueError("cannot size " + operand)


def split_top(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts]


def select_range(rtl, select):
    high, _, low = select[1:-1].partition(":")
    high = rtl.evaluate(high)
    return (high, rtl.evaluate(low) if low else high)


def read_fields(rtl, target, expression):
    """Fields driven onto reg_rdata by one assignment, and a constant value if it is one."""
    if target:
        return {select_range(rtl, target)}, None
    expression = expression.strip()
    if expression in ("'0", "0"):
        return set(), None
    cast = re.fullmatch(r"\w+'\((.*)\)", expression, re.S)
    if cast:
        expression = cast.group(1).strip()
    if expression in rtl.param_widths:
        return {(rtl.width(expression) - 1, 0)}, rtl.evaluate(rtl.params[expression])
    parts = split_top(expression[1:-1]) if expression.startswith("{") else [expression]
    fields, low = set(), 0
    for part in reversed(parts):
        zero = re.fullmatch(r"(\w+)'\(0\)", part)
        if zero:
            low += rtl.evaluate(zero.group(1))
            continue
        size = rtl.width(part)
        fields.add((low + size - 1, low))
        low += size
    return fields, None


def rtl_registers(rtl):
    """Offset to [RTL name, fields, constant value, reset value] from the register decode."""
    registers = {}
    decode = re.search(r"reg_hit\s*=\s*1'b1;(.*?)reg_hit\s*=\s*1'b0;", rtl.regfile, re.S)
    if not decode:
        fail("RTL: register read decode not found")
        return registers
    branches = list(re.finditer(r"if\s*\((.*?)\)\s*begin(.*?)\bend\b", decode.group(1), re.S))
    if not branches:
        fail("RTL: register read decode has no branches")
    names = {}
    for branch in branches:
        condition, body = branch.group(1), branch.group(2)
        single = re.fullmatch(r"\s*hit\(\s*word_addr\s*,\s*(\w+)\s*\)\s*", condition)
        ranged = re.fullmatch(r"\s*\(word_addr\s*>=\s*(\w+)\[[^\]]*\]\)\s*&&\s*\(word_addr\s*<"
                              r"\s*\1\[[^\]]*\]\s*\+\s*\w+'\((\w+)\)\)\s*", condition, re.S)
        if single:
            name, count = single.group(1), 1
        elif ranged:
            name, count = ranged.group(1), rtl.evaluate(ranged.group(2))
        else:
            fail("RTL: register decode condition not parsed: " + " ".join(condition.split()))
            continue
        if name not in rtl.params:
            fail("RTL: register decode names %s, which is no offset parameter" % name)
            continue
        if re.fullmatch(r"Table\w+Base", name):
            fields = set()
            for assignment in re.finditer(r"reg_rdata\s*(\[[^\]]*\])?\s*=\s*([^;]*);", body):
                fields |= read_fields(rtl, assignment.group(1), assignment.group(2))[0]
            rtl.local_tables[name] = [rtl.evaluate(rtl.params[name]), count, fields, set(), None]
            continue
        fields, constant = set(), None
        for assignment in re.finditer(r"reg_rdata\s*(\[[^\]]*\])?\s*=\s*([^;]*);", body):
            try:
                found, constant_value = read_fields(rtl, assignment.group(1), assignment.group(2))
            except (KeyError, ValueError) as error:
                fail("RTL: %s read not parsed: %s (%s)" % (name, assignment.group(0), error))
                continue
            fields |= found
            constant = constant_value if constant_value is not None else constant
        base = rtl.evaluate(rtl.params[name])
        names[name] = [base + 4 * index for index in range(count)]
        for index, offset in enumerate(names[name]):
            if offset in registers:
                fail("RTL: offset 0x%03X decoded twice" % offset)
            label = "%s+%d" % (name, 4 * index) if index else name
            registers[offset] = [label, set(fields), constant, 0]

    # write decode, each statement or block under write_done && hit(word_addr, Reg...)
    targets = {}
    for match in re.finditer(r"write_done\s*&&\s*hit\(\s*word_addr\s*,\s*(\w+)[^)]*\)",
                             rtl.regfile):
        name = match.group(1)
        rest = rtl.regfile[match.end():]
        if re.match(r"\s*\)\s*begin\b", rest):
            scope = rest[:re.search(r"\bend\b", rest).start()]
        else:
            scope = rest[:rest.index(";") + 1]
        if name not in names and name not in rtl.local_tables:
            fail("RTL: %s is written but not decoded" % name)
            continue
        fields = set()
        for select in re.finditer(r"pwdata_i\s*(\[[^\]]*\])?", scope):
            fields.add(select_range(rtl, select.group(1)) if select.group(1) else (31, 0))
        for target in re.finditer(r"(\w+)(?:\.\w+)?\s*(?:\[[^\]]*\])?\s*<=", scope):
            targets[target.group(1)] = name
        if name in rtl.local_tables:
            rtl.local_tables[name][3] |= fields
            continue
        for offset in names[name]:
            registers[offset][1] |= fields

    # interrupt registers carry one field per interrupt bit
    irq_bits = {select_range(rtl, "[%s]" % param) for param in rtl.params
                if re.fullmatch(r"Irq[A-Z]\w*", param)}
    for name in IRQ_REGISTERS:
        for offset in names.get(name, []):
            covered = set()
            for high, low in registers[offset][1]:
                covered |= set(range(low, high + 1))
            if covered != {bit for bit, _ in irq_bits}:
                fail("RTL: %s bits %s differ from the Irq bit numbers" % (name, sorted(covered)))
            registers[offset][1] = set(irq_bits)

    # reset values of the written flops
    for block in re.finditer(r"if\s*\(!rst_ni\)\s*begin(.*?)\bend\b", rtl.regfile, re.S):
        for assignment in re.finditer(r"(\w+)\s*<=\s*([^;]*);", block.group(1)):
            name = targets.get(assignment.group(1))
            if name is None or assignment.group(2).strip() == "'0":
                continue
            if name in rtl.local_tables:
                repeated = re.fullmatch(r"\{\s*\w+\s*\{\s*(\w+)\s*\}\s*\}",
                                        assignment.group(2).strip())
                text = repeated.group(1) if repeated else assignment.group(2)
                rtl.local_tables[name][4] = rtl.evaluate(text)
                continue
            for offset in names[name]:
                registers[offset][3] = rtl.evaluate(assignment.group(2))

    for param in rtl.params:
        if re.fullmatch(r"Reg[A-Z]\w*", param):
            offset = rtl.evaluate(rtl.params[param])
            if offset not in registers:
                fail("RTL: %s at 0x%03X is not decoded" % (param, offset))
    return registers


def rtl_tables(rtl):
    """Table name to base from the register file's table windows."""
    bases = re.search(r"TableBase\s*\[\w+\]\s*=\s*'\{(.*?)\}", rtl.regfile, re.S)
    ids = re.search(r"TableIds\s*\[\w+\]\s*=\s*'\{(.*?)\}", rtl.regfile, re.S)
    if not bases or not ids:
        fail("RTL: table windows not found")
        return {}
    bases = split_top(bases.group(1))
    ids = split_top(ids.group(1))
    if len(bases) != len(ids):
        fail("RTL: %d table bases and %d table names" % (len(bases), len(ids)))
    tables = {snake(name[len("Table"):]): rtl.evaluate(rtl.params[base])
              for name, base in zip(ids, bases)}
    for name, (base, _, _, _, _) in rtl.local_tables.items():
        tables[snake(name[len("Table"):-len("Base")])] = base
    return tables


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def compare_rtl(regfile, package, header_registers, objects, value):
    try:
        rtl = Rtl(package, regfile)
        registers = rtl_registers(rtl)
        tables = rtl_tables(rtl)
    except (KeyError, ValueError, AttributeError, SyntaxError) as error:
        fail("RTL: register file map not parsed: %r" % error)
        return

    # registers both ways, matched by offset
    header_offsets = {}
    for stem, (offsets, fields) in header_registers.items():
        for offset in offsets:
            header_offsets[offset] = (stem, fields)
    for offset, (name, fields, constant, reset) in sorted(registers.items()):
        if offset not in header_offsets:
            fail("RTL: %s at 0x%03X has no register in the header" % (name, offset))
            continue
        stem, header_fields = header_offsets[offset]
        if not fields:
            fail("RTL: %s at 0x%03X has no field" % (name, offset))
        for field in sorted(fields - header_fields, reverse=True):
            fail("RTL: %s field [%d:%d] is not a field of RKB_%s in the header" %
                 (name, field[0], field[1], stem))
        for field in sorted(header_fields - fields, reverse=True):
            fail("header: RKB_%s field [%d:%d] is not a field of %s in the RTL" %
                 (stem, field[0], field[1], name))
        if constant is not None and value("RKB_%s_VALUE" % stem) != constant:
            fail("RTL: %s reads 0x%08X, header RKB_%s_VALUE" % (name, constant, stem))
        reset_name = "RKB_%s_RESET" % stem
        if reset and reset_name not in objects:
            fail("RTL: %s resets to %d, header has no %s" % (name, reset, reset_name))
        elif reset and value(reset_name) != reset:
            fail("RTL: %s resets to %d, header %s = %s" % (name, reset, reset_name,
                                                         objects[reset_name]))
        elif not reset and reset_name in objects:
            fail("header: %s, %s resets to zero in the RTL" % (reset_name, name))
    for offset, (stem, _) in sorted(header_offsets.items()):
        if offset not in registers:
            fail("header: RKB_%s at 0x%03X is not a register of the RTL" % (stem, offset))

    # tables held in the register file
    for name, (base, count, read, written, reset) in rtl.local_tables.items():
        stem = snake(name[len("Table"):-len("Base")])
        if stem not in REGFILE_TABLES:
            fail("RTL: register file holds table %s, which this test does not know" % stem)
            continue
        header_mask = value("RKB_%s_MASK" % stem) or 0
        for kind, fields in (("reads", read), ("writes", written)):
            got = 0
            for high, low in fields:
                got |= mask(high, low)
            if got != header_mask:
                fail("RTL: table %s %s 0x%08X, header RKB_%s_MASK = 0x%08X" %
                     (stem, kind, got, stem, header_mask))
        if value("RKB_%s_COUNT" % stem) != count:
            fail("RTL: table %s has %d words, header RKB_%s_COUNT" % (stem, count, stem))
        if reset is None or value(REGFILE_TABLES[stem]) != reset:
            fail("RTL: table %s resets to %s, header %s" % (stem, reset, REGFILE_TABLES[stem]))

    # table windows both ways
    for name, base in tables.items():
        if "RKB_%s_BASE" % name not in objects:
            fail("RTL: table %s has no RKB_%s_BASE in the header" % (name, name))
        elif value("RKB_%s_BASE" % name) != base:
            fail("RTL: table %s at 0x%04X, header RKB_%s_BASE" % (name, base, name))
    for name in objects:
        stem = re.fullmatch(r"RKB_(\w+)_BASE", name)
        if stem and stem.group(1) not in tables:
            fail("header: %s is not a table window of the RTL" % name)


def event_words(spec):
    block = section(spec, "Event entry", "~")
    words = {}
    for number, name, fields in grid_rows(block):
        words[name] = (int(number), fields)
    return words



# each kind of difference applied to copies: edits as (file, old text, new text), and the
# message the check must give
MUTATIONS = [
    ("header lacks a register of the map",
     [("header", "#define RKB_TGC_DELAY             0x02Cu\n", "")],
     "RTL: RegTgcDelay at 0x02C has no register in the header"),
    ("header lacks a field of the map",
     [("header", "#define RKB_CTRL_ROLE_SHIFT       2u\n"
                 "#define RKB_CTRL_ROLE_MASK        0x0000000Cu\n", "")],
     "RTL: RegCtrl field [3:2] is not a field of RKB_CTRL in the header"),
    ("header has a register the map lacks",
     [("header", "#define RKB_CASCADE_ERROR_COUNT   0x0B0u\n",
       "#define RKB_CASCADE_ERROR_COUNT   0x0B0u\n#define RKB_SPARE                 0x0B4u\n")],
     "header: RKB_SPARE at 0x0B4 is not a register of the RTL"),
    ("header has a field the map lacks",
     [("header", "#define RKB_STATUS_DMA_BUSY       (1u << 5)\n",
       "#define RKB_STATUS_DMA_BUSY       (1u << 5)\n#define RKB_STATUS_SPARE          (1u << 6)\n")],
     "header: RKB_STATUS field [6:6] is not a field of RegStatus in the RTL"),
    ("RTL has a register the header lacks",
     [("package", "  localparam logic [ApbAddrW-1:0] RegPatternError0 = 16'h00C0;\n",
       "  localparam logic [ApbAddrW-1:0] RegPatternError0 = 16'h00C0;\n"
       "  localparam logic [ApbAddrW-1:0] RegSpare = 16'h00B4;\n"),
      ("regfile", "    end else if (hit(word_addr, RegRingRead)) begin\n",
       "    end else if (hit(word_addr, RegSpare)) begin\n      reg_rdata = 32'(tr_lead_q);\n"
       "    end else if (hit(word_addr, RegRingRead)) begin\n")],
     "RTL: RegSpare at 0x0B4 has no register in the header"),
    ("RTL names a register offset it does not decode",
     [("package", "  localparam logic [ApbAddrW-1:0] RegPatternError0 = 16'h00C0;\n",
       "  localparam logic [ApbAddrW-1:0] RegPatternError0 = 16'h00C0;\n"
       "  localparam logic [ApbAddrW-1:0] RegSpare = 16'h00B4;\n")],
     "RTL: RegSpare at 0x0B4 is not decoded"),
    ("RTL reads a field the header lacks",
     [("regfile", "      reg_rdata[5]     = dma_busy_i;\n",
       "      reg_rdata[5]     = dma_busy_i;\n      reg_rdata[6]     = dma_busy_i;\n")],
     "RTL: RegStatus field [6:6] is not a field of RKB_STATUS in the header"),
    ("RTL writes a field the header lacks",
     [("regfile", "        role_q        <= pwdata_i[3:2];\n",
       "        role_q        <= pwdata_i[4:2];\n")],
     "RTL: RegCtrl field [4:2] is not a field of RKB_CTRL in the header"),
    ("RTL lacks a field of the header",
     [("regfile", "      reg_rdata[4]     = status_i.dma_stopped;\n", "")],
     "header: RKB_STATUS field [4:4] is not a field of RegStatus in the RTL"),
    ("specification has a register the header lacks",
     [("spec", "0x0C0      PATTERN_ERR0..15",
       "0x0B4      SPARE                 RW     0             [7:0] spare.\n"
       "0x0C0      PATTERN_ERR0..15")],
     "header: RKB_SPARE is missing"),
    ("specification has a field the header lacks",
     [("spec", "[23:16] firing in flight.", "[23:16] firing in flight, [24] spare.")],
     "STATUS: field [24:24] spare has no header name in this test"),
    ("header has another reset of a table held in the register file",
     [("header", "#define RKB_LINE_WEIGHT_ONE       32768u\n",
       "#define RKB_LINE_WEIGHT_ONE       16384u\n")],
     "RTL: table LINE_WEIGHT resets to 32768, header RKB_LINE_WEIGHT_ONE"),
    ("RTL stores a wider field of a table held in the register file",
     [("regfile", "          line_weight_q[l] <= (pwdata_i[LineWeightW-1:0] > LineWeightOne)\n",
       "          line_weight_q[l] <= (pwdata_i[LineWeightW:0] > LineWeightOne)\n")],
     "RTL: table LINE_WEIGHT writes 0x0001FFFF, header RKB_LINE_WEIGHT_MASK = 0x0000FFFF"),
]


def self_test():
    """Messages for each mutation that passes the check, misses its message or does not apply."""
    products = {"spec": SPEC, "header": HEADER, "regfile": REGFILE, "package": PACKAGE}
    problems = []
    with tempfile.TemporaryDirectory() as folder:
        for number, (title, edits, expected) in enumerate(MUTATIONS):
            copies = {}
            for key, path in products.items():
                copies[key] = pathlib.Path(folder) / str(number) / path.name
                copies[key].parent.mkdir(parents=True, exist_ok=True)
                copies[key].write_text(path.read_text())
            applied = True
            for kind, old, new in edits:
                text = copies[kind].read_text()
                if text.count(old) != 1:
                    problems.append("mutation %d (%s) does not apply to %s" %
                                    (number, title, products[kind].name))
                    applied = False
                    break
                copies[kind].write_text(text.replace(old, new))
            if not applied:
                continue
            found, _ = check(copies["spec"], copies["header"], copies["regfile"],
                             copies["package"])
            if not found:
                problems.append("mutation %d (%s) passes the check" % (number, title))
            elif expected not in found:
                problems.append("mutation %d (%s) fails without the message: %s" %
                                (number, title, expected))
            else:
                print("mutation %d, %s: %d errors, including: %s" %
                      (number, title, len(found), expected))
    return problems


def main():
    problems = self_test()
    found, summary = check(SPEC, HEADER, REGFILE, PACKAGE)
    for message in found:
        print("ERROR: " + message)
    for message in problems:
        print("ERROR: self-test: " + message)
    print("%s, %d errors, %d of %d mutations failed the check" %
          (summary, len(found), len(MUTATIONS) - len(problems), len(MUTATIONS)))
    if found or problems:
        return 1
    print("TEST PASSED")
    return 0

if __name__ == "__main__":
    sys.exit(main())
