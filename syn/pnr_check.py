#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {"unclocked": "unclocked register pins", "unconstrained": "unconstrained endpoints",
          "loops": "combinational loops"}


class Missing(Exception):
    pass


def metrics(path, keys):
    if not path.exists():
        raise Missing(f"{path} is missing")
    data = json.loads(path.read_text())
    absent = [key for key in keys if key not in data]
    if absent:
        raise Missing(f"{path.name} has no {', '.join(absent)}")
    return {key: data[key] for key in keys}


def stated_period():
    sdc = Path(__file__).with_name("gsk.sdc")
    match = re.search(r"^set clk_period (\S+)$", sdc.read_text(), re.MULTILINE)
    if not match:
        raise Missing(f"{sdc.name} sets no clk_period")
    return float(match.group(1))


def signoff(path, final_odb):
    if not path.exists():
        raise Missing(f"{path} is missing")
    if not final_odb.exists():
        raise Missing(f"{final_odb} is missing")
    if path.stat().st_mtime < final_odb.stat().st_mtime:
        raise Missing(f"{path.name} is older than {final_odb.name}")
    slack = {}
    clear = {}
    latency = {}
    clocks = []
    ports = None
    checks = {}
    drc = None
    unrouted = None
    for line in path.read_text().splitlines():
        fields = line.split()
        try:
            if fields[:1] == ["clock"] and len(fields) >= 3:
                clocks.append((fields[1], float(fields[2]), fields[3:]))
            elif fields[:1] == ["ports"] and len(fields) == 3:
                ports = (int(fields[1]), int(fields[2]))
            elif fields[:1] == ["check"] and len(fields) == 3:
                checks[fields[1]] = int(fields[2])
            elif fields[:1] == ["drc"] and len(fields) == 2:
                drc = int(fields[1])
            elif fields[:1] == ["slack"] and len(fields) == 4:
                slack[(fields[1], fields[2])] = float(fields[3])
            elif fields[:1] in (["recovery"], ["removal"]) and len(fields) == 3 \
                    and fields[2] != "none":
                clear[(fields[1], fields[0])] = None if fields[2] == "unused" else float(fields[2])
            elif fields[:1] == ["latency"] and len(fields) == 4:
                latency[fields[1]] = (float(fields[2]), float(fields[3]))
            elif fields[:1] == ["unrouted"] and len(fields) == 2:
                unrouted = int(fields[1])
        except ValueError:
            raise Missing(f"{path.name} has an unreadable line '{line}'")
    absent = [f"{corner} {check}" for corner in CORNERS for check in ("max", "min")
              if (corner, check) not in slack]
    absent += [f"{corner} {check}" for corner in CORNERS for check in ("recovery", "removal")
               if (corner, check) not in clear]
    absent += [f"{corner} latency" for corner in CORNERS if corner not in latency]
    absent += [f"the {check} count" for check in CHECKS if check not in checks]
    if not clocks:
        absent.append("clocks")
    absent += [label for value, label in ((ports, "the port count"), (drc, "the DRC count"),
                                          (unrouted, "the unrouted count")) if value is None]
    if absent:
        raise Missing(f"{path.name} lacks {', '.join(absent)}")
    return slack, clear, latency, clocks, ports, checks, drc, unrouted


def run_cost(log_dir):
    """Wall time summed over the flow's steps and the largest peak memory of any step."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    pattern = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")
    for log in sorted(log_dir.glob("*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        for match in pattern.finditer(log.read_text(errors="replace")):
            parts = [float(part) for part in match.group(1).split(":")]
            seconds += sum(value * 60 ** index for index, value in enumerate(reversed(parts)))
            peak_kb = max(peak_kb, int(match.group(2)))
            steps += 1
    if steps == 0:
        raise Missing(f"no step times in {log_dir}")
    return seconds, peak_kb


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_check.py WORK_HOME DESIGN_NICKNAME")
        return 2
    work, name = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"
    results = work / "results" / "asap7" / name / "base"
    failures = []
    try:
        final = metrics(logs / "6_report.json", [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__core__area"])
        route = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        slack, clear, latency, clocks, ports, checks, drc, unrouted = signoff(
            reports / "6_gsk_signoff.rpt", results / "6_final.odb")
        period = stated_period()
        seconds, peak_kb = run_cost(logs)
    except (Missing, ValueError) as error:
        print(f"{name}: FAIL, {error}")
        return 1

    route_drc = int(route["detailedroute__route__drc_errors"])
    rows = [
        ("standard cells", final["finish__design__instance__count__stdcell"]),
        ("macros", final["finish__design__instance__count__macros"]),
        ("cell area (um2)", f"{final['finish__design__instance__area']:.1f}"),
        ("core area (um2)", f"{final['finish__design__core__area']:.1f}"),
        ("router DRC violations", drc),
        ("unrouted nets", unrouted),
        ("clocks", ", ".join(f"{clock} {value:.1f} ps on {' '.join(sources) or 'no port'}"
                             for clock, value, sources in clocks)),
        ("ports", ports[0]),
        ("ports lacking delays", ports[1]),
    ]
    rows += [(label, checks[check]) for check, label in CHECKS.items()]
    rows += [(f"{corner} {'setup' if check == 'max' else 'hold'} slack (ps)",
              f"{slack[(corner, check)]:.1f}")
             for corner in CORNERS for check in ("max", "min")]
    rows += [(f"{corner} {check} slack (ps)",
              "no clear pins" if clear[(corner, check)] is None else f"{clear[(corner, check)]:.1f}")
             for corner in CORNERS for check in ("recovery", "removal")]
    rows += [(f"{corner} clock latency (ps)", f"{latency[corner][0]:.1f} to {latency[corner][1]:.1f}")
             for corner in CORNERS]
    rows += [("run time (min)", f"{seconds / 60:.1f}"),
             ("peak memory (GB)", f"{peak_kb / 2 ** 20:.2f}")]
    for label, value in rows:
        print(f"{name}: {label:24} {value}")

    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if route_drc:
        failures.append(f"{route_drc} router DRC violations in the route metrics")
    if [(clock, sources) for clock, _, sources in clocks] != [("clk", ["clk_i"])] \
            or abs(clocks[0][1] - period) > 0.01:
        failures.append(f"clocks differ from clk at {period:.1f} ps on clk_i")
    if ports[0] == 0 or ports[1]:
        failures.append(f"{ports[1]} of {ports[0]} ports lack a min or max delay")
    failures += [f"{checks[check]} {label}" for check, label in CHECKS.items() if checks[check]]
    failures += [f"no timed {corner} {check} path" for (corner, check), value in slack.items()
                 if not math.isfinite(value) or abs(value) >= 1e29]
    failures += [f"negative {corner} {check} slack" for (corner, check), value in slack.items()
                 if value < 0]
    failures += [f"negative {corner} {check} slack" for (corner, check), value in clear.items()
                 if value is not None and value < 0]
    print(f"{name}: {'FAIL, ' + ', '.join(failures) if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
