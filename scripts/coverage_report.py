#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import pathlib
import re
import sys

TARGET = 90.0
COVERAGE_DIR = pathlib.Path("dv/coverage")
EXCLUSIONS = COVERAGE_DIR / "exclusions.txt"
SHORTFALLS = COVERAGE_DIR / "known_shortfalls.txt"
UNREACHABLE_BINS = COVERAGE_DIR / "unreachable_bins.txt"
UNHIT_BINS = COVERAGE_DIR / "unhit_bins.txt"
COVER_MODULE = pathlib.Path("dv/common/rkb_dv_cover.sv")
POINT = re.compile(r"^C '(.*)' (\d+)$")


class FormatError(Exception):
    pass


def content_lines(path):
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if text and not text.startswith("#"):
            yield number, text


def parse_points(path):
    code = collections.Counter()
    bins = collections.Counter()
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = POINT.match(text)
        if not match:
            raise FormatError(f"{path}:{number}: not a coverage point")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        page = fields.get("page", "").split("/")
        if page[0] == "v_covergroup":
            if page[1].startswith("cov_"):
                bins[fields["h"]] += count
        elif page[0] == "v_user":
            if fields.get("o", "").startswith("cov_"):
                bins[fields["o"]] += count
        elif page[0] in ("v_line", "v_branch") and fields.get("f", "").startswith("rtl/"):
            # points are summed over instances and tests
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), page[0][2:], fields.get("o", ""))
            code[key] += count
    return code, bins


# the kind may name one point of the line, as branch:if for the then-branch alone; the
# line is given by number or by text in double quotes that occurs on exactly one line
EXCLUSION = re.compile(r'^(\S+?):(?:(\d+)|"([^"]+)")\s+(\S+)\s+(.*\S)$')


def locate(file_name, text, number):
    try:
        lines = pathlib.Path(file_name).read_text().splitlines()
    except OSError as error:
        raise FormatError(f"{EXCLUSIONS}:{number}: {error}") from error
    found = [index for index, line in enumerate(lines, 1) if text in line]
    if len(found) != 1:
        raise FormatError(f'{EXCLUSIONS}:{number}: "{text}" is on {len(found)} lines of {file_name}, '
                          "not exactly one")
    return found[0]


def parse_exclusions():
    exclusions = {}
    for number, text in content_lines(EXCLUSIONS):
        match = EXCLUSION.match(text)
        kind, _, label = match.group(4).partition(":") if match else ("", "", "")
        if not match or kind not in ("line", "branch"):
            raise FormatError(f"{EXCLUSIONS}:{number}: expected "
                              "'file:line|\"text\" line|branch[:label] reason'")
        file_name = match.group(1)
        if match.group(2) is not None:
            line = int(match.group(2))
        else:
            line = locate(file_name, match.group(3), number)
        exclusions[(file_name, line, kind, label or None)] = match.group(5)
    return exclusions


def parse_shortfalls():
    shortfalls = {}
    if not SHORTFALLS.exists():
        return shortfalls
    for number, text in content_lines(SHORTFALLS):
        parts = text.split(None, 3)
        try:
            lines_figure, branches_figure = float(parts[1]), float(parts[2])
        except (IndexError, ValueError):
            parts = []
        if len(parts) < 4:
            raise FormatError(f"{SHORTFALLS}:{number}: expected 'unit lines% branches% reason'")
        shortfalls[parts[0]] = (lines_figure, branches_figure, parts[3])
    return shortfalls


def parse_patterns(path):
    patterns = []
    for number, text in content_lines(path):
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise FormatError(f"{path}:{number}: expected 'bin-pattern reason'")
        patterns.append((parts[0], parts[1]))
    return patterns


