from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np

from . import planner as pl
from .banks import BankTable
from .coding import llr_scale

INT_MAX = 127
METRIC_MAX = 0xFFFF
OFFSET_MAX = 0xFFFFFF
METRIC_NONE = OFFSET_MAX
MAX_PATHS = 8
SCALE_MAX = 0xFFFF
FACTOR_MAX = 0xFF
LIMIT_FRACTION = 8  # the limit counts 1/256 metric units
GATE_SHIFT = 4  # GATE_FACTOR counts sixteenths of S / N


def f_op(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a ^ b) < 0, -magnitude, magnitude)


def g_op(a, b, u, limit=INT_MAX):
    return np.minimum(np.maximum(b + np.where(u != 0, -a, a), -limit), limit)


def sat_add(a, b, limit=INT_MAX):
    return np.minimum(np.maximum(a + b, -limit), limit)


def hard(x):
    return (x < 0).astype(np.int64)


@dataclass
class DecodeResult:
    """Outcome of one decode task, field for field as gsk_task_result_t (cycles excepted)."""

    detected: bool
    payload: np.ndarray  # a_0..a_{A-1}
    rnti_index: int
    metric: int  # absolute winning metric, 24-bit, 0 when not detected
    path_metrics: list  # absolute final metric of path 0..7, METRIC_NONE when inactive
    selected_path: int
    et_index: int  # last leaf of the pass that left no survivor, N when the decode ran out
    fork_passes: int = 0
    plain_passes: int = 0
    crc_checks: np.ndarray = field(default=None, repr=False)  # active paths at each CRC bit p_j
    crc_kills: np.ndarray = field(default=None, repr=False)  # of those, killed by the CRC rule
    crc_flips: np.ndarray = field(default=None, repr=False)  # of those, taken through the gate
    crc_mismatches: np.ndarray = field(default=None, repr=False)  # abs(lambda) histogram per p_j
    decided: np.ndarray = field(default=None, repr=False)  # u of every path index
    bank_log: list = field(default=None, repr=False)

    @property
    def payload_int(self):
        """Payload as an integer with a_0 at bit 0."""
        return sum(int(b) << i for i, b in enumerate(self.payload))


class Limit(NamedTuple):
    """BASE_FACTOR and SLOPE_FACTOR of the descriptor, 8 bits each."""

    base_factor: int
    slope_factor: int

    def start(self, scale):
        """Limit before leaf 0, in 1/256 metric units (24 bits)."""
        return scale * self.base_factor

    def step(self, scale, n_log2):
        """Rise of the limit per leaf, in 1/256 metric units (14 bits), truncated."""
        return (scale * self.slope_factor) >> n_log2


def crc_gate(scale, gate_factor, n_log2, list_size, limit_on=True):
    """CRC gate of a task: a mismatching CRC bit below it is taken at its cost, not killed.

    The gate needs the limit beside it, so it is 0 with the limit off, as it is at L = 1.
    """
    if list_size == 1 or not limit_on:
        return 0
    return min(INT_MAX, (scale * gate_factor) >> (n_log2 + GATE_SHIFT))


def crc_agreement(j, hd, expected, mask, rnti):
    """Paths whose hard decision meets CRC bit p_j, and their RNTI masks after it.

    The first 8 bits compare with the expected bit. The last 16 are scrambled by the RNTI,
    so each path keeps the listed RNTIs that its decision matches, and a path agrees while
    one is left. The masks of paths that disagree are kept as they were.
    """
    if j < 8:
        return hd == expected, mask
    shift = 15 - (j - 8)
    hd_mask = np.zeros_like(mask)
    for r in range(4):
        listed = (mask >> r) & 1
        wants_one = expected ^ ((rnti[r] >> shift) & 1)
        hd_mask |= (listed & (wants_one == hd)) << r
    agree = hd_mask != 0
    return agree, np.where(agree, hd_mask, mask)


class _Terminated(Exception):
    def __init__(self, leaf):
        super().__init__(leaf)
        self.leaf = leaf


