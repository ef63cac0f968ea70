"""Draw one-line RTL faults and run each against its catching test on a copy of the tree.

Every fault here is a deliberate test bug. It is applied to a copy of the repository
under build/mutants/, never to the product sources.
"""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
# Faults placed by hand on a line that a test is meant to guard, kept apart from the drawn rows
DIRECTED = Path(__file__).with_name("directed.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "resolution"]
NOTE = "# Deliberate test bugs. Each row is applied to a copy of the tree, never to the product sources.\n"

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"(?<![<>])<(?![<=])", "<="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"(?<=[\s(])!(?!=)", ""),
    (r"(?<=[\s(])~(?![&|^])", ""),
    (r"(?<![+])\+(?![+:=])", "-"),
]

CONTROL = re.compile(r"valid|ready|state|busy|done|start|cancel|kill|active|\bif\b|\bcase\b|count|last|error")
# Loop headers are left out: a changed bound only indexes past an array and fails the build.
SKIP = re.compile(r"^\s*(for\b|//|/\*|\*|`|import|module|endmodule|package|endpackage|parameter|localparam|typedef|input|output|logic|assert|assume|cover|property|endproperty|function|endfunction)")


def candidate_lines(files):
    lines = []
    for path in files:
        text = (ROOT / path).read_text().splitlines()
        in_assertions = False
        for number, line in enumerate(text, start=1):
            if "ifndef SYNTHESIS" in line:
                in_assertions = True
            if in_assertions:
                if "endif" in line:
                    in_assertions = False
                continue
            if not line.strip() or SKIP.match(line):
                continue
            code = line.split("//")[0]
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                lines.append((path, number, code.rstrip(), kind))
    return lines


def shuf(items, count, seed):
    """Draw with shuf so that the draw is reproducible from its seed."""
    source = ROOT / "build" / "mutants" / "seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(str(i) for i in range(len(items))),
                          capture_output=True, text=True, check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def mutate(code, seed):
    rng = random.Random(seed)
    order = list(range(len(OPERATORS)))
    rng.shuffle(order)
    for index in order:
        pattern, replacement = OPERATORS[index]
        matches = list(re.finditer(pattern, code))
        if matches:
            match = matches[rng.randrange(len(matches))]
            return code[:match.start()] + replacement + code[match.end():]
    return None


