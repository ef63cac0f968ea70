from dataclasses import dataclass

from . import planner as pl

BUILDS = {"large": dict(paths=8, pe=64), "small": dict(paths=4, pe=16)}

FORK_PASS_CYCLES = 6
PLAIN_PASS_CYCLES = 3
SUM_LATENCY = 2
FRONT_CYCLES = {"large": 90, "small": 100}  # rate recovery and copy, overlapped with planning
FINAL_CYCLES = 15


def ceil_div(a, b):
    return -(-a // b)


@dataclass
class Budget:
    node_counts: dict
    leaves: int
    fg_steps: int
    fg_issue: int
    sum_cycles: int
    fork_passes: int
    crc_passes: int
    frozen_passes: int

    def total(self, build, step_latency=1):
        rows = self.rows(build, step_latency)
        return sum(value for _, value in rows)

    def rows(self, build, step_latency=1):
        return [
            ("rate recovery and copy, overlapped with planning", FRONT_CYCLES[build]),
            ("f and g steps", self.fg_issue + step_latency * self.fg_steps),
            ("rate-0 and REP sums", self.sum_cycles),
            ("fork passes", FORK_PASS_CYCLES * self.fork_passes),
            ("CRC passes", PLAIN_PASS_CYCLES * self.crc_passes),
            ("frozen passes (rate-0, SPC first leaf)", PLAIN_PASS_CYCLES * self.frozen_passes),
            ("selection and payload read-out", FINAL_CYCLES),
        ]


def _node_cost(plan, node, pe):
    kinds = plan.leaf_kind[node.leaf:node.leaf + node.size]
    if node.kind in (pl.RATE0, pl.REP):
        passes = FORK_PASS_CYCLES if node.kind == pl.REP and not node.rep_crc else PLAIN_PASS_CYCLES
        return ceil_div(node.size, 2 * pe) + SUM_LATENCY + passes
    if node.kind == pl.INFO:
        return FORK_PASS_CYCLES
    if node.kind == pl.CRC_LEAF:
        return PLAIN_PASS_CYCLES
    frozen = int((kinds == pl.FROZEN).sum())
    return PLAIN_PASS_CYCLES * frozen + FORK_PASS_CYCLES * (node.size - frozen)


def progress(plan, build, step_latency=1):
    """Decode cycles spent when each node ends: list of (last leaf, cumulative cycles).

    Rate recovery, selection and read-out are left out.
    """
    pe = BUILDS[build]["pe"]
    nodes = {(node.size_log2, node.leaf): node for node in plan.nodes}
    out = []
    spent = 0

    def walk(stage, leaf):
        nonlocal spent
        node = nodes.get((stage, leaf))
        if node is not None:
            spent += _node_cost(plan, node, pe)
            out.append((node.last_leaf, spent))
            return
        half = 1 << (stage - 1)
        spent += ceil_div(half, pe) + step_latency
        walk(stage - 1, leaf)
        spent += ceil_div(half, pe) + step_latency
        walk(stage - 1, leaf + half)

    walk(plan.n_log2, 0)
    return out


def cycle_fraction(plan, build, et_index, step_latency=1):
    """Share of the decode cycles spent up to the node that holds leaf et_index."""
    steps = progress(plan, build, step_latency)
    total = steps[-1][1]
    for last_leaf, spent in steps:
        if et_index <= last_leaf:
            return spent / total
    return 1.0


def plan_budget(plan, build):
    pe = BUILDS[build]["pe"]
    counts = plan.node_counts()
    special = {(node.size_log2, node.leaf) for node in plan.nodes}
    steps = 0
    issue = 0

    def walk(stage, leaf):
        nonlocal steps, issue
        if (stage, leaf) in special:
            return
        half = 1 << (stage - 1)
        steps += 2
        issue += 2 * ceil_div(half, pe)
        walk(stage - 1, leaf)
        walk(stage - 1, leaf + half)

    walk(plan.n_log2, 0)
    sums = 0
    forks = crc = frozen = 0
    for node in plan.nodes:
        kinds = plan.leaf_kind[node.leaf:node.leaf + node.size]
        if node.kind in (pl.RATE0, pl.REP):
            sums += ceil_div(node.size, 2 * pe) + SUM_LATENCY
        if node.kind == pl.RATE0:
            frozen += 1
        elif node.kind == pl.REP:
            if node.rep_crc:
                crc += 1
            else:
                forks += 1
        elif node.kind == pl.CRC_LEAF:
            crc += 1
        elif node.kind == pl.INFO:
            forks += 1
        else:
            frozen += int((kinds == pl.FROZEN).sum())
            forks += int((kinds == pl.PAYLOAD).sum())
    leaves = counts[pl.INFO] + counts[pl.CRC_LEAF]
    return Budget(counts, leaves, steps, issue, sums, forks, crc, frozen)
