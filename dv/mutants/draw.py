#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or append rows to it."""

import argparse
import re
import subprocess
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]
HEADER = [
    "# Deliberate test bugs: each row is applied by dv/mutants/run.py to a copy of the design",
    "# under build/mutants/<id>/, never to the product. Rows are only ever appended, and a row",
    "# leaves only if it does not build or its line is gone.",
]
SKIPPED_FILES = {"shn_hnf_top.sv", "shn_ram_sp.sv", "shn_ram_1r1w.sv", "shn_clk_gate.sv", "shn_rst_sync.sv"}
CONTROL = re.compile(
    r"\b(if|case|casez|unique|priority)\b\s*\("
    r"|\bstate\w*_d\s*(<=|=)"
    r"|\b\w*(_en|enable|valid|ready|grant|_req|_ack|stall|hold|busy)(_[a-z])?\b(\[[^\]]*\])*\s*(<=|=)[^=]"
)
NOT_LOGIC = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|import\b|parameter\b|localparam\b|typedef\b"
    r"|logic\b|wire\b|genvar\b|always|end\b|begin\b|else\s*begin\s*$|\)|\(|assert\b|cover\b)"
)
OPERAND = r"[!~]?(?:[\w.']|\[[^\]]*\])+(?:\([^()]*\))?"


def matching_paren(text: str, start: int) -> int:
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return -1


def invert_condition(line: str) -> str | None:
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    start = match.end() - 1
    end = matching_paren(line, start)
    if end < 0:
        return None
    return f"{line[:start]}(!{line[start:end + 1]}){line[end + 1:]}"


def eq_to_neq(line: str) -> str | None:
    return re.sub(r"(?<![=!<>])==(?!=)", "!=", line, count=1) if re.search(r"(?<![=!<>])==(?!=)", line) else None


def and_to_or(line: str) -> str | None:
    if "&&" in line:
        return line.replace("&&", "||", 1)
    match = re.search(r"(?<![&(=\s])\s*&(?![&=])", line)
    return line[: match.start()] + line[match.start():].replace("&", "|", 1) if match else None


def plus_to_minus(line: str) -> str | None:
    match = re.search(r"(?<=[\w)\]'])\s\+\s(?=[\w('])", line)
    return line[: match.start()] + " - " + line[match.end():] if match else None


def constant_off_by_one(line: str) -> str | None:
    code = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group()), line)
    for match in re.finditer(r"(\d+)?'([bdh])([0-9a-fA-F_]+)|(?<![\w'$])(\d+)(?![\w'])", code):
        if match.group(4) is not None:
            new = str(int(match.group(4)) + 1)
        else:
            width, base, digits = match.groups()[:3]
            radix = {"b": 2, "d": 10, "h": 16}[base]
            value = int(digits.replace("_", ""), radix) + 1
            if width and value >= 1 << int(width):
                value = 0
            new = f"{width or ''}'{base}{format(value, {'b': 'b', 'd': 'd', 'h': 'x'}[base])}"
        return line[: match.start()] + new + line[match.end():]
    return None


def drop_term(line: str) -> str | None:
    match = re.search(rf"\s*(&&|\|\||&|\|)\s*{OPERAND}", line)
    if not match or not re.search(r"(=|\()", line[: match.start()]):
        return None
    return line[: match.start()] + line[match.end():]


def swap_mux_arms(line: str) -> str | None:
    match = re.search(rf"\?\s*({OPERAND})\s*:\s*({OPERAND})(?=\s*[;),])", line)
    if not match:
        return None
    first, second = match.group(1), match.group(2)
    return line[: match.start()] + f"? {second} : {first}" + line[match.end():]


def stuck_at(line: str) -> str | None:
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:]+\s*(?:<=|=)\s*)([^;]+);", line)
    # An enum constant has no '0, so such a line would not build; a zero already there is no fault
    zero = re.fullmatch(r"(\d+'[bdh]0+|'0|0)", match.group(2).strip()) if match else None
    if not match or zero or re.fullmatch(r"[A-Z][A-Z0-9_]*", match.group(2).strip()):
        return None
    return f"{match.group(1)}'0;{line[match.end():]}"


