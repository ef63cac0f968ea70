#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[2]
BUILDS = ("large", "small")
TARGET = 90.0
ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = []
    for line in Path(path).read_text().splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        points.append((fields, int(count)))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            body = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            out.write(f"C '{body}' {count}\n")


def point_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# EXCLUSIONS
def read_exclusions(path):
    """Rules of the form `kind | files | pattern | reason`, every field required."""
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 4 or not all(fields) or fields[0] not in ("block", "function", "line"):
            sys.exit(f"{path}:{number}: expected `block|function|line | files | pattern | reason`")
        rules.append(dict(kind=fields[0], files=fields[1], pattern=re.compile(fields[2]),
                          reason=fields[3], used=0))
    return rules


EXCLUDED = {}


def excluded_lines(rtl_file, rules):
    """Source lines of one RTL file that the rules exclude, with the rule for each."""
    if rtl_file in EXCLUDED:
        return EXCLUDED[rtl_file]
    text = (REPO / rtl_file).read_text().splitlines()
    out = {}
    for rule in rules:
        if not fnmatch.fnmatch(rtl_file, rule["files"]):
            continue
        depth = 0
        for number, source in enumerate(text, 1):
            if rule["kind"] == "line":
                if rule["pattern"].search(source):
                    out.setdefault(number, rule)
                continue
            if rule["kind"] == "function":
                if depth == 0 and rule["pattern"].search(source):
                    depth = 1
                if depth:
                    out.setdefault(number, rule)
                    if re.match(r"\s*endfunction\b", source):
                        depth = 0
                continue
            # A block runs from its opening line to the `endif that closes it
            if depth == 0:
                if rule["pattern"].search(source):
                    depth = 1
                    out.setdefault(number, rule)
                continue
            out.setdefault(number, rule)
            if re.match(r"\s*`ifn?def\b", source):
                depth += 1
            elif re.match(r"\s*`endif\b", source):
                depth -= 1
    EXCLUDED[rtl_file] = out
    return out


# MERGE AND COUNT
def merge(out, inputs):
    subprocess.run(["verilator_coverage", "--write", str(out), *map(str, inputs)], check=True)


def clean(merged, cleaned, rules):
    """Points of rtl/ only, with repository paths, and the excluded ones set apart."""
    kept, dropped = [], []
    for fields, count in read_points(merged):
        match = re.search(r"(?:^|/)((?:rtl|dv/coverage)/[^/].*)$", fields.get("f", ""))
        if not match:
            continue
        fields["f"] = match.group(1)
        if fields.get("t") == "user":
            kept.append((fields, count))
            continue
        if not fields["f"].startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        skip = excluded_lines(fields["f"], rules)
        # A point is excluded when every line of its statements is, and a line rule leaves
        # the branch points that hold no statement (the arm that falls through an if)
        lines = point_lines(fields)
        rule = skip[min(lines)] if lines <= skip.keys() else None
        if rule is not None and rule["kind"] == "line" and "S" not in fields:
            rule = None
        if rule is None:
            kept.append((fields, count))
        else:
            rule["used"] += 1
            dropped.append((fields, count))
    write_points(cleaned, kept)
    return dropped


def figures(points):
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            covers[re.split(r"\.|__DOT__", fields["h"])[-1]] += count
            continue
        for number in point_lines(fields):
            lines[(fields["f"], number)] += count
        if fields["t"] == "branch" or fields.get("o") in ARMS:
            branches[(fields["f"], fields["l"], fields.get("n"), fields.get("o"))] += count
    return lines, branches, covers


def expected_failures(junit):
    """Node ids that the last make test recorded as expected failures."""
    if not junit.exists():
        return set()
    out = set()
    for case in ElementTree.parse(junit).iter("testcase"):
        skipped = case.find("skipped")
        if skipped is not None and skipped.get("type") == "pytest.xfail":
            out.add(case.get("classname").replace(".", "/") + ".py::" + case.get("name"))
    return out


