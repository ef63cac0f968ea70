import numpy as np

from . import float_list
from . import planner as pl

INT_MAX = 127


def _sat(value):
    return max(-INT_MAX, min(INT_MAX, value))


def _f(a, b):
    if a == 0 or b == 0:
        return 0
    magnitude = min(abs(a), abs(b))
    return magnitude if (a > 0) == (b > 0) else -magnitude


def sc_decode(llrs, frozen, decide=None):
    """Leaf-by-leaf fixed-point SC with min-sum f and saturating g, one element at a time.

    Returns the decided u vector and the leaf LLRs. Frozen leaves decide 0, others decide
    1 exactly when their LLR is negative, unless decide(leaf, llr, u) overrides an
    information leaf. decide may raise StopIteration to end the decode at that leaf.
    """
    n = len(llrs)
    u = [0] * n
    leaf_llr = [0] * n

    def node(alpha, first):
        size = len(alpha)
        if size == 1:
            leaf_llr[first] = alpha[0]
            u[first] = 0 if frozen[first] else int(alpha[0] < 0)
            if decide is not None and not frozen[first]:
                u[first] = decide(first, alpha[0], u)
            return [u[first]]
        half = size // 2
        left = node([_f(alpha[i], alpha[i + half]) for i in range(half)], first)
        right_in = [_sat(alpha[i + half] + (-alpha[i] if left[i] else alpha[i]))
                    for i in range(half)]
        right = node(right_in, first + half)
        return [left[i] ^ right[i] for i in range(half)] + right

    node([int(v) for v in llrs], 0)
    return np.array(u, dtype=np.int64), np.array(leaf_llr, dtype=np.int64)


def crc_first_failure(plan, u, rnti, rnti_valid=None):
    """First CRC bit (in decoding order) that a fixed decision vector u fails, as a leaf index.

    Returns None when every CRC bit passes for at least one listed RNTI, and the mask of
    RNTIs still consistent at the end.
    """
    if rnti_valid is None:
        rnti_valid = (1 << len(rnti)) - 1
    rnti = list(rnti) + [0] * (4 - len(rnti))
    state = plan.crc_init
    mask = rnti_valid
    for bit in plan.info:
        value = int(u[bit.leaf])
        if not bit.is_crc:
            if value:
                state ^= bit.row
            continue
        expected = (state >> (23 - bit.index)) & 1
        if bit.index < 8:
            if value != expected:
                return bit.leaf, 0
            continue
        shift = 15 - (bit.index - 8)
        new_mask = 0
        for r in range(4):
            if (mask >> r) & 1 and value == expected ^ ((rnti[r] >> shift) & 1):
                new_mask |= 1 << r
        mask = new_mask
        if not mask:
            return bit.leaf, 0
    return None, mask


# FLOATING POINT
def _f_exact(a, b):
    return (np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
            + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b))))


def _f_min_sum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def _penalty_exact(x):
    return np.logaddexp(0, -x)


def _penalty_min_sum(x):
    return np.maximum(-x, 0)


