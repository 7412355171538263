#!/usr/bin/env python3
import collections
import pathlib
import re
import sys

TARGET = 90.0


def parse_points(path):
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in pathlib.Path(path).read_text().splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        page = fields.get("page", "").split("/")[0]
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), page,
               fields.get("o", ""), fields.get("h", "") if page == "v_user" else "")
        points[key] += int(match.group(2))
    return points


def parse_exclusions(path):
    exclusions = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        location, kind = parts[0], parts[1] if len(parts) > 1 else ""
        if len(parts) < 3 or ":" not in location or kind not in ("line", "branch"):
            raise SystemExit(f"{path}:{number}: expected 'file:line line|branch reason'")
        file_name, line = location.rsplit(":", 1)
        exclusions.append((file_name, int(line), "v_" + kind, parts[2]))
    return exclusions


def unit_of(file_name):
    parts = pathlib.PurePosixPath(file_name).parts
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    data, exclusion_file, runs_file, report_file = sys.argv[1:5]
    points = parse_points(data)
    exclusions = parse_exclusions(exclusion_file)
    excluded = {(f, l, k) for f, l, k, _ in exclusions}

    # rtl points only, summed over tests and instances
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    used_exclusions = set()
    cover_points = []
    for (file_name, line, column, page, kind, hier), count in sorted(points.items()):
        if page == "v_user":
            cover_points.append((file_name, line, hier, count))
            continue
        if not file_name.startswith("rtl/") or page not in ("v_line", "v_branch"):
            continue
        if (file_name, line, page) in excluded:
            used_exclusions.add((file_name, line, page))
            continue
        row = table[unit_of(file_name)]
        offset = 0 if page == "v_line" else 2
        row[offset + 1] += 1
        if count > 0:
            row[offset] += 1
        else:
            missed.append(f"{file_name}:{line} {page[2:]} {kind}")

    measured = {pathlib.Path(f).as_posix() for f, *_ in points if f.startswith("rtl/")}
    listed = sorted(str(p) for p in pathlib.Path("rtl").rglob("*.sv"))
    unmeasured = [f for f in listed if f not in measured]

    lines = ["Verilator line and branch coverage of rtl/, make coverage", ""]
    lines.append(f"{'unit':<12} {'lines':>18} {'branches':>18}")
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        lines.append(f"{unit:<12} {row[0]:>6}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
                     f"{row[2]:>6}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    lines.append(f"{'total':<12} {total[0]:>6}/{total[1]:<5} {line_total:5.1f}% "
                 f"{total[2]:>6}/{total[3]:<5} {branch_total:5.1f}%")
    lines.append("")

    hit = sum(1 for *_, count in cover_points if count > 0)
    lines.append(f"cover points: {hit} of {len(cover_points)} hit")
    for file_name, line, hier, count in cover_points:
        lines.append(f"  {file_name}:{line} {hier} {count}")
    lines.append("")

    lines.append(f"exclusions applied: {len(used_exclusions)} of {len(exclusions)}")
    stale = [e for e in exclusions if (e[0], e[1], e[2]) not in used_exclusions]
    for file_name, line, kind, reason in stale:
        lines.append(f"  unused exclusion {file_name}:{line} {kind[2:]}")
    lines.append("")

    lines.append("tests")
    lines.extend("  " + text for text in pathlib.Path(runs_file).read_text().splitlines())
    lines.append("")

    if unmeasured:
        lines.append("rtl files without coverage points")
        lines.extend("  " + f for f in unmeasured)
        lines.append("")

    lines.append(f"not hit ({len(missed)})")
    lines.extend("  " + text for text in missed)

    pathlib.Path(report_file).write_text("\n".join(lines) + "\n")

    failed = False
    if total[1] == 0 or total[3] == 0:
        print("coverage: no rtl line or branch points found")
        failed = True
    if line_total < TARGET or branch_total < TARGET:
        print(f"coverage: total below {TARGET:.0f}% "
              f"(lines {line_total:.1f}%, branches {branch_total:.1f}%)")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
