#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design with eqy, for a row on a module without registers."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from draw import read_table  # noqa: E402
from run import apply  # noqa: E402

PACKAGES = ["rtl/shn_pkg.sv"]

# Internal names are hidden and every partition merged, so that the ports are the only match points
# and the proof covers the whole module at once. Without this, eqy cuts at internal nets of the same
# name in both designs and can fail on a pair of cut points that are never independent.
CONFIG = """[gold]
read_slang {gold} --top {top}
prep -top {top}
flatten
rename -hide w:* i:* o:* %u %d

[gate]
read_slang {gate} --top {top}
prep -top {top}
flatten
rename -hide w:* i:* o:* %u %d

[partition *]
merge *

[strategy sat]
use sat
depth 1
"""


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", help="comma-separated mutant ids")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants" / "eqy")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = False
    for mutant_id in args.ids.split(","):
        row = rows.get(mutant_id)
        if row is None:
            print(f"{mutant_id}: no such row")
            failed = True
            continue
        work = (args.build / mutant_id).resolve()
        shutil.rmtree(work, ignore_errors=True)
        (work / "rtl").mkdir(parents=True)
        gate_file = work / row["file"]
        shutil.copy2(ROOT / row["file"], gate_file)
        if not apply(row, work):
            print(f"{mutant_id}: line gone")
            failed = True
            continue
        top = Path(row["file"]).stem
        packages = " ".join(str(ROOT / name) for name in PACKAGES)
        (work / "job.eqy").write_text(CONFIG.format(top=top, gold=f"{packages} {ROOT / row['file']}",
                                                    gate=f"{packages} {gate_file}"))
        result = subprocess.run(["eqy", "-f", "job.eqy"], cwd=work, capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        proven = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"{mutant_id}: {'equivalent' if proven else 'not proven'} (rc {result.returncode}, "
              f"log {work / 'eqy.log'})")
        failed |= not proven
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