def unit_of(file_name):
    parts = pathlib.PurePosixPath(file_name).parts
    if len(parts) == 2:
        return pathlib.PurePosixPath(parts[1]).stem
    return parts[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_section(code, exclusions, shortfalls, out):
    failures = []
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    used = set()
    excluded_hit = []
    for (file_name, line, column, kind, label), count in sorted(code.items()):
        key = next((key for key in ((file_name, line, kind, label), (file_name, line, kind, None))
                    if key in exclusions), None)
        if key is not None:
            used.add(key)
            if count:
                excluded_hit.append(f"{file_name}:{line} {kind} {label}")
            continue
        row = table[unit_of(file_name)][kind]
        row[1] += 1
        if count:
            row[0] += 1
        else:
            missed.append(f"{file_name}:{line}:{column} {kind} {label}")

    if not table:
        failures.append("no rtl line or branch point in the merged data")

    out.append(f"{'unit':<12} {'lines':>20} {'branches':>20}  result")
    for unit in sorted(table):
        lines = table[unit]["line"]
        branches = table[unit]["branch"]
        line_figure = percent(*lines)
        branch_figure = percent(*branches)
        below = line_figure < TARGET or branch_figure < TARGET
        if unit in shortfalls:
            listed_lines, listed_branches, reason = shortfalls[unit]
            if round(line_figure, 1) < listed_lines or round(branch_figure, 1) < listed_branches:
                result = f"below its listed {listed_lines:.1f}% / {listed_branches:.1f}%"
                failures.append(f"{unit} {result}")
            elif below:
                result = f"known shortfall: {reason}"
            else:
                result = f"meets {TARGET:.0f}% now, remove it from {SHORTFALLS}"
        elif below:
            result = f"below {TARGET:.0f}%"
            failures.append(f"{unit} {result}")
        else:
            result = "ok"
        out.append(f"{unit:<12} {lines[0]:>6}/{lines[1]:<6} {line_figure:5.1f}% "
                   f"{branches[0]:>6}/{branches[1]:<6} {branch_figure:5.1f}%  {result}")
    units = {unit_of(path.as_posix()) for path in pathlib.Path("rtl").rglob("*.sv")}
    for unit in sorted(units - set(table)):
        if unit in shortfalls:
            out.append(f"{unit:<12} no line or branch point, known shortfall: {shortfalls[unit][2]}")
            continue
        out.append(f"{unit:<12} no line or branch point, no test elaborates it")
        failures.append(f"{unit} has no coverage points")
    for unit in sorted(set(shortfalls) - units):
        out.append(f"note: {SHORTFALLS} lists {unit}, which is not a unit")
    out.append("")

    # an exclusion in a file that no test elaborated is neither used nor stale
    measured = {key[0] for key in code}
    stale = sorted((key for key in set(exclusions) - used if key[0] in measured),
                   key=lambda key: (key[0], key[1], key[2], key[3] or ""))
    out.append(f"exclusions applied: {len(used)} of {len(exclusions)}")
    for file_name, line, kind, label in stale:
        point = kind if label is None else f"{kind} {label}"
        out.append(f"  no {point} point at {file_name}:{line}, remove the exclusion")
    for text in excluded_hit:
        out.append(f"  excluded but hit: {text}")
        failures.append(f"excluded point hit: {text}")
    out.append("")
    return failures, missed


def bins_section(bins, out):
    failures = []
    cover_module = COVER_MODULE.exists()
    unreachable = []
    unhit = []
    if UNREACHABLE_BINS.exists():
        try:
            unreachable = parse_patterns(UNREACHABLE_BINS)
        except FormatError as error:
            failures.append(str(error))
    elif cover_module:
        failures.append(f"{UNREACHABLE_BINS} is missing")
    if UNHIT_BINS.exists():
        try:
            unhit = parse_patterns(UNHIT_BINS)
        except FormatError as error:
            failures.append(str(error))

    if not bins:
        out.append("functional cover points: none found")
        if cover_module:
            failures.append(f"no cov_ cover point in the merged data, although {COVER_MODULE} exists")
        out.append("")
        return failures

    def listed(name, patterns):
        return next((reason for pattern, reason in patterns if fnmatch.fnmatchcase(name, pattern)), None)

    hit = sum(1 for count in bins.values() if count)
    out.append(f"functional cover points: {hit} of {len(bins)} bins hit")
    width = max(len(name) for name in bins)
    used_patterns = set()
    for name in sorted(bins):
        count = bins[name]
        unreachable_reason = listed(name, unreachable)
        unhit_reason = listed(name, unhit)
        for pattern, _ in unreachable + unhit:
            if fnmatch.fnmatchcase(name, pattern):
                used_patterns.add(pattern)
        if unreachable_reason is not None:
            if count:
                result = "hit, but listed as unreachable"
                failures.append(f"{name} hit {count} times, but {UNREACHABLE_BINS} lists it")
            else:
                result = f"unreachable: {unreachable_reason}"
        elif count:
            result = "" if unhit_reason is None else f"hit now, remove it from {UNHIT_BINS}"
        elif unhit_reason is not None:
            result = f"known shortfall: {unhit_reason}"
        else:
            result = "never hit"
            failures.append(f"{name} never hit")
        out.append(f"  {name:<{width}} {count:>10}  {result}".rstrip())
    for pattern, _ in unreachable + unhit:
        if pattern not in used_patterns:
            out.append(f"  note: pattern {pattern} matches no bin")
    out.append("")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("runs")
    parser.add_argument("report")
    options = parser.parse_args()

    out = ["Verilator line, branch and functional coverage, make coverage", ""]
    failures = []
    try:
        code, bins = parse_points(options.data)
        exclusions = parse_exclusions()
        shortfalls = parse_shortfalls()
    except (FormatError, OSError, KeyError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    code_failures, missed = code_section(code, exclusions, shortfalls, out)
    failures += code_failures
    failures += bins_section(bins, out)

    out.append("runs merged")
    out.extend("  " + text for text in pathlib.Path(options.runs).read_text().splitlines())
    out.append("")

    if failures:
        out.append(f"failures ({len(failures)})")
        out.extend("  " + text for text in failures)
    else:
        out.append("failures (0)")
    out.append("")

    pathlib.Path(options.report).write_text("\n".join(out + [f"not hit ({len(missed)})"]
                                                      + ["  " + text for text in missed]) + "\n")
    print("\n".join(out))
    print(f"lines and branches not hit: {len(missed)}, listed in {options.report}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
