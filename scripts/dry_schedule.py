#!/usr/bin/env python3
"""Replay the measured builds and runs of a make test folder on a number of cores."""

import argparse
import heapq
import pathlib
import subprocess
import sys


def read_seconds(path, wall):
    fields = path.read_text().split()
    if len(fields) != 3:
        sys.exit(f"dry schedule: {path} is not wall, user and system seconds")
    if wall:
        return float(fields[0])
    return float(fields[1]) + float(fields[2])


def measure(root, wall):
    runs = {}
    builds = {}
    for folder in sorted(root.iterdir()):
        run_file = folder / "run.seconds"
        if run_file.is_file():
            runs[folder.name] = read_seconds(run_file, wall)
        build_files = [folder / f"{step}.seconds" for step in ("verilate", "runtime", "compile")]
        if all(path.is_file() for path in build_files):
            builds[folder.name] = sum(read_seconds(path, wall) for path in build_files)
    return runs, builds


# every build and run holds one core for its measured time, and the goals are walked as
# GNU make walks them: in order, blocking for a core at each job it can start, passing a
# run whose build is not done, and walking again from the first goal when a job ends
def simulate(order, runs, builds, cores):
    now = 0.0
    running = []
    done = set()
    started = set()
    ends = {}

    def reap():
        nonlocal now
        end, job = heapq.heappop(running)
        now = max(now, end)
        done.add(job)
        ends[job] = end

    def start(job, seconds):
        while len(running) >= cores:
            reap()
        started.add(job)
        heapq.heappush(running, (now + seconds, job))

    waiting = list(order)
    first_pass = True
    while waiting:
        if not first_pass and running:
            reap()
        first_pass = False
        skipped = []
        for name in waiting:
            base = name.split(".")[0]
            build = ("build", base)
            if base in builds:
                if build not in started:
                    start(build, builds[base])
                    skipped.append(name)
                    continue
                if build not in done:
                    skipped.append(name)
                    continue
            start(("run", name), runs[name])
        waiting = skipped
    while running:
        reap()
    return now, sorted(((ends[("run", name)], name) for name in order), reverse=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=pathlib.Path, help="build/test of a finished make test")
    parser.add_argument("--cores", type=int, action="append", required=True)
    parser.add_argument("--order", type=pathlib.Path,
                        help="goal order, one test a line, instead of scripts/run_tests.sh order")
    parser.add_argument("--wall", action="store_true",
                        help="wall-clock seconds instead of processor seconds")
    args = parser.parse_args()

    runs, builds = measure(args.folder, args.wall)
    if args.order:
        order = args.order.read_text().split()
    else:
        result = subprocess.run(["scripts/run_tests.sh", "order", *sorted(runs)],
                                capture_output=True, text=True, check=False)
        sys.stderr.write(result.stderr)
        if result.returncode != 0:
            sys.exit("dry schedule: scripts/run_tests.sh order failed")
        order = result.stdout.split()
    unmeasured = [name for name in order if name not in runs]
    if unmeasured:
        sys.exit(f"dry schedule: no run time for {' '.join(unmeasured)}")

    kind = "wall-clock" if args.wall else "processor"
    print(f"{len(order)} runs, {len(builds)} builds, {kind} seconds: "
          f"builds {sum(builds.values()):.0f}, runs {sum(runs.values()):.0f}")
    for cores in args.cores:
        total, ends = simulate(order, runs, builds, cores)
        last = ", ".join(f"{name} {end:.0f}" for end, name in ends[:3])
        print(f"{cores} cores: {total:.0f} s, last runs to end {last}")


if __name__ == "__main__":
    main()