def percent(table):
    hit = sum(1 for count in table.values() if count)
    return hit, len(table), 100.0 * hit / max(1, len(table))


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data of make test.")
    parser.add_argument("--data", type=Path, default=REPO / "build" / "coverage" / "data")
    parser.add_argument("--out", type=Path, default=REPO / "build" / "coverage")
    args = parser.parse_args()
    rules = read_exclusions(Path(__file__).parent / "exclusions.txt")
    # Modules with procedural code, which must have line data in every build
    modules = []
    for name in (REPO / "rtl" / "gsk.f").read_text().split():
        if name.endswith("_pkg.sv"):
            continue
        skip = excluded_lines(name, rules)
        text = (REPO / name).read_text().splitlines()
        if any(re.search(r"\b(always\w*|function)\b", line)
               for number, line in enumerate(text, 1) if number not in skip):
            modules.append(name)
    declared = set()
    for bind in sorted(Path(__file__).parent.glob("*.sv")):
        declared |= set(re.findall(r"^\s*(\w+)\s*:\s*\n\s*cover property", bind.read_text(),
                                   re.M))
    problems = []
    merged = {}
    xfailed = expected_failures(args.out / "tests.xml")

    for build in BUILDS:
        folder = args.data / build
        data = sorted(folder.glob("*.dat"))
        runs = sorted(folder.glob("*.run"))
        missing = [run for run in runs if not run.with_suffix(".dat").exists()]
        known = [run.stem for run in missing if run.read_text().strip() in xfailed]
        lost = [run.stem for run in missing if run.stem not in known]
        if not data:
            problems.append(f"{build}: no coverage data in {folder}")
            continue
        if known:
            print(f"{build}: expected failures that left no data: {', '.join(known)}")
        if lost:
            problems.append(f"{build}: runs without a data file: {', '.join(lost)}")
        merge(args.out / f"{build}-raw.dat", data)
        clean(args.out / f"{build}-raw.dat", args.out / f"{build}.dat", rules)
        merge(args.out / f"{build}.dat", [args.out / f"{build}.dat"])
        merged[build] = args.out / f"{build}.dat"
        print(f"{build}: {len(data)} data files")

    if len(merged) == len(BUILDS):
        merge(args.out / "total.dat", merged.values())
        merged["total"] = args.out / "total.dat"

    print(f"\n{'build':8} {'lines':>20} {'branches':>20}")
    for name, path in merged.items():
        lines, branches, covers = figures(read_points(path))
        line_hit, line_all, line_pc = percent(lines)
        branch_hit, branch_all, branch_pc = percent(branches)
        print(f"{name:8} {line_hit:6}/{line_all:6} {line_pc:5.1f} % "
              f"{branch_hit:6}/{branch_all:6} {branch_pc:5.1f} %")
        if not lines or not branches or not covers:
            problems.append(f"{name}: line, branch or cover data missing")
        for label, value in (("lines", line_pc), ("branches", branch_pc)):
            if value < TARGET:
                problems.append(f"{name}: {label} {value:.1f} % below {TARGET:.0f} %")
        seen = {file for file, _ in lines}
        absent = [module for module in modules if module not in seen]
        if absent:
            problems.append(f"{name}: no line data for {', '.join(absent)}")
        missed = sorted(label for label, count in covers.items() if not count)
        if name == "total":
            missed += sorted(declared - covers.keys())
        if missed:
            problems.append(f"{name}: cover points never hit: {', '.join(missed)}")
        units = defaultdict(lambda: [0, 0, 0, 0])
        for table, offset in ((lines, 0), (branches, 2)):
            for key, count in table.items():
                unit = units[key[0].split("/")[1]]
                unit[offset] += bool(count)
                unit[offset + 1] += 1
        print("  " + "  ".join(f"{unit} {hit_l * 100 / all_l:.1f}/{hit_b * 100 / max(1, all_b):.1f}"
                               for unit, (hit_l, all_l, hit_b, all_b) in sorted(units.items())))
        with open(args.out / f"{name}-uncovered.txt", "w") as out:
            for (file, number), count in sorted(lines.items()):
                if not count:
                    source = (REPO / file).read_text().splitlines()[number - 1].strip()
                    out.write(f"{file}:{number}: {source}\n")
            for (file, number, column, arm), count in sorted(branches.items()):
                if not count:
                    out.write(f"{file}:{number}:{column}: {arm} arm never taken\n")
        (args.out / f"{name}-covers.txt").write_text(
            "".join(f"{label} {covers[label]}\n" for label in sorted(covers)))
        annotate = args.out / f"annotate-{name}"
        subprocess.run(["verilator_coverage", "--annotate", str(annotate),
                        "--annotate-min", "1", str(path)], check=True, cwd=REPO,
                       stdout=subprocess.DEVNULL)

    print("\ncover point " + " ".join(f"{name:>8}" for name in merged))
    tables = {name: dict(line.split() for line in
                         (args.out / f"{name}-covers.txt").read_text().splitlines())
              for name in merged}
    for label in sorted(set().union(*tables.values()) if tables else ()):
        print(f"{label:26} " + " ".join(f"{tables[name].get(label, '-'):>8}"
                                        for name in merged))

    for rule in rules:
        print(f"exclusion `{rule['pattern'].pattern}` in {rule['files']}: {rule['used']} points")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
