#!/usr/bin/env python3
"""Judge a test run from each module's exit code and results.xml, against the known-issues list."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TIMEOUT_CODES = (124, 137)


def label_of(test_file: Path) -> str:
    """The module's name from its dv folder on, as in unit/<unit>/<module> or tb/<module>."""
    parts = test_file.resolve().with_suffix("").parts
    if "dv" in parts:
        start = len(parts) - parts[::-1].index("dv")
        return "/".join(parts[start:])
    return "/".join(parts[-2:])


def read_known(path: Path) -> dict[str, str]:
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, tab, reason = line.partition("\t")
        if not tab or not name.strip() or not reason.strip():
            sys.exit(f"{path}:{number}: expected a test name, a tab and a reason")
        known[name.strip()] = reason.strip()
    return known


def module_outcome(out: Path, timeout: str) -> tuple[str | None, list[tuple[str, str | None]]]:
    """A problem with the whole run (or None), and (test, failure or None) for each test case."""
    rc_file = out / "rc"
    if not rc_file.is_file():
        return "did not run", []
    rc = rc_file.read_text().strip()
    if not rc.lstrip("-").isdigit():
        return f"unreadable exit code '{rc}'", []
    code = int(rc)
    if code in TIMEOUT_CODES:
        return f"stopped at the wall-clock limit of {timeout} s", []

    cases = []
    results = out / "results.xml"
    try:
        tree = ElementTree.parse(results)
    except (OSError, ElementTree.ParseError) as error:
        problem = f"no readable results.xml ({error.__class__.__name__}), exit code {code}"
        return problem, []
    for case in tree.getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        failure = None
        for tag in ("failure", "error"):
            element = case.find(tag)
            if element is not None:
                failure = (element.get("message") or tag).splitlines()[0]
        if case.find("skipped") is not None:
            failure = "skipped"
        cases.append((name, failure))

    if code != 0:
        return f"simulator exited with {code} (an HDL assertion or $error, see log)", cases
    if not cases:
        return "ran no test", cases
    return None, cases


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="run folder of the simulator")
    parser.add_argument("--known", type=Path, required=True, help="known-issues list")
    parser.add_argument("--timeout", default="?", help="wall-clock limit, for messages")
    parser.add_argument("--tag", default="", help="added to every printed name, such as a second seed")
    parser.add_argument("tests", type=Path, nargs="*", help="test modules that were run")
    args = parser.parse_args()

    known = read_known(args.known)
    tag = f" ({args.tag})" if args.tag else ""
    passed = failed = known_failed = 0
    still_listed = []

    for test_file in args.tests:
        label = label_of(test_file)
        suite = label.rsplit("/", 1)[0]
        out = args.out / test_file.with_suffix("").resolve().relative_to(ROOT)
        problem, cases = module_outcome(out, args.timeout)

        outcomes = [(f"{suite}/{name}", failure) for name, failure in cases]
        if problem:
            outcomes.append((label, problem))
        for name, failure in outcomes:
            listed = known.get(name) or known.get(label)
            if failure is None:
                passed += 1
                print(f"PASS   {name}{tag}")
                if name in known:
                    still_listed.append(name)
            elif listed:
                failed += 1
                known_failed += 1
                print(f"KNOWN  {name}{tag}: {failure} [{listed}]")
            else:
                failed += 1
                print(f"FAIL   {name}{tag}: {failure} (log: {out / 'log'})")
        if label in known and problem is None and all(f is None for _, f in outcomes):
            still_listed.append(label)

    for name in still_listed:
        where = f" at {args.tag}" if args.tag else ""
        print(f"WARNING: {name} passes{where} but is listed in {args.known.name}; take it off the list if it passes everywhere")
    unexpected = failed - known_failed
    if not args.tests:
        print("no test modules were found")
    print(f"{known_failed} of the failures are known issues, {unexpected} are not")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not args.tests or passed + failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
