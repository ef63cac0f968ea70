from dataclasses import dataclass

import numpy as np

from . import planner as pl
from .decoder import crc_agreement


@dataclass
class FloatResult:
    detected: bool
    payload: np.ndarray  # a_0..a_{A-1}
    rnti_index: int
    selected_path: int
    path_metrics: np.ndarray  # metric of path 0..L-1, inf when inactive
    et_index: int  # leaf where no path survived, N when the decode ran out
    decided: np.ndarray  # u of every path index


class _Stopped(Exception):
    def __init__(self, leaf):
        super().__init__(leaf)
        self.leaf = leaf


def f_min_sum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def frozen_leaf_llrs(alpha):
    """Leaf LLRs of a subtree whose partial sums are all zero, in leaf order."""
    paths = alpha.shape[0]
    x = alpha[:, None, :]
    while x.shape[2] > 1:
        half = x.shape[2] // 2
        left, right = x[:, :, :half], x[:, :, half:]
        x = np.stack([f_min_sum(left, right), left + right], axis=2).reshape(paths, -1, half)
    return x[:, :, 0]


class FloatListDecoder:
    """Leaf-by-leaf min-sum SCL in floating point with the core's fork, CRC and selection rules.

    There is no saturation, no limit and no CRC gate. Path indices are kept and assigned
    exactly as in the fixed-point decoder, so ties go the same way.
    """

    def __init__(self, plan, list_size, rnti=(), rnti_valid=None):
        self.plan = plan
        self.size = list_size
        self.rnti = [int(r) & 0xFFFF for r in rnti] + [0] * (4 - len(rnti))
        if rnti_valid is None:
            rnti_valid = (1 << len(rnti)) - 1
        paths = list_size
        stages = plan.n_log2 + 1
        self.active = np.zeros(paths, dtype=bool)
        self.active[0] = True
        self.metric = np.zeros(paths)
        self.crc = np.full(paths, plan.crc_init, dtype=np.int64)
        self.mask = np.full(paths, int(rnti_valid) & 0xF, dtype=np.int64)
        self.alpha = [np.zeros((paths, 1 << s)) for s in range(stages)]
        self.left = [np.zeros((paths, 1 << max(s - 1, 0)), dtype=np.int64) for s in range(stages)]
        self.decided = np.zeros((paths, plan.n), dtype=np.int64)

        # frozen leaves before each leaf, to classify subtrees
        frozen = np.asarray(plan.leaf_kind) == pl.FROZEN
        self.frozen_before = np.concatenate([[0], np.cumsum(frozen)])

    def _frozen_count(self, leaf, size):
        return int(self.frozen_before[leaf + size] - self.frozen_before[leaf])

    def _gather(self, source):
        self.alpha = [array[source] for array in self.alpha]
        self.left = [array[source] for array in self.left]
        self.decided = self.decided[source]
        self.crc = self.crc[source]
        self.mask = self.mask[source]

    # LEAVES
    def _fork(self, llr, leaf):
        paths = self.size
        fork_metric = np.stack([self.metric + np.maximum(-llr, 0),
                                self.metric + np.maximum(llr, 0)], axis=1)
        flat = np.where(self.active[:, None], fork_metric, np.inf).ravel()
        eligible = int(np.isfinite(flat).sum())

        # order (metric, parent, bit), as flat index 2 p + b with a stable sort
        order = np.argsort(flat, kind="stable")[:min(paths, eligible)]
        kept = np.zeros((paths, 2), dtype=bool)
        kept[order // 2, order % 2] = True

        parent = [-1] * paths
        bit = [0] * paths
        for p in range(paths):
            if kept[p, 0] or kept[p, 1]:
                parent[p] = p
                bit[p] = 0 if kept[p, 0] else 1
        free = [i for i in range(paths) if parent[i] < 0]
        for p in range(paths):
            if kept[p, 0] and kept[p, 1]:
                child = free.pop(0)
                parent[child] = p
                bit[child] = 1
        parent = np.array(parent)
        bit = np.array(bit)
        source = np.where(parent >= 0, parent, 0)
        self.metric = np.where(parent >= 0, fork_metric[source, bit], 0.0)
        self.active = parent >= 0
        self._gather(source)
        return bit

    def _crc(self, llr, leaf):
        j = int(self.plan.leaf_index[leaf])
        hd = (llr < 0).astype(np.int64)
        expected = (self.crc >> (23 - j)) & 1
        agree, self.mask = crc_agreement(j, hd, expected, self.mask, self.rnti)
        self.active &= agree
        if not self.active.any():
            raise _Stopped(leaf)
        return hd

    def _leaf(self, llr, leaf):
        kind = self.plan.leaf_kind[leaf]
        if kind == pl.FROZEN:
            self.metric = self.metric + np.maximum(-llr, 0)
            bits = np.zeros(self.size, dtype=np.int64)
        elif kind == pl.CRC:
            bits = self._crc(llr, leaf)
        else:
            bits = self._fork(llr, leaf)
            row = int(self.plan.rows[self.plan.leaf_index[leaf]]) if len(self.plan.rows) else 0
            self.crc = np.where(bits == 1, self.crc ^ row, self.crc)
        self.decided[:, leaf] = bits
        return bits

    # TREE
    def _walk(self, stage, leaf):
        size = 1 << stage
        alpha = self.alpha[stage]
        frozen = self._frozen_count(leaf, size)
        last_frozen = self.plan.leaf_kind[leaf + size - 1] == pl.FROZEN
        if size > 1 and (frozen == size or (frozen == size - 1 and not last_frozen)):
            llrs = frozen_leaf_llrs(alpha)
            last = size if frozen == size else size - 1
            self.metric = self.metric + np.maximum(-llrs[:, :last], 0).sum(axis=1)
            if frozen == size:
                return np.zeros((self.size, size), dtype=np.int64)
            bits = self._leaf(llrs[:, -1], leaf + size - 1)
            return np.repeat(bits[:, None], size, axis=1)
        if stage == 0:
            return self._leaf(alpha[:, 0], leaf)[:, None]

        half = size // 2
        self.alpha[stage - 1] = f_min_sum(alpha[:, :half], alpha[:, half:])
        self.left[stage] = self._walk(stage - 1, leaf)
        alpha = self.alpha[stage]
        upper = alpha[:, :half]
        self.alpha[stage - 1] = alpha[:, half:] + np.where(self.left[stage] == 1, -upper, upper)
        right = self._walk(stage - 1, leaf + half)
        return np.concatenate([self.left[stage] ^ right, right], axis=1)

    def run(self, llrs):
        plan = self.plan
        self.alpha[plan.n_log2] = np.repeat(np.asarray(llrs, dtype=np.float64)[None, :],
                                            self.size, axis=0)
        try:
            self._walk(plan.n_log2, 0)
            et_index = plan.n
        except _Stopped as stop:
            et_index = stop.leaf
        metrics = np.where(self.active, self.metric, np.inf)
        payload = np.zeros(plan.a, dtype=np.int8)
        if not self.active.any():
            return FloatResult(False, payload, 0, 0, metrics, et_index, self.decided)
        selected = int(np.argmin(metrics))
        for bit in plan.info:
            if not bit.is_crc:
                payload[bit.index] = self.decided[selected, bit.leaf]
        mask = int(self.mask[selected])
        rnti_index = (mask & -mask).bit_length() - 1 if mask else 0
        return FloatResult(True, payload, rnti_index, selected, metrics, et_index, self.decided)


def decode(plan, llrs, list_size=8, rnti=(), rnti_valid=None):
    """Decode one task in floating point with the product's CRC-bit rule."""
    return FloatListDecoder(plan, list_size, rnti, rnti_valid).run(llrs)
