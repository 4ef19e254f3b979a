#!/usr/bin/env python3
"""Merge the coverage of every test run and report line and branch coverage of the RTL."""

import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="coverage run folder")
    parser.add_argument("--target", type=float, required=True, help="percent required of each")
    parser.add_argument("tests", type=Path, nargs="*", help="test modules that were run")
    args = parser.parse_args()

    runs = [args.out / test.with_suffix("").resolve().relative_to(ROOT) for test in args.tests]
    data = [run / "coverage.dat" for run in runs if (run / "coverage.dat").is_file()]
    for run in runs:
        if not (run / "coverage.dat").is_file():
            print(f"warning: {run} left no coverage.dat, so its test counts for nothing")
    if not data:
        print(f"error: no run below {args.out} left coverage data, so nothing was measured")
        return 1
    info = args.out / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data], check=True)

    # Lines (DA) and branches (BRDA) of RTL sources, counted as lcov counts them
    totals = {"LF": 0, "LH": 0, "BRF": 0, "BRH": 0}
    in_rtl = False
    for line in info.read_text().splitlines():
        key, _, value = line.partition(":")
        if key == "SF":
            in_rtl = Path(value).resolve().is_relative_to(ROOT / "rtl")
        elif in_rtl and key == "DA":
            totals["LF"] += 1
            totals["LH"] += int(value.split(",")[1]) > 0
        elif in_rtl and key == "BRDA":
            taken = value.split(",")[3]
            totals["BRF"] += 1
            totals["BRH"] += taken not in ("-", "0")

    failed = False
    for name, found, hit in (("line", "LF", "LH"), ("branch", "BRF", "BRH")):
        if totals[found] == 0:
            print(f"{name} coverage: no {name} points in rtl/")
            failed = True
            continue
        percent = 100.0 * totals[hit] / totals[found]
        verdict = "met" if percent >= args.target else "MISSED"
        print(f"{name} coverage: {percent:.1f}% ({totals[hit]} of {totals[found]}), target {args.target:g}% {verdict}")
        failed |= percent < args.target
    print(f"merged data: {info}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