def read_table(table=TABLE):
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def draw(args):
    rows = read_table()
    files = sorted(str(p.relative_to(ROOT)) for pattern in args.files for p in ROOT.glob(pattern))
    lines = candidate_lines(files)
    taken = {(row["file"], row["line"]) for row in rows}
    lines = [line for line in lines if (line[0], str(line[1])) not in taken]
    control = [line for line in lines if line[3] == "control"]
    data = [line for line in lines if line[3] == "data"]
    drawn = shuf(control, args.control, args.seed) + shuf(data, args.count - args.control, args.seed + 1)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for offset, (path, number, code, kind) in enumerate(drawn):
        new = mutate(code, args.seed + offset)
        rows.append({"id": next_id, "unit": args.unit, "kind": kind, "file": path, "line": number,
                     "old": code.strip(), "new": new.strip(), "test": args.test, "resolution": ""})
        next_id += 1
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n", restval="")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Index of a drawn line: at its number, or found by its old text once lines have moved.

    Other edits shift line numbers, so the nearest line that still holds the old text is
    taken. None means the line is gone.
    """
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and row["old"] in lines[index]:
        return index
    found = [i for i, line in enumerate(lines) if row["old"] in line]
    return min(found, key=lambda i: abs(i - index)) if found else None


def apply(row, root):
    """Apply a row to the tree under root; returns the line number used, or None."""
    target = root / row["file"]
    if not target.exists():
        return None
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return index + 1


def heavy_first(row):
    """Rows whose bench takes longest to build start first, so they do not end up at the tail."""
    order = ("dv/top/", "dv/unit/core/", "dv/unit/datapath/", "dv/unit/rate_recovery/",
             "dv/unit/planner/")
    test = row["test"]
    return next((rank for rank, prefix in enumerate(order) if test.startswith(prefix)), len(order))


def run_one(row, timeout):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    line = apply(row, work)
    if line is None:
        shutil.rmtree(work, ignore_errors=True)
        return row, "line gone", None
    # Each row names the cheapest tests that kill it (pytest node ids), so the mutant copy
    # builds its bench once and runs only those cases.
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
               "-p", "no:xdist", *row["test"].split()]
    # The copies share the object cache of the tree, which the tests have filled, so a
    # copy recompiles only the C++ files that its changed line touches.
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR",
                                                     str(ROOT / "build" / "ccache")))
    try:
        proc = subprocess.run(command, cwd=work, capture_output=True, text=True,
                              timeout=timeout, env=env)
        log = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired as expired:
        log = f"{expired.stdout or ''}{expired.stderr or ''}\ntimed out after {timeout} s"
        code = None
    (work.parent / f"m{row['id']}.log").write_text(log)
    if code is None:
        return row, "timed out", line
    if code == 0:
        return row, "survived", line
    # Verilator and make errors mean the copy did not build. An assertion that fires in
    # simulation also prints %Error, and that is a kill.
    if re.search(r"%Error: Exiting due to|make: \*\*\*", log):
        return row, "build error", line
    if code != 1 or not re.search(r"\b\d+ failed\b", log):
        # Exit codes 2 to 5 mean the tests never ran: a wrong node id, a collection error
        return row, f"did not run (pytest exit {code})", line
    shutil.rmtree(work, ignore_errors=True)
    return row, "killed", line


def prove_one(row):
    proc = subprocess.run([sys.executable, str(ROOT / "dv" / "mutants" / "equiv" / "equiv.py"),
                           "--jobs", "2", row["id"]], cwd=ROOT, capture_output=True, text=True)
    (ROOT / "build" / "mutants" / f"m{row['id']}.log").write_text(proc.stdout + proc.stderr)
    print(proc.stdout.strip())
    return row, row["resolution"].split(":")[0] if proc.returncode == 0 else "not proved", None


def run(args):
    units = set(args.units)
    table = DIRECTED if args.directed else TABLE
    rows = [row for row in read_table(table) if row["unit"] in units
            and (not args.ids or int(row["id"]) in args.ids)]
    if not rows:
        print("no mutants selected")
        return 1
    # A row that no test can kill carries its eqy proof, rerun here. An open row is a
    # survivor listed among the known issues: it still runs, but does not fail the target.
    proved = [row for row in rows if row.get("resolution", "").startswith(("equivalent", "waived"))]
    tested = sorted((row for row in rows if row not in proved), key=heavy_first)
    if sum(row["resolution"].startswith("waived") for row in proved) > 2:
        print("more than two mutants waived")
        return 1
    # The proofs take longest and build no testbench, so they start first. CI runs them
    # beside the tests and the test runs afterwards, when the object cache is full.
    if args.only == "proofs":
        tested = []
    elif args.only == "runs":
        proved = []
    if not tested + proved:
        print("no mutants of that kind selected")
        return 0

    def one(row):
        started = time.monotonic()
        result = prove_one(row) if row in proved else run_one(row, args.timeout)
        return (*result, time.monotonic() - started)

    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(one, proved + tested))
    results.sort(key=lambda result: int(result[0]["id"]))
    failed = 0
    known = 0
    for row, verdict, line, seconds in results:
        if verdict == "survived" and row.get("resolution", "").startswith("open"):
            verdict = "survived, known issue"
            known += 1
        elif verdict not in ("killed", "equivalent", "waived"):
            failed += 1
        where = f"{row['file']}:{line or row['line']}"
        moved = f" (drawn at line {row['line']})" if line and str(line) != row["line"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<10} {where}{moved} {verdict} "
              f"[{seconds:.0f} s]")
    print(f"mutants killed or proved equivalent: {len(results) - failed - known} of {len(results)}, "
          f"known survivors {known}, failures {failed}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--unit", required=True)
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--control", type=int, required=True, help="how many of them in control logic")
    p_draw.add_argument("--seed", type=int, required=True)
    p_draw.add_argument("--test", required=True)
    p_draw.add_argument("files", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count())
    p_run.add_argument("--timeout", type=int, default=3600, help="seconds per mutant")
    p_run.add_argument("--ids", type=int, nargs="*", help="only these rows")
    p_run.add_argument("--only", choices=("proofs", "runs"),
                       help="only the eqy proofs, or only the test runs")
    p_run.add_argument("--directed", action="store_true",
                       help="the rows placed by hand (directed.tsv) instead of the drawn ones")
    p_run.add_argument("units", nargs="+")
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