def float_scl(llrs, plan, list_size=8, rnti=(), crc_fork=True, exact=True):
    """Floating-point CA-SCL with exact LLR updates and the exact LLR-domain path metric.

    Every information bit is forked when crc_fork is set (the textbook decoder) and the CRC
    is checked on the final list. Without crc_fork the CRC bits follow the fixed-point
    decoder's rule: hard decision and an immediate check. With exact cleared, f and the
    path metric use the min-sum forms. Returns (detected, payload, rnti index) with the
    payload as a_0..a_{A-1}.

    Without crc_fork and exact this is float_list.decode, which keeps the fixed-point
    decoder's path indices and its fork order (metric, parent, bit). The code below sorts
    bit 0 of every path ahead of bit 1 and packs the survivors, so equal metrics would go
    another way.
    """
    if not crc_fork and not exact:
        result = float_list.decode(plan, llrs, list_size, rnti)
        return result.detected, result.payload, result.rnti_index
    f_op = _f_exact if exact else _f_min_sum
    penalty = _penalty_exact if exact else _penalty_min_sum
    n = plan.n
    paths = 1
    rnti = [int(r) & 0xFFFF for r in rnti]
    alpha = {plan.n_log2: np.asarray(llrs, dtype=np.float64)[None, :]}
    metric = np.zeros(1)
    decided = np.zeros((1, n), dtype=np.int64)
    state = np.full(1, plan.crc_init, dtype=np.int64)
    masks = np.full(1, (1 << len(rnti)) - 1, dtype=np.int64)
    betas = {}

    def reindex(source):
        nonlocal metric, decided, state, masks
        rows = len(decided)
        decided = decided[source]
        state = state[source]
        masks = masks[source]
        for key in list(alpha):
            if key == plan.n_log2:
                continue
            if alpha[key].shape[0] == rows:
                alpha[key] = alpha[key][source]
            else:
                del alpha[key]
        for key in betas:
            betas[key] = betas[key][source]

    def leaf_step(leaf, llr):
        nonlocal metric, paths, decided, state, masks
        kind = plan.leaf_kind[leaf]
        if kind == pl.FROZEN:
            metric = metric + penalty(llr)
            return np.zeros(paths, dtype=np.int64)
        if kind == pl.CRC and not crc_fork:
            bits = (llr < 0).astype(np.int64)
            metric = metric + penalty(np.abs(llr))
            j = plan.leaf_index[leaf]
            expected = (state >> (23 - j)) & 1
            if j < 8:
                keep = bits == expected
            else:
                shift = 15 - (j - 8)
                new_mask = np.zeros_like(masks)
                for r, value in enumerate(rnti):
                    listed = ((masks >> r) & 1).astype(bool)
                    ok = listed & (bits == (expected ^ ((value >> shift) & 1)))
                    new_mask |= ok.astype(np.int64) << r
                masks = new_mask
                keep = masks != 0
            if not keep.any():
                raise StopIteration
            source = np.flatnonzero(keep)
            metric = metric[source]
            paths = len(source)
            reindex(source)
            decided[:, leaf] = bits[source]
            return bits[source]
        fork = np.concatenate([metric + penalty(llr), metric + penalty(-llr)])
        order = np.argsort(fork, kind="stable")[:list_size]
        source = order % paths
        bits = (order >= paths).astype(np.int64)
        metric = fork[order]
        paths = len(order)
        reindex(source)
        decided[:, leaf] = bits
        if kind == pl.PAYLOAD:
            row = plan.rows[plan.leaf_index[leaf]] if len(plan.rows) else 0
            state = np.where(bits == 1, state ^ row, state)
        return bits

    def walk(stage, leaf):
        a = alpha[stage]
        if stage == 0:
            bits = leaf_step(leaf, a[:, 0])
            return bits[:, None]
        half = 1 << (stage - 1)
        alpha[stage - 1] = f_op(a[:, :half], a[:, half:])
        betas[stage] = walk(stage - 1, leaf)
        a = alpha[stage]
        if a.shape[0] != paths:
            a = np.broadcast_to(a, (paths, a.shape[1]))
        left = betas[stage]
        alpha[stage - 1] = a[:, half:] + np.where(left == 1, -a[:, :half], a[:, :half])
        right = walk(stage - 1, leaf + half)
        left = betas.pop(stage)
        return np.concatenate([left ^ right, right], axis=1)

    try:
        walk(plan.n_log2, 0)
    except StopIteration:
        return False, np.zeros(plan.a, dtype=np.int8), 0
    best = None
    for p in np.argsort(metric, kind="stable"):
        failure, mask = crc_first_failure(plan, decided[p], rnti)
        if failure is None and mask:
            best = p
            break
    if best is None:
        return False, np.zeros(plan.a, dtype=np.int8), 0
    payload = np.zeros(plan.a, dtype=np.int8)
    for bit in plan.info:
        if not bit.is_crc:
            payload[bit.index] = decided[best, bit.leaf]
    return True, payload, (mask & -mask).bit_length() - 1
