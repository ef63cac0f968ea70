"""Prove surviving mutants equivalent to the product RTL with eqy.

Each row is applied to a copy of its file under the work folder, and eqy compares the
module named after the file, read with SYNTHESIS defined, against the original.
"""

import argparse
import csv
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from mutants import locate  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FLIST = ROOT / "rtl" / "gsk.f"

# Nets left out of matching for the waived rows (reasons in the table)
UNMATCHED = {
    20: "apply_split_count",
    26: "grant_client cmd_accept u_arb.advance_i u_arb.next_mask",
}

EQY = """[gold]
read_slang -D SYNTHESIS --top {top} {gold}
prep -top {top}
flatten

[gate]
read_slang -D SYNTHESIS --top {top} {gate}
prep -top {top}
flatten

{match}[strategy sat]
use sat
depth 2
timeout 30

[strategy abc]
use sby
engine abc pdr
"""


def rows():
    with TABLE.open() as handle:
        lines = (line for line in handle if not line.startswith("#"))
        return {int(row["id"]): row for row in csv.DictReader(lines, delimiter="\t")}


def prove(row, work, jobs):
    work.mkdir(parents=True, exist_ok=True)
    source = ROOT / row["file"]
    text = source.read_text().splitlines(keepends=True)
    index = locate(text, row)
    if index is None:
        raise SystemExit(f"mutant {row['id']}: line {row['line']} of {row['file']} is gone")
    text[index] = text[index].replace(row["old"], row["new"], 1)
    mutated = work / source.name
    mutated.write_text("".join(text))

    files = [ROOT / line for line in FLIST.read_text().split()]
    gate = [mutated if path == source else path for path in files]
    config = work / "equiv.eqy"
    match = ""
    if int(row["id"]) in UNMATCHED:
        nets = UNMATCHED[int(row["id"])]
        match = f"[match {source.stem}]\n"
        match += "".join(f"{side}-nomatch {net}\n" for net in nets.split() for side in ("gold", "gate"))
        match += "\n"
    config.write_text(EQY.format(top=source.stem, match=match, gold=" ".join(map(str, files)),
                                 gate=" ".join(map(str, gate))))
    proc = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)],
                          capture_output=True, text=True)
    (work / "eqy.log").write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants" / "equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("ids", nargs="+", type=int, help="rows to prove")
    args = parser.parse_args()
    table = rows()
    failed = 0
    for mutant in args.ids:
        row = table[mutant]
        equivalent = prove(row, args.work / f"m{mutant}", args.jobs)
        print(f"mutant {mutant:>3} {row['file']}:{row['line']} "
              f"{'equivalent' if equivalent else 'NOT PROVED'}: {row['resolution']}")
        failed += not equivalent
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
