#!/usr/bin/env python3
"""Apply each drawn fault to its own copy of the design and run the test that should catch it."""

import argparse
import os
import shlex
import shutil
import subprocess
import sys
import threading
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from draw import COLUMNS, read_table  # noqa: E402

COPIED = ["Makefile", "rtl", "dv", "tools", "include"]
TIMEOUT_CODES = (124, 137)
HAND_STATUSES = ("waived", "equivalent")
MAX_WAIVED = 2


def test_files(tests: str) -> tuple[list[str], str | None]:
    """Test module paths for make, and a cocotb filter when the name ends in one test."""
    files, names = [], []
    for test in tests.split(","):
        path, _, function = test.partition(".")
        files.append(f"dv/{path}.py")
        if function:
            names.append(function)
    return files, ("|".join(names) if names else None)


def failed_cases(tree: Path, tests: str) -> list[str]:
    """Each module's exit code and its failed cases, for a report on a baseline that did not pass."""
    lines = []
    for file in dict.fromkeys(test_files(tests)[0]):
        out = tree / "build" / "test" / file.removesuffix(".py")
        code = (out / "rc").read_text().strip() if (out / "rc").is_file() else "none"
        lines.append(f"{file}: exit code {code}")
        try:
            cases = list(ElementTree.parse(out / "results.xml").getroot().iter("testcase"))
        except (OSError, ElementTree.ParseError) as error:
            lines.append(f"  no readable results.xml ({error.__class__.__name__})")
            continue
        if not cases:
            lines.append("  results.xml holds no test case")
        for case in cases:
            for tag in ("failure", "error"):
                element = case.find(tag)
                if element is not None:
                    message = (element.get("message") or tag).splitlines()[0][:300]
                    lines.append(f"  {case.get('name')}: {tag}: {message}")
    return lines


def run_tests(tree: Path, tests: str, timeout: int) -> str:
    """Run the tests in a tree and sort the outcome into killed, survived, timeout or no-build."""
    files, test_filter = test_files(tests)
    empty = tree / "no_known_issues.txt"
    empty.write_text("")
    env = dict(os.environ)
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter
    command = ["make", "-C", str(tree), "--no-print-directory", "test", "JOBS=1", f"TEST_TIMEOUT={timeout}",
               f"KNOWN_ISSUES={empty}", f"TESTS={' '.join(files)}", "BUILD_DIR=build", "SECOND_SEED_TESTS="]
    with (tree / "mutant.log").open("w") as log:
        subprocess.run(command, env=env, stdout=log, stderr=subprocess.STDOUT)

    outcomes = []
    for file in files:
        out = tree / "build" / "test" / file.removesuffix(".py")
        code = (out / "rc").read_text().strip() if (out / "rc").is_file() else ""
        if not code.lstrip("-").isdigit():
            outcomes.append("no-build")
            continue
        if int(code) in TIMEOUT_CODES:
            outcomes.append("timeout")
            continue
        try:
            cases = list(ElementTree.parse(out / "results.xml").getroot().iter("testcase"))
        except (OSError, ElementTree.ParseError):
            outcomes.append("no-build")
            continue
        failed = any(case.find("failure") is not None or case.find("error") is not None for case in cases)
        outcomes.append("killed" if cases and (failed or int(code) != 0) else "survived" if cases else "no-build")
    for status in ("killed", "timeout", "no-build"):
        if status in outcomes:
            return status
    return "survived"


class JobSlots:
    """Job slots shared with a calling make through its jobserver (fifo style), so that the pool
    and the other CI goals together run no more jobs than make was given. This process owns one
    slot already. Without a jobserver the pool size alone limits the jobs."""

    def __init__(self):
        self.fifo = None
        self.own_free = True
        self.lock = threading.Lock()
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            if flag.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(flag.split(":", 1)[1], os.O_RDWR)

    def acquire(self) -> bytes | None:
        with self.lock:
            if self.own_free or self.fifo is None:
                self.own_free = False
                return None
        return os.read(self.fifo, 1)

    def release(self, token: bytes | None) -> None:
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)

    def run(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)


