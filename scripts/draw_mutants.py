#!/usr/bin/env python3
"""Draw mutant lines across the units and append them to dv/mutants/mutants.tsv.

Lines are drawn once with shuf from a fixed random source. Later draws only add rows.
Arguments name the units to draw from (all by default), and --count N draws N rows
per class instead of 15. --since REV draws only from lines added or changed since the
revision REV.
"""

import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")

# unit: (class, files with the test that must catch their faults)
UNITS = {
    "regfile": ("control", [("rtl/control/rkb_regfile.sv", "regfile")]),
    "event_seq": ("control", [("rtl/control/rkb_event_seq.sv", "event_seq"),
                              ("rtl/control/rkb_event_fsm.sv", "event_seq"),
                              ("rtl/control/rkb_cascade_link.sv", "event_seq"),
                              ("rtl/control/rkb_event_table.sv", "event_seq"),
                              ("rtl/control/rkb_trigger.sv", "event_seq"),
                              ("rtl/control/rkb_rx_timeline.sv", "event_seq")]),
    "tx_seq": ("control", [("rtl/transmit/rkb_tx_*.sv", "tx_seq")]),
    "out_dma": ("control", [("rtl/dma/rkb_*.sv", "out_dma")]),
    "compound_buf": ("control", [("rtl/compound/rkb_*.sv", "compound_buf")]),
    "afe_ingress": ("datapath", [("rtl/ingress/rkb_afe_ingress.sv", "ingress_crossing"),
                                 ("rtl/ingress/rkb_ingress_tables.sv", "ingress_datapath"),
                                 ("rtl/ingress/rkb_pattern_check.sv", "ingress_datapath")]),
    "iq_demod": ("datapath", [("rtl/demod/rkb_*.sv", "iq_demod")]),
    "chan_buffer": ("datapath", [("rtl/buffer/rkb_*.sv", "chan_buffer")]),
    "delay_gen": ("datapath", [("rtl/delay/rkb_*.sv", "delay_gen")]),
    "apod_gen": ("datapath", [("rtl/apod/rkb_*.sv", "apod_gen")]),
    "lane_array": ("datapath", [("rtl/lane/rkb_bf_lane.sv", "bf_lane"),
                                ("rtl/lane/rkb_lane_array.sv", "lane_array")]),
    "summation": ("datapath", [("rtl/summation/rkb_*.sv", "summation")]),
}

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])\s<\s(?!=)", " <= "),
    ("gt_to_ge", r"(?<![>=-])\s>\s(?!=)", " >= "),
    ("ge_to_gt", r"\s>=\s", " > "),
    ("plus_to_minus", r"(?<![+])\s\+\s(?![+])", " - "),
    ("minus_to_plus", r"(?<![-])\s-\s(?![-])", " + "),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
]

EXCLUDE = re.compile(r"^\s*(//|`|localparam|parameter|typedef|import|module|input|output|endmodule)")


def changed_lines(path, since):
    """Line numbers of the file that git diff shows as added or changed since the revision."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], capture_output=True,
                            text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def candidate_lines(files, since=None):
    rows = []
    for path, test in files:
        changed = changed_lines(path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if changed is not None and number not in changed:
                continue
            if "RKB_ASSERT" in text or "RKB_COVER" in text or "RKB_ASSUME" in text:
                continue
            if EXCLUDE.match(text):
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                rows.append((str(path), number, test))
    return rows


def expand(entries):
    files = []
    for pattern, test in entries:
        for path in sorted(pathlib.Path(".").glob(pattern)):
            if "tables_pkg" in path.name or "defaults" in path.name or path.suffix != ".sv":
                continue
            if path not in [known for known, _ in files]:
                files.append((path, test))
    return files


def shuffle(lines, count, seed):
    text = "\n".join(lines) + "\n"
    command = "shuf -n %d --random-source=<(yes %s)" % (count, seed)
    result = subprocess.run(["bash", "-c", command], input=text, capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def main():
    arguments = sys.argv[1:]
    count = None
    if "--count" in arguments:
        position = arguments.index("--count")
        count = int(arguments[position + 1])
        del arguments[position:position + 2]
    since = None
    if "--since" in arguments:
        position = arguments.index("--since")
        since = arguments[position + 1]
        del arguments[position:position + 2]
    units = arguments or list(UNITS)
    per_class = {"control": count or 15, "datapath": count or 15}
    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[2:] if line.strip()]
    # a row's line number goes stale when its file changes, so its text counts as taken too
    taken = {(row[3], row[4]) for row in existing}
    taken_text = {(row[3], row[6]) for row in existing}
    # ids of rows that left the table are not given again
    next_id = max((int(row[0][1:]) for row in existing), default=-1) + 1

    rows = []
    for unit_class, total in per_class.items():
        members = [unit for unit in units if UNITS[unit][0] == unit_class]
        if not members:
            continue
        pool = []
        for unit in members:
            for path, number, test in candidate_lines(expand(UNITS[unit][1]), since):
                text = pathlib.Path(path).read_text().splitlines()[number - 1].strip()
                if (path, str(number)) not in taken and (path, text) not in taken_text:
                    pool.append("%s\t%s\t%d\t%s" % (unit, path, number, test))
        for entry in shuffle(pool, total, "rankinite-%s" % unit_class):
            unit, path, number, test = entry.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            operator, mutated = mutate(text)
            if operator is None:
                continue
            rows.append([unit, unit_class, path, number, operator, text.strip(), mutated.strip(), test])

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    header = [
        "# deliberate test bugs: each row is applied by make mutants to a copy of the RTL, never to the product",
        "id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest",
    ]
    body = ["\t".join(row) for row in existing]
    for row in rows:
        body.append("\t".join(["m%02d" % next_id] + row))
        next_id += 1
    TABLE.write_text("\n".join(header + body) + "\n")


if __name__ == "__main__":
    main()
