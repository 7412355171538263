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
                "reserved": None},
    "EV_TIMING": {"first due sample d_0": "RKB_EV_FIRST_SAMPLE",
                  "depth count": "RKB_EV_DEPTH_COUNT"},
    "EV_STEER": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_ORIGIN_STEP": {"z step": "RKB_EV_STEP_Z", "x step": "RKB_EV_STEP_X"},
    "EV_DIRECTION": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_DIRECTION_STEP": {"cos": "RKB_EV_COS", "sin": "RKB_EV_SIN"},
    "EV_APERTURE": {"F-number": "RKB_EV_FNUM", "first transmit element": "RKB_EV_TX_FIRST",
                    "last transmit element": "RKB_EV_TX_LAST"},
    "EV_DIRECTIVITY": {"cosine of the directivity cutoff": "RKB_EV_CUTOFF"},
    "EV_ANGLE": {"angle tag for the record header": "RKB_EV_ANGLE"},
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
          "FIR": "RKB_FIR", "CHANNEL": "RKB_CHANNEL", "MAP": "RKB_MAP"}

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


def main():
    spec = SPEC.read_text()
    header = HEADER.read_text()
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
            text = event_words().get(owner[3:], ("", ""))[1]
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
    rows = grid_rows(register_block[register_block.find("Interrupt bits"):])
    all_bits = 0
    spec_interrupts = set()
    for bit_text, name, _ in rows:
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

    # event entry words and their fields
    words = event_words()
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
                                     "-I", str(HEADER.parent), str(STATIC_CHECK), "-o",
                                     str(pathlib.Path(folder) / "regs_h_check")],
                                    capture_output=True, text=True, check=False)
            if result.returncode != 0:
                fail("%s does not build:\n%s" % (STATIC_CHECK.name, result.stderr))
            else:
                run = subprocess.run([str(pathlib.Path(folder) / "regs_h_check")],
                                     capture_output=True, text=True, check=False)
                if run.returncode != 0:
                    fail("%s exits with %d" % (STATIC_CHECK.name, run.returncode))

    checked = len(registers)
    for message in errors:
        print("ERROR: " + message)
    print("%d registers, %d interrupt bits, %d event words checked, %d errors" %
          (checked, len(spec_interrupts), len(words), len(errors)))
    if errors:
        return 1
    print("TEST PASSED")
    return 0


def event_words():
    block = section(SPEC.read_text(), "Event entry", "~")
    words = {}
    for number, name, fields in grid_rows(block):
        words[name] = (int(number), fields)
    return words


if __name__ == "__main__":
    sys.exit(main())