class ListDecoder:
    """CA-SCL decoder state for one task. Use decode() rather than this class."""

    def __init__(self, plan, list_size, rnti=(), rnti_valid=None, scale=0, limit=None,
                 track_banks=False, gate_factor=0, stage_max=INT_MAX):
        if list_size not in (1, 2, 4, 8):
            raise ValueError("list size must be 1, 2, 4 or 8")
        if not 0 <= scale <= SCALE_MAX:
            raise ValueError("the LLR scale is 16 bits, unsigned")
        if limit is not None and not (0 <= limit.base_factor <= FACTOR_MAX
                                      and 0 <= limit.slope_factor <= FACTOR_MAX):
            raise ValueError("BASE_FACTOR and SLOPE_FACTOR are 8 bits, unsigned")
        if not 0 <= gate_factor <= FACTOR_MAX:
            raise ValueError("GATE_FACTOR is 8 bits, unsigned")
        self.plan = plan
        self.size = list_size
        self.scale = int(scale)
        self.stage_max = int(stage_max)

        # one path runs without the limit, so that L = 1 decides exactly as SC
        self.limit_rule = limit if list_size > 1 else None
        if self.limit_rule is not None:
            self.limit_start = self.limit_rule.start(self.scale)
            self.limit_step = self.limit_rule.step(self.scale, plan.n_log2)
        self.gate = crc_gate(self.scale, int(gate_factor), plan.n_log2, list_size,
                              limit is not None)
        self.tail_start = plan.tail_start
        self.rnti = [int(r) & 0xFFFF for r in rnti] + [0] * (4 - len(rnti))
        if rnti_valid is None:
            rnti_valid = (1 << len(rnti)) - 1
        self.rnti_valid = int(rnti_valid) & 0xF
        n = plan.n
        paths = list_size
        self.active = np.zeros(paths, dtype=bool)
        self.active[0] = True
        self.metric = np.zeros(paths, dtype=np.int64)
        self.offset = 0
        self.crc = np.full(paths, plan.crc_init, dtype=np.int64)
        self.mask = np.full(paths, self.rnti_valid, dtype=np.int64)
        # alpha, beta, hold (2N each) and decided (N) side by side, so a clone is one gather
        wide = self.stage_max > INT_MAX
        self.state = np.zeros((paths, 7 * n), dtype=np.int64 if wide else np.int16)
        self.special = {(node.size_log2, node.leaf): node for node in plan.nodes}
        self.visited = []
        self.fork_passes = 0
        self.plain_passes = 0
        self.crc_checks = np.zeros(24, dtype=np.int64)
        self.crc_kills = np.zeros(24, dtype=np.int64)
        self.crc_flips = np.zeros(24, dtype=np.int64)
        self.crc_mismatches = np.zeros((24, INT_MAX + 1), dtype=np.int64)
        self.banks = BankTable(plan.n_log2, paths) if track_banks else None
        self.bank_log = [] if track_banks else None

    # PASSES
    def _normalize(self):
        if not self.active.any():
            return False
        low = int(self.metric[self.active].min())
        self.metric[self.active] -= low
        self.offset = min(self.offset + low, OFFSET_MAX)
        return True

    def _absolute(self, metric):
        return np.minimum(self.offset + metric, OFFSET_MAX)

    def limit(self, leaf):
        """Limit in 1/256 metric units for a pass whose last leaf is given, None when off."""
        if self.limit_rule is None:
            return None
        return self.limit_start + self.limit_step * (leaf + 1)

    def _within(self, metric, leaf):
        limit = self.limit(leaf)
        if limit is None:
            return np.ones(np.shape(metric), dtype=bool)
        return (self._absolute(metric) << LIMIT_FRACTION) <= limit

    @property
    def alpha(self):
        return self.state[:, :2 * self.plan.n]

    @property
    def beta(self):
        return self.state[:, 2 * self.plan.n:4 * self.plan.n]

    @property
    def hold(self):
        return self.state[:, 4 * self.plan.n:6 * self.plan.n]

    @property
    def decided(self):
        return self.state[:, 6 * self.plan.n:]

    def _gather(self, parent):
        source = np.where(parent >= 0, parent, 0)
        self.state = self.state[source]
        self.crc = self.crc[source]
        self.mask = self.mask[source]

    def fork(self, hd, base, flip, leaf):
        """One fork pass. Returns the parent of every new path index (-1 when inactive)."""
        self.fork_passes += 1
        paths = self.size
        penalty = np.stack([base + np.where(hd == 0, 0, flip), base + np.where(hd == 1, 0, flip)],
                           axis=1)
        fork_metric = np.minimum(self.metric[:, None] + penalty, METRIC_MAX)
        eligible = self.active[:, None] & self._within(fork_metric, leaf)
        metric_list = fork_metric.tolist()
        eligible_list = eligible.tolist()
        forks = sorted((metric_list[p][b], p, b)
                       for p in range(paths) for b in range(2) if eligible_list[p][b])
        kept = [[False, False] for _ in range(paths)]
        for _, p, b in forks[:paths]:
            kept[p][b] = True
        parent = [-1] * paths
        bit = [0] * paths
        for p in range(paths):
            if kept[p][0] or kept[p][1]:
                parent[p] = p
                bit[p] = 0 if kept[p][0] else 1
        free = [i for i in range(paths) if parent[i] < 0]
        for p in range(paths):
            if kept[p][0] and kept[p][1]:
                child = free.pop(0)
                parent[child] = p
                bit[child] = 1
        new_metric = [metric_list[q][b] if q >= 0 else 0 for q, b in zip(parent, bit)]
        parent = np.array(parent, dtype=np.int64)
        bit = np.array(bit, dtype=np.int64)
        self._gather(parent)
        self.metric = np.array(new_metric, dtype=np.int64)
        self.active = parent >= 0
        if self.banks is not None:
            self.banks.clone(parent)
            self.bank_log.append(("clone", leaf, self.banks.snapshot()))
        if not self._normalize():
            raise _Terminated(leaf)
        return parent, bit

    def plain(self, penalty, leaf, crc_index=None, llr=None):
        """One pass without a fork: penalty, CRC rule, limit kill, normalization.

        At a CRC bit llr is the decision LLR of every path, and the bits each path takes are
        returned.
        """
        self.plain_passes += 1
        self.metric = np.where(self.active, np.minimum(self.metric + penalty, METRIC_MAX), 0)
        bits = None
        if crc_index is not None:
            bits = self._crc_check(crc_index, llr)
        self.active &= self._within(self.metric, leaf)
        if self.banks is not None:
            self.banks.clone(np.where(self.active, np.arange(self.size), -1))
            self.bank_log.append(("retire", leaf, self.banks.snapshot()))
        if not self._normalize():
            raise _Terminated(leaf)
        return bits

    def gate_at(self, j):
        """Gate at CRC bit p_j. The CRC bits after the last payload bit keep the hard rule."""
        return self.gate if j < self.tail_start else 0

    def _crc_check(self, j, llr):
        """Gated CRC rule at CRC bit p_j. Returns the bit each path takes."""
        hd = hard(llr)
        magnitude = np.abs(llr)
        expected = (self.crc >> (23 - j)) & 1
        agree, self.mask = crc_agreement(j, hd, expected, self.mask, self.rnti)

        # a mismatch below the gate takes the other bit, which every RNTI left expects
        flip = ~agree & (magnitude < self.gate_at(j))
        self.crc_checks[j] += int(self.active.sum())
        np.add.at(self.crc_mismatches[j], np.minimum(magnitude, INT_MAX)[self.active & ~agree], 1)
        self.crc_kills[j] += int((self.active & ~(agree | flip)).sum())
        self.crc_flips[j] += int((self.active & flip).sum())
        self.active &= agree | flip
        self.metric = np.where(self.active & flip,
                               np.minimum(self.metric + magnitude, METRIC_MAX), self.metric)
        return np.where(flip, 1 - hd, hd)

    def _decide(self, leaf, bits):
        self.decided[:, leaf] = bits
        if self.plan.leaf_kind[leaf] == pl.PAYLOAD:
            row = self.plan.rows[self.plan.leaf_index[leaf]] if len(self.plan.rows) else 0
            self.crc = np.where(bits == 1, self.crc ^ row, self.crc)

    def info_leaf(self, llr, leaf):
        """Decision of one information or CRC leaf from its LLR. Returns the bits and the parent."""
        hd = hard(llr)
        if self.plan.leaf_kind[leaf] == pl.CRC:
            bits = self.plain(np.zeros(self.size, dtype=np.int64), leaf,
                              self.plan.leaf_index[leaf], llr)
            self._decide(leaf, bits)
            return bits, None
        parent, bit = self.fork(hd, np.zeros(self.size, dtype=np.int64), np.abs(llr), leaf)
        self._decide(leaf, bit)
        return bit, parent

    def frozen_leaf(self, llr, leaf):
        self.plain(np.where(llr < 0, -llr, 0), leaf)
        return np.zeros(self.size, dtype=np.int64)

    # NODES
    def _rate0(self, alpha, node):
        self.plain(np.where(alpha < 0, -alpha, 0).sum(axis=1), node.last_leaf)
        return np.zeros_like(alpha)

    def _rep(self, alpha, node):
        h = alpha.copy()
        m = node.size // 2
        while m >= 1:
            h[:, :m] = sat_add(h[:, :m], h[:, m:2 * m], self.stage_max)
            m //= 2
        llr = h[:, 0]
        hd = hard(llr)
        disagree = np.where(hd[:, None] == 0, alpha < 0, alpha > 0)
        base = np.where(disagree, np.abs(alpha), 0).sum(axis=1)
        leaf = node.last_leaf
        if node.rep_crc:
            bits = self.plain(base, leaf, self.plan.leaf_index[leaf], llr)
        else:
            _, bits = self.fork(hd, base, np.abs(llr), leaf)
        self._decide(leaf, bits)
        return np.repeat(bits[:, None], node.size, axis=1)

    def _leaf_step(self, llr, leaf, local):
        """Decide one leaf inside a rate-1 or SPC node and regather the node's local arrays."""
        if self.plan.leaf_kind[leaf] == pl.FROZEN:
            return self.frozen_leaf(llr, leaf), local
        bits, parent = self.info_leaf(llr, leaf)
        if parent is not None:
            source = np.where(parent >= 0, parent, 0)
            local = [array[source] for array in local]
        return bits, local

    def _small(self, alpha, node):
        """Exact in-node SC of a rate-1 (size 2 or 4) or SPC (size 4) node."""
        leaf = node.leaf
        if node.size == 2:
            u0, (alpha,) = self._leaf_step(f_op(alpha[:, 0], alpha[:, 1]), leaf, [alpha])
            u1, (alpha, u0) = self._leaf_step(g_op(alpha[:, 0], alpha[:, 1], u0, self.stage_max),
                                              leaf + 1,
                                              [alpha, u0])
            return np.stack([u0 ^ u1, u1], axis=1)
        b0 = f_op(alpha[:, 0], alpha[:, 2])
        b1 = f_op(alpha[:, 1], alpha[:, 3])
        u0, (alpha, b0, b1) = self._leaf_step(f_op(b0, b1), leaf, [alpha, b0, b1])
        u1, (alpha, b0, b1, u0) = self._leaf_step(g_op(b0, b1, u0, self.stage_max), leaf + 1,
                                                  [alpha, b0, b1, u0])
        v0 = u0 ^ u1
        v1 = u1
        c0 = g_op(alpha[:, 0], alpha[:, 2], v0, self.stage_max)
        c1 = g_op(alpha[:, 1], alpha[:, 3], v1, self.stage_max)
        u2, (v0, v1, c0, c1) = self._leaf_step(f_op(c0, c1), leaf + 2, [v0, v1, c0, c1])
        u3, (v0, v1, u2) = self._leaf_step(g_op(c0, c1, u2, self.stage_max), leaf + 3,
                                           [v0, v1, u2])
        return np.stack([v0 ^ u2 ^ u3, v1 ^ u3, u2 ^ u3, u3], axis=1)

    def _execute(self, node, stage):
        alpha = self.alpha[:, 1 << stage:2 << stage].copy()
        if node.kind == pl.RATE0:
            beta = self._rate0(alpha, node)
        elif node.kind == pl.REP:
            beta = self._rep(alpha, node)
        elif node.kind in (pl.RATE1, pl.SPC):
            beta = self._small(alpha, node)
        else:
            beta, _ = self.info_leaf(alpha[:, 0], node.leaf)
            beta = beta[:, None]
        self.beta[:, 1 << stage:2 << stage] = beta

    def _write_stage(self, stage, values):
        self.alpha[:, 1 << stage:2 << stage] = values
        if self.banks is not None:
            self.banks.alloc(stage, self.active)
            self.bank_log.append(("alloc", stage, self.banks.snapshot()))

    def _walk(self, stage, leaf):
        node = self.special.get((stage, leaf))
        if node is not None:
            self.visited.append(node)
            self._execute(node, stage)
            return
        half = 1 << (stage - 1)
        alpha = self.alpha[:, 1 << stage:2 << stage]
        self._write_stage(stage - 1, f_op(alpha[:, :half], alpha[:, half:]))
        self._walk(stage - 1, leaf)
        self.hold[:, half:2 * half] = self.beta[:, half:2 * half]
        alpha = self.alpha[:, 1 << stage:2 << stage]
        self._write_stage(stage - 1, g_op(alpha[:, :half], alpha[:, half:],
                                          self.hold[:, half:2 * half], self.stage_max))
        self._walk(stage - 1, leaf + half)
        left = self.hold[:, half:2 * half]
        right = self.beta[:, half:2 * half]
        self.beta[:, 1 << stage:2 << stage] = np.concatenate([left ^ right, right], axis=1)

    def run(self, llrs):
        n = self.plan.n
        self.alpha[:, n:] = np.asarray(llrs, dtype=np.int64)[None, :]
        try:
            self._walk(self.plan.n_log2, 0)
            et_index = n
        except _Terminated as stop:
            et_index = stop.leaf
        return self._result(et_index)

    def _result(self, et_index):
        plan = self.plan
        path_metrics = [METRIC_NONE] * MAX_PATHS
        for p in range(self.size):
            if self.active[p]:
                path_metrics[p] = int(self._absolute(self.metric[p]))
        detected = bool(self.active.any())
        payload = np.zeros(plan.a, dtype=np.int8)
        rnti_index = 0
        metric = 0
        selected = 0
        if detected:
            order = [(int(self.metric[p]), p) for p in range(self.size) if self.active[p]]
            _, selected = min(order)
            metric = path_metrics[selected]
            winner = self.decided[selected]
            for bit in plan.info:
                if not bit.is_crc:
                    payload[bit.index] = winner[bit.leaf]
            if plan.crc_init or any(bit.is_crc for bit in plan.info):
                mask = int(self.mask[selected])
                rnti_index = (mask & -mask).bit_length() - 1 if mask else 0
        decided = self.decided.copy()
        decided[~self.active] = 0
        return DecodeResult(detected, payload, rnti_index, metric, path_metrics, selected,
                            et_index, self.fork_passes, self.plain_passes, self.crc_checks,
                            self.crc_kills, self.crc_flips, self.crc_mismatches, decided,
                            self.bank_log)


def decode(plan, llrs, list_size=8, rnti=(), rnti_valid=None, limit=None, scale=None,
           track_banks=False, gate_factor=0, stage_max=INT_MAX):
    """Decode one task.

    plan: planner.Plan (dci_plan or plain_plan). llrs: N recovered LLRs (7-bit, d_0 first).
    rnti: up to four 16-bit RNTIs; rnti_valid: 4-bit mask of listed entries (all given by
    default). limit: Limit of the descriptor, None when LIMIT_ENABLE is clear. scale: the
    16-bit LLR scale S that rate recovery forms, computed from llrs and the plan's code when
    not given. gate_factor: GATE_FACTOR of the descriptor, 0 for the hard CRC rule.
    stage_max: saturation of the stage LLRs. Only model experiments change it from the
    core's 127, and the 16-bit metric is kept as it is.
    """
    if scale is None:
        scale = llr_scale(llrs, plan.code)
    decoder = ListDecoder(plan, list_size, rnti, rnti_valid, scale, limit, track_banks,
                          gate_factor, stage_max)
    result = decoder.run(llrs)
    if result.et_index == plan.n and decoder.visited != plan.nodes:
        raise AssertionError("walk order differs from the node list")
    return result
