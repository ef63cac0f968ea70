from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from . import coding
from . import crc as crc_lib

FROZEN = 0
PAYLOAD = 1
CRC = 2

RATE0 = "rate0"
REP = "rep"
RATE1 = "rate1"
SPC = "spc"
INFO = "info"
CRC_LEAF = "crc"

# gsk_node_kind_e encodings
NODE_KIND_CODE = {RATE0: 0, REP: 1, RATE1: 2, SPC: 3, INFO: 4, CRC_LEAF: 5}


@dataclass(frozen=True)
class Node:
    kind: str
    size_log2: int
    leaf: int  # first leaf index
    info: int  # decoding-order index of its first information bit
    rep_crc: bool = False

    @property
    def size(self):
        return 1 << self.size_log2

    @property
    def last_leaf(self):
        return self.leaf + self.size - 1


@dataclass(frozen=True)
class InfoBit:
    is_crc: bool
    index: int  # payload bit a_i, or CRC bit p_j
    row: int  # CRC check row of a payload bit (p_0 in bit 23)
    leaf: int


@dataclass
class Plan:
    n: int
    k: int
    a: int
    leaf_kind: np.ndarray
    leaf_index: np.ndarray  # payload index i or CRC index j of each information leaf, else -1
    nodes: list
    info: list  # InfoBit per information bit in decoding order
    crc_init: int
    rows: np.ndarray = field(repr=False)  # check row of every payload bit
    code: object = None

    @property
    def n_log2(self):
        return self.n.bit_length() - 1

    @property
    def tail_start(self):
        """CRC index of the first CRC bit after the last payload bit, 24 when none follows."""
        last = max((bit.leaf for bit in self.info if not bit.is_crc), default=-1)
        return min((bit.index for bit in self.info if bit.is_crc and bit.leaf > last), default=24)

    def crc_leaves(self):
        """Leaf index of each CRC bit p_0..p_23."""
        out = [0] * 24
        for bit in self.info:
            if bit.is_crc:
                out[bit.index] = bit.leaf
        return out

    def node_counts(self):
        counts = {kind: 0 for kind in NODE_KIND_CODE}
        for node in self.nodes:
            counts[node.kind] += 1
        return counts


def classify(leaf_kind, leaf, size):
    """Kind of the subtree of `size` leaves starting at `leaf`, or None when it is descended."""
    kinds = leaf_kind[leaf:leaf + size]
    frozen = kinds == FROZEN
    if frozen.all():
        return RATE0
    if size == 1:
        return CRC_LEAF if kinds[0] == CRC else INFO
    if frozen[:-1].all():
        return REP
    has_crc = (kinds == CRC).any()
    if size in (2, 4) and not frozen.any() and not has_crc:
        return RATE1
    if size == 4 and frozen[0] and not frozen[1:].any() and not has_crc:
        return SPC
    return None


def build_nodes(leaf_kind):
    n = len(leaf_kind)
    info_before = np.concatenate([[0], np.cumsum(leaf_kind != FROZEN)])
    nodes = []

    def walk(leaf, size):
        kind = classify(leaf_kind, leaf, size)
        if kind is None:
            walk(leaf, size // 2)
            walk(leaf + size // 2, size // 2)
            return
        rep_crc = kind == REP and leaf_kind[leaf + size - 1] == CRC
        nodes.append(Node(kind, size.bit_length() - 1, leaf, int(info_before[leaf]), rep_crc))

    walk(0, n)
    return nodes


def make_plan(n, info_positions, c_kinds, c_index, a, rows, crc_init, code=None):
    """Plan from the information positions and what each of their bits carries."""
    leaf_kind = np.zeros(n, dtype=np.int8)
    leaf_index = -np.ones(n, dtype=np.int64)
    info = []
    for k, position in enumerate(info_positions):
        leaf_kind[position] = c_kinds[k]
        leaf_index[position] = c_index[k]
        is_crc = c_kinds[k] == CRC
        row = 0 if is_crc else int(rows[c_index[k]]) if len(rows) else 0
        info.append(InfoBit(is_crc, int(c_index[k]), row, int(position)))
    return Plan(n, len(info_positions), a, leaf_kind, leaf_index, build_nodes(leaf_kind), info,
                crc_init, np.asarray(rows), code)


def _check_crc_order(plan):
    decided = set()
    for bit in plan.info:
        if not bit.is_crc:
            decided.add(bit.index)
            continue
        needed = {i for i in range(plan.a) if (plan.rows[i] >> (23 - bit.index)) & 1}
        if not needed <= decided:
            raise ValueError(f"CRC bit p_{bit.index} depends on later payload bits")


@lru_cache(maxsize=None)
def dci_plan(a, e, n_max_log2=9):
    """Plan of a DCI code with A payload bits and E coded bits."""
    code = coding.dci_code(a, e, n_max_log2)
    k = code.k
    pattern = coding.input_interleaver(k)
    kinds = np.where(pattern < a, PAYLOAD, CRC)
    index = np.where(pattern < a, pattern, pattern - a)
    rows, crc_init = crc_lib.dci_check_rows(a)
    plan = make_plan(code.n, code.info_positions, kinds, index, a, rows, crc_init, code)
    _check_crc_order(plan)
    return plan


def plain_plan(n, info_positions):
    """Plan without CRC: every information bit is a payload bit in position order."""
    k = len(info_positions)
    return make_plan(n, sorted(info_positions), [PAYLOAD] * k, list(range(k)), k,
                     np.zeros(k, dtype=np.int64), 0)


def node_words(plan):
    """Node list as gsk_node_t fields (kind code, rep_crc, size_log2, leaf, info, last)."""
    out = []
    for number, node in enumerate(plan.nodes):
        out.append(dict(kind=NODE_KIND_CODE[node.kind], rep_crc=int(node.rep_crc),
                        size_log2=node.size_log2, leaf=node.leaf, info=node.info,
                        last=int(number == len(plan.nodes) - 1)))
    return out


def info_words(plan):
    """Information entries as gsk_info_t fields, in decoding order."""
    return [dict(is_crc=int(bit.is_crc), index=bit.index, row=bit.row) for bit in plan.info]
