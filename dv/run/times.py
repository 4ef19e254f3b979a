#!/usr/bin/env python3
"""Wall time and CPU time of each CI step, from the .time files that make's jobs leave."""

import argparse
import sys
from pathlib import Path

# Step, and the .time files below the build folder that belong to it
STEPS = [
    ("lint", ["lint.time"]),
    ("elab", ["elab.time"]),
    ("test", ["test/**/*.time"]),
    ("test at the second seed", ["reseed/**/*.time"]),
    ("formal", ["formal/*.time"]),
    ("coverage", ["coverage/**/*.time"]),
    ("mutants", ["mutants.time"]),
]


def read_time(path: Path) -> tuple[float, float, float]:
    """Start, end and CPU seconds of one job. The last line holds wall, user and system seconds;
    a line before it may give a non-zero exit code."""
    fields = path.read_text().split("\n")
    numbers = [line.split() for line in fields if line.strip()][-1]
    wall, user, system = (float(number) for number in numbers)
    end = path.stat().st_mtime
    return end - wall, end, user + system


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="build folder")
    parser.add_argument("--jobs", action="store_true", help="also list every job of a step, longest first")
    args = parser.parse_args()

    status = 0
    starts, ends = [], []
    total_cpu = 0.0
    print(f"{'step':26} {'jobs':>5} {'wall min':>9} {'CPU min':>8}")
    for step, patterns in STEPS:
        files = sorted({path for pattern in patterns for path in args.build.glob(pattern)})
        if not files:
            continue
        times = []
        named = []
        unfinished = 0
        for path in files:
            try:
                times.append(read_time(path))
            except (OSError, ValueError, IndexError):
                unfinished += 1
                continue
            name = str(path.parent.relative_to(args.build))
            named.append((f"{name} (build)" if path.name == "build.rc.time" else name, times[-1]))
        if unfinished:
            print(f"error: {step}: {unfinished} jobs left no time (not finished, or killed), so the figures leave them out")
            status = 1
        if not times:
            continue
        start = min(time[0] for time in times)
        end = max(time[1] for time in times)
        cpu = sum(time[2] for time in times)
        starts.append(start)
        ends.append(end)
        total_cpu += cpu
        print(f"{step:26} {len(times):5d} {(end - start) / 60:9.1f} {cpu / 60:8.1f}")
        if args.jobs:
            for name, (first, last, seconds) in sorted(named, key=lambda job: job[1][0] - job[1][1]):
                print(f"  {name:60} wall {last - first:7.1f} s  CPU {seconds:7.1f} s")
    if starts:
        print(f"{'all steps':26} {'':5} {(max(ends) - min(starts)) / 60:9.1f} {total_cpu / 60:8.1f}")
    return status


if __name__ == "__main__":
    sys.exit(main())
