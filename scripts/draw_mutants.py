#!/usr/bin/env python3
"""Draw mutant lines across the units and append them to dv/mutants/mutants.tsv.

Lines are drawn once with shuf from a fixed random source. Later draws only add rows.
"""

import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")

# unit: (class, test that must catch its faults, files)
UNITS = {
    "regfile": ("control", "tb_regfile", ["rtl/control/rkb_regfile.sv"]),
    "event_seq": ("control", "tb_event_seq", ["rtl/control/rkb_event_seq.sv", "rtl/control/rkb_*.sv"]),
    "tx_seq": ("control", "tb_tx_seq", ["rtl/transmit/rkb_tx_*.sv"]),
    "out_dma": ("control", "tb_out_dma", ["rtl/dma/rkb_*.sv"]),
    "compound_buf": ("control", "tb_compound_buf", ["rtl/compound/rkb_*.sv"]),
    "afe_ingress": ("datapath", "tb_afe_ingress", ["rtl/ingress/rkb_*.sv"]),
    "iq_demod": ("datapath", "tb_iq_demod", ["rtl/demod/rkb_*.sv"]),
    "chan_buffer": ("datapath", "tb_chan_buffer", ["rtl/buffer/rkb_*.sv"]),
    "delay_gen": ("datapath", "tb_delay_gen", ["rtl/delay/rkb_*.sv"]),
    "apod_gen": ("datapath", "tb_apod_gen", ["rtl/apod/rkb_*.sv"]),
    "lane_array": ("datapath", "tb_bf_lane", ["rtl/lane/rkb_*.sv"]),
    "summation": ("datapath", "tb_summation", ["rtl/summation/rkb_*.sv"]),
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


def candidate_lines(files):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "RKB_ASSERT" in text or "RKB_COVER" in text or "RKB_ASSUME" in text:
                continue
            if EXCLUDE.match(text):
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                rows.append((str(path), number, text))
    return rows


def expand(globs):
    files = []
    for pattern in globs:
        files.extend(sorted(pathlib.Path(".").glob(pattern)))
    seen = []
    for path in files:
        if path not in seen and "tables_pkg" not in path.name and "defaults" not in path.name:
            seen.append(path)
    return seen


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
    units = sys.argv[1:] or list(UNITS)
    per_class = {"control": 15, "datapath": 15}
    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[2:] if line.strip()]
    taken = {(row[3], row[4]) for row in existing}
    next_id = len(existing)

    rows = []
    for unit_class, total in per_class.items():
        members = [unit for unit in units if UNITS[unit][0] == unit_class]
        if not members:
            continue
        pool = []
        for unit in members:
            for path, number, text in candidate_lines(expand(UNITS[unit][2])):
                if (path, str(number)) not in taken:
                    pool.append("%s\t%s\t%d" % (unit, path, number))
        for entry in shuffle(pool, total, "rankinite-%s" % unit_class):
            unit, path, number = entry.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            operator, mutated = mutate(text)
            if operator is None:
                continue
            rows.append([unit, unit_class, path, number, operator, text.strip(), mutated.strip(), UNITS[unit][1]])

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