OPERATORS = [invert_condition, eq_to_neq, and_to_or, plus_to_minus, constant_off_by_one, drop_term, swap_mux_arms, stuck_at]


def unit_files() -> list[Path]:
    files = []
    for path in sorted((ROOT / "rtl").glob("shn_*.sv")):
        if path.name not in SKIPPED_FILES and not path.stem.endswith("_pkg"):
            files.append(path)
    return files


def candidate_lines(path: Path) -> list[tuple[int, str]]:
    """Logic lines outside simulation-only blocks, to which at least one operator applies."""
    lines = []
    skip_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped) or (skip_depth and stripped.startswith("`if")):
            skip_depth += 1
        elif skip_depth and stripped.startswith("`endif"):
            skip_depth -= 1
        elif skip_depth and stripped.startswith("`else") and skip_depth == 1:
            skip_depth = 0
        # Reset branches and loop headers are left alone
        if skip_depth or not stripped or NOT_LOGIC.match(stripped) or re.search(r"for \(|rst_n", stripped):
            continue
        if any(operator(text) for operator in OPERATORS):
            lines.append((number, text))
    return lines


def shuffled(items: list[str], source: Path) -> list[str]:
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(items) + "\n", capture_output=True, text=True, check=True
    )
    return result.stdout.splitlines()


def catching_test(path: Path) -> str:
    """The unit test modules whose sim.toml lists the file, else the top-level tests."""
    relative = str(path.relative_to(ROOT))
    suites = []
    for config in sorted((ROOT / "dv" / "unit").glob("*/sim.toml")):
        settings = tomllib.loads(config.read_text())
        if relative in settings.get("files", []) and any(config.parent.glob("test_*.py")):
            exact = settings.get("toplevel") == path.stem
            suites.append((not exact, config.parent))
    if suites:
        suite = sorted(suites)[0][1]
        modules = sorted(suite.glob("test_*.py"))
        return ",".join(f"unit/{suite.name}/{module.stem}" for module in modules)
    top_level = sorted((ROOT / "dv" / "tb").glob("test_*.py"))
    return ",".join(f"tb/{module.stem}" for module in top_level) or "-"


def read_table(path: Path) -> list[dict]:
    rows = []
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--random-source", type=Path, default=HERE / "random_source.bin")
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half of them in control logic")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    args = parser.parse_args()

    old_rows = []
    fresh = not args.table.exists()
    if not fresh:
        if not args.append:
            print(f"error: {args.table} exists; it is never drawn again, only appended to (--append)")
            return 1
        old_rows = read_table(args.table)
    used = {(row["file"], row["line"]) for row in old_rows}

    control, other = [], []
    for path in unit_files():
        for number, text in candidate_lines(path):
            key = f"{path.relative_to(ROOT)}:{number}"
            if (str(path.relative_to(ROOT)), str(number)) not in used:
                (control if CONTROL.search(text) else other).append(key)

    picked = []
    for group, share in ((control, args.count // 2), (other, args.count - args.count // 2)):
        drawn = shuffled(group, args.random_source)[:share]
        if len(drawn) < share:
            print(f"error: only {len(drawn)} candidate lines left where {share} are needed")
            return 1
        picked += drawn

    next_id = 1 + max((int(row["id"][1:]) for row in old_rows), default=0)
    new_lines = []
    for offset, key in enumerate(picked):
        file_name, number = key.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        start = (next_id + offset) % len(OPERATORS)
        for step in range(len(OPERATORS)):
            new = OPERATORS[(start + step) % len(OPERATORS)](text)
            if new and new != text:
                break
        row = [f"m{next_id + offset:02d}", file_name, number, text.strip(), new.strip(), catching_test(ROOT / file_name), "drawn"]
        new_lines.append("\t".join(row))

    with args.table.open("a") as table:
        if fresh:
            table.write("\n".join(HEADER + ["\t".join(COLUMNS)]) + "\n")
        table.write("\n".join(new_lines) + "\n")
    print(f"{len(new_lines)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
