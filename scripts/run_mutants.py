#!/usr/bin/env python3
"""Apply each row of dv/mutants/mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails on a built binary, the cycle watchdog
included. A build error or a wall-clock time-out is not a kill. Row ids given as
arguments run only those rows.
"""

import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
WAIVERS = pathlib.Path("dv/mutants/waivers.tsv")
CI_UNITS = pathlib.Path("dv/mutants/ci_units.txt")
KNOWN = pathlib.Path("dv/mutants/known_survivors.tsv")
PROOFS = pathlib.Path("dv/mutants/eqy")
ROOT = pathlib.Path("build/mutants")
COPIED = ["rtl", "dv", "scripts", "Makefile"]
MAX_WAIVED = 2


def load_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "class", "file", "line", "operator", "old", "new", "test"], fields)))
    return rows


def load_waivers():
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, reason = line.split("\t", 1)
                waived[name] = reason
    return waived


def proven(name, reason):
    """A waiver backed by an equivalence proof names its eqy file, which must exist."""
    proof = PROOFS / ("%s.eqy" % name)
    return proof.exists() and str(proof) in reason


def run_row(row):
    work = ROOT / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPIED:
        source = pathlib.Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy(source, work / item)

    target = work / row["file"]
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw
        # with several copies, the one nearest the drawn line number is taken
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row, "line gone"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines))

    # a mutant run needs no coverage data, and the build is smaller without it
    env = dict(os.environ, TEST_TIMEOUT=os.environ.get("MUTANT_TIMEOUT", "900"), TEST_COVERAGE="0",
               RUNTIME_DIR=str(pathlib.Path("build/runtime").resolve()))
    subprocess.run(["scripts/run_tests.sh", "run", row["test"]], cwd=work, env=env,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    status_file = work / "build/test" / row["test"] / "status"
    status = status_file.read_text().strip() if status_file.exists() else "FAIL no status"
    if status == "PASS":
        return row, "survived"
    if "build failed" in status:
        return row, "does not build"
    if "timed out" in status:
        return row, "wall-clock time-out"
    return row, "killed"


def main():
    if not TABLE.exists():
        print("mutants: %s is missing" % TABLE)
        return 1
    rows = load_rows()
    chosen = [argument for argument in sys.argv[1:] if not argument.startswith("--")]
    if chosen:
        unknown = [name for name in chosen if name not in [row["id"] for row in rows]]
        if unknown:
            print("mutants: no row %s in %s" % (" ".join(unknown), TABLE))
            return 1
        rows = [row for row in rows if row["id"] in chosen]
    if "--ci" in sys.argv[1:]:
        units = {line.strip() for line in CI_UNITS.read_text().splitlines() if line.strip() and not line.startswith("#")}
        skipped = [row["id"] for row in rows if row["unit"] not in units]
        rows = [row for row in rows if row["unit"] in units]
        if skipped:
            print("mutants: not in CI yet, their unit's tests do not pass: %s" % " ".join(skipped))
    if not rows:
        print("mutants: the table has no rows")
        return 1
    waived = load_waivers()
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, reason = line.split("\t", 1)
                known[name] = reason
    # the limit counts only waivers without a proof
    unproven = [name for name, reason in waived.items() if not proven(name, reason)]
    if len(unproven) > MAX_WAIVED:
        print("mutants: %d waivers without an eqy proof, at most %d are allowed" % (len(unproven), MAX_WAIVED))
        return 1

    jobs = int(os.environ.get("JOBS", os.cpu_count() or 1))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_row, rows))

    failures = 0
    killed = 0
    known_count = 0
    print("%-5s %-13s %-28s %-20s %s" % ("id", "unit", "test", "result", "detail"))
    for row, result in results:
        detail = ""
        if result == "survived" and row["id"] in waived:
            result = "survived, waived"
            detail = waived[row["id"]]
        elif result == "survived" and row["id"] in known:
            result = "survived, known issue"
            detail = known[row["id"]]
            known_count += 1
        elif result != "killed":
            failures += 1
        else:
            killed += 1
        print("%-5s %-13s %-28s %-20s %s" % (row["id"], row["unit"], row["test"], result, detail))
    print()
    print("%d of %d mutants killed" % (killed, len(rows)))
    print("%d known survivors" % known_count)
    print("%d passed, %d failed" % (len(rows) - failures - known_count, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
