"""Prove surviving mutants equivalent to the product RTL with eqy or a miter from reset.

Each row is applied to a copy of its file under the work folder, and eqy compares the
module named after the file, read with SYNTHESIS defined, against the original. A row
whose difference lasts only until the first use after reset is proved instead with a
miter of both copies under SymbiYosys, started in reset, on both builds.
"""

import argparse
import csv
import os
import re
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

# Unchanged submodules kept as black boxes, so eqy compares only the mutated module. Equal
# inputs to an unchanged instance give equal outputs, so this proves at least as much.
BLACKBOXED = {
    20: "gsk_sorter gsk_path_assign gsk_crc_check gsk_path_select gsk_limit_terms",
}

# Rows proved by a miter from reset (harness in this folder, named after the module), with
# the registers that both copies share. Their next state depends on neither the mutated
# line nor anything it drives, so one copy of them serves both sides, and PDR need not
# learn that two copies stay equal.
MITER = {
    31: "stage_q",
    34: "",
}

SBY = """[tasks]
large
small

[options]
mode prove

[engines]
abc pdr

[script]
large: read_slang -D SYNTHESIS --top {top}_miter {files}
small: read_slang -D SYNTHESIS -D GSK_BUILD_SMALL --top {top}_miter {files}
prep -top {top}_miter
{share}check -assert
async2sync

[files]
{paths}
"""

EQY = """[gold]
read_slang -D SYNTHESIS {blackboxes}--top {top} {gold}
prep -top {top}
flatten

[gate]
read_slang -D SYNTHESIS {blackboxes}--top {top} {gate}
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


def mutated_text(row):
    source = ROOT / row["file"]
    text = source.read_text().splitlines(keepends=True)
    index = locate(text, row)
    if index is None:
        raise SystemExit(f"mutant {row['id']}: line {row['line']} of {row['file']} is gone")
    text[index] = text[index].replace(row["old"], row["new"], 1)
    return "".join(text)


def prove_from_reset(row, work):
    """Gold and mutant side by side under their own names, proved by PDR on both builds."""
    work.mkdir(parents=True, exist_ok=True)
    source = ROOT / row["file"]
    top = source.stem
    mutant = work / f"{top}_mutant.sv"
    mutant.write_text(re.sub(rf"^module {top}\b", f"module {top}_mutant", mutated_text(row),
                             count=1, flags=re.M))
    paths = [ROOT / "rtl" / "pkg" / "gsk_pkg.sv", ROOT / "rtl" / "pkg" / "gsk_tables_pkg.sv",
             ROOT / "rtl" / "front" / "gsk_front_pkg.sv",
             ROOT / "rtl" / "front" / "gsk_prefix_count.sv",
             source, mutant, ROOT / "dv" / "mutants" / "equiv" / f"{top}_miter.sv"]
    config = work / "equiv.sby"
    share = ""
    for name in MITER[int(row["id"])].split():
        flops = f"t:$dff w:u_gate.{name} %ci1:+$dff[Q] %i"
        share += (f"select -assert-min 1 {flops}\ndelete {flops}\ncd {top}_miter\n"
                  f"connect -set \\u_gate.{name} \\u_gold.{name}\ncd ..\nopt_clean\n")
    config.write_text(SBY.format(top=top, files=" ".join(path.name for path in paths),
                                 share=share, paths="\n".join(map(str, paths))))
    proc = subprocess.run(["sby", "-f", "--prefix", str(work / "sby"), str(config)],
                          capture_output=True, text=True)
    (work / "sby.log").write_text(proc.stdout + proc.stderr)
    status = [work / f"sby_{task}" / "status" for task in ("large", "small")]
    return proc.returncode == 0 and all(
        path.exists() and path.read_text().startswith("PASS") for path in status)


def prove(row, work, jobs):
    if int(row["id"]) in MITER:
        return prove_from_reset(row, work)
    work.mkdir(parents=True, exist_ok=True)
    source = ROOT / row["file"]
    mutated = work / source.name
    mutated.write_text(mutated_text(row))

    files = [ROOT / line for line in FLIST.read_text().split()]
    gate = [mutated if path == source else path for path in files]
    config = work / "equiv.eqy"
    match = ""
    if int(row["id"]) in UNMATCHED:
        nets = UNMATCHED[int(row["id"])]
        match = f"[match {source.stem}]\n"
        match += "".join(f"{side}-nomatch {net}\n" for net in nets.split() for side in ("gold", "gate"))
        match += "\n"
    blackboxes = "".join(f"--blackboxed-module {name} "
                         for name in BLACKBOXED.get(int(row["id"]), "").split())
    config.write_text(EQY.format(top=source.stem, match=match, blackboxes=blackboxes,
                                 gold=" ".join(map(str, files)), gate=" ".join(map(str, gate))))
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
        equivalent = prove(row, args.work.resolve() / f"m{mutant}", args.jobs)
        print(f"mutant {mutant:>3} {row['file']}:{row['line']} "
              f"{'equivalent' if equivalent else 'NOT PROVED'}: {row['resolution']}")
        failed += not equivalent
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