def copy_tree(destination: Path) -> None:
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, destination / name)


def apply(row: dict, tree: Path) -> bool:
    """Edit the copy's line; the line may have moved, but must still be there exactly once."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (index < len(lines) and lines[index].strip() == row["old"]):
        # The line moved: take the copy of its text nearest to where it was drawn
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            return False
        index = min(found, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--only", default="", help="comma-separated ids")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test module")
    parser.add_argument("--update", action="store_true", help="write the outcomes into the table's status column")
    args = parser.parse_args()

    if not args.table.is_file():
        print(f"error: {args.table} does not exist; draw it first with dv/mutants/draw.py")
        return 1
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print("error: no mutants to run")
        return 1
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    # A report of an earlier run is never left to be read as this one's
    (build / "baselines.txt").unlink(missing_ok=True)

    # The unchanged design must pass every named test, or a failure would prove nothing
    def baseline(tests: str) -> tuple[str, str]:
        tree = build / "baseline" / tests.replace("/", "_").replace(",", "__")
        copy_tree(tree)
        return tests, run_tests(tree, tests, args.timeout)

    def mutant(row: dict) -> str:
        if row["test"] in ("", "-"):
            return "no-test"
        if baselines[row["test"]] != "survived":
            return "baseline-" + {"killed": "fails"}.get(baselines[row["test"]], baselines[row["test"]])
        tree = build / row["id"]
        copy_tree(tree)
        if not apply(row, tree):
            return "line-gone"
        return run_tests(tree, row["test"], args.timeout)

    slots = JobSlots()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        named = sorted({row["test"] for row in rows if row["test"] not in ("", "-")})
        baselines = dict(pool.map(lambda tests: slots.run(baseline, tests), named))
        outcomes = list(pool.map(lambda row: slots.run(mutant, row), rows))

    # A baseline that did not pass is reported whole, with its log's last lines, here and in
    # baselines.txt, which CI prints again at its end
    report = []
    for tests, outcome in sorted(baselines.items()):
        if outcome != "survived":
            tree = build / "baseline" / tests.replace("/", "_").replace(",", "__")
            report.append(f"baseline {tests}: {outcome}")
            report += [f"  {line}" for line in failed_cases(tree, tests)]
            for file in dict.fromkeys(test_files(tests)[0]):
                log = tree / "build" / "test" / file.removesuffix(".py") / "log"
                if log.is_file():
                    report.append(f"  last lines of {log.relative_to(build)}:")
                    report += [f"    {line[:300]}" for line in log.read_text(errors="replace").splitlines()[-25:]]
    (build / "baselines.txt").write_text("".join(line + "\n" for line in report))
    for line in report:
        print(line)

    counts: dict[str, int] = {}
    waived = 0
    failed = False
    lines = ["\t".join(["id", "outcome", "status in table", "test"])]
    for row, outcome in zip(rows, outcomes):
        hand = row["status"].startswith(HAND_STATUSES)
        waived += row["status"].startswith("waived")
        counts[outcome] = counts.get(outcome, 0) + 1
        # A time-out or a build failure is no kill
        if outcome in ("survived", "timeout", "no-build") and not hand or outcome.startswith(("baseline", "no-test")):
            failed = True
        print(f"{row['id']:5} {outcome:18} {row['file']}:{row['line']}  {row['test']}")
        lines.append("\t".join([row["id"], outcome, row["status"], row["test"]]))
        if args.update and not hand:
            row["status"] = outcome
    (build / "outcomes.tsv").write_text("\n".join(lines) + "\n")

    if args.update:
        by_id = {row["id"]: row for row in rows}
        text = []
        for line in args.table.read_text().splitlines():
            fields = line.split("\t")
            if not line.startswith("#") and fields[0] in by_id:
                line = "\t".join(by_id[fields[0]][column] for column in COLUMNS)
            text.append(line)
        args.table.write_text("\n".join(text) + "\n")

    if waived > MAX_WAIVED:
        print(f"error: {waived} survivors are waived, at most {MAX_WAIVED} may be")
        failed = True
    print(", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    print(f"outcomes: {build / 'outcomes.tsv'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
