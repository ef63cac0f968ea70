import numpy as np
import pytest

from gsk_model import coding, decoder, planner, stimulus

# A second list decoder, one path at a time with plain lists. Every node input is recomputed
# from the channel LLRs and the path's own decided bits, so it shares no state handling with
# the vectorized model.


def _sat(x):
    return max(-127, min(127, x))


def _f(a, b):
    return 0 if a == 0 or b == 0 else (min(abs(a), abs(b)) * (1 if (a > 0) == (b > 0) else -1))


def _node_input(root, u, stage, leaf):
    values = list(root)
    start = 0
    for level in range(len(root).bit_length() - 1, stage, -1):
        half = 1 << (level - 1)
        if leaf < start + half:
            values = [_f(values[i], values[i + half]) for i in range(half)]
        else:
            left = coding.polar_transform(u[start:start + half])
            values = [_sat(values[i + half] + (-values[i] if left[i] else values[i]))
                      for i in range(half)]
            start += half
    return values


class _Path:
    def __init__(self, n, crc, mask):
        self.metric = 0
        self.crc = crc
        self.mask = mask
        self.u = [0] * n

    def copy(self):
        other = _Path(0, self.crc, self.mask)
        other.metric = self.metric
        other.u = list(self.u)
        return other


class _Stop(Exception):
    pass


def _second_decoder(plan, llrs, size, rnti, bound):
    valid = (1 << len(rnti)) - 1
    rnti = list(rnti) + [0] * (4 - len(rnti))
    paths = [None] * size
    paths[0] = _Path(plan.n, plan.crc_init, valid)
    state = {"offset": 0, "et": plan.n}

    def absolute(metric):
        return min(state["offset"] + metric, 0xFFFFFF)

    def within(metric, leaf):
        return bound is None or 256 * absolute(metric) <= bound(leaf)

    def normalize(leaf):
        alive = [p for p in paths if p is not None]
        if not alive:
            state["et"] = leaf
            raise _Stop
        low = min(p.metric for p in alive)
        for p in alive:
            p.metric -= low
        state["offset"] = min(state["offset"] + low, 0xFFFFFF)

    def decide(p, leaf, bit):
        p.u[leaf] = bit
        if plan.leaf_kind[leaf] == planner.PAYLOAD and bit:
            p.crc ^= int(plan.rows[plan.leaf_index[leaf]])

    def crc_ok(p, leaf, bit):
        j = int(plan.leaf_index[leaf])
        expected = (p.crc >> (23 - j)) & 1
        if j < 8:
            return bit == expected
        mask = 0
        for r in range(4):
            if (p.mask >> r) & 1 and bit == expected ^ ((rnti[r] >> (15 - (j - 8))) & 1):
                mask |= 1 << r
        p.mask = mask
        return mask != 0

    def plain(penalties, leaf, bits=None):
        for index, p in enumerate(paths):
            if p is None:
                continue
            p.metric = min(p.metric + penalties[index], 0xFFFF)
            dead = not within(p.metric, leaf)
            if bits is not None:
                dead |= not crc_ok(p, leaf, bits[index])
            if dead:
                paths[index] = None
        normalize(leaf)

    def fork(choices, leaf):
        # choices[index] = (hd, base, flip)
        forks = []
        for index, p in enumerate(paths):
            if p is None:
                continue
            hd, base, flip = choices[index]
            for bit in (0, 1):
                metric = min(p.metric + base + (0 if bit == hd else flip), 0xFFFF)
                if within(metric, leaf):
                    forks.append((metric, index, bit))
        kept = sorted(forks)[:size]
        by_parent = {}
        for metric, index, bit in kept:
            by_parent.setdefault(index, {})[bit] = metric
        old = list(paths)
        new = [None] * size
        for index, bits in by_parent.items():
            bit = 0 if 0 in bits else 1
            new[index] = old[index].copy()
            new[index].metric = bits[bit]
            decide(new[index], leaf, bit)
        free = [i for i in range(size) if new[i] is None]
        for index in sorted(by_parent):
            if len(by_parent[index]) == 2:
                child = free.pop(0)
                new[child] = old[index].copy()
                new[child].metric = by_parent[index][1]
                decide(new[child], leaf, 1)
        paths[:] = new
        normalize(leaf)

    def leaf_pass(leaf):
        llr = {i: _node_input(llrs, p.u, 0, leaf)[0] for i, p in enumerate(paths) if p}
        kind = plan.leaf_kind[leaf]
        if kind == planner.FROZEN:
            plain({i: (-v if v < 0 else 0) for i, v in llr.items()}, leaf)
        elif kind == planner.CRC:
            bits = {i: int(v < 0) for i, v in llr.items()}
            for i, bit in bits.items():
                decide(paths[i], leaf, bit)
            plain({i: 0 for i in llr}, leaf, bits)
        else:
            fork({i: (int(v < 0), 0, abs(v)) for i, v in llr.items()}, leaf)

    def walk():
        for node in plan.nodes:
            alpha = {i: _node_input(llrs, p.u, node.size_log2, node.leaf)
                     for i, p in enumerate(paths) if p}
            last = node.last_leaf
            if node.kind == planner.RATE0:
                plain({i: sum(-v for v in a if v < 0) for i, a in alpha.items()}, last)
            elif node.kind == planner.REP:
                choices = {}
                for i, a in alpha.items():
                    h = list(a)
                    m = len(h) // 2
                    while m:
                        h = [_sat(h[k] + h[k + m]) for k in range(m)]
                        m //= 2
                    hd = int(h[0] < 0)
                    base = sum(abs(v) for v in a if (v < 0 if hd == 0 else v > 0))
                    choices[i] = (hd, base, abs(h[0]))
                if node.rep_crc:
                    bits = {i: c[0] for i, c in choices.items()}
                    for i, bit in bits.items():
                        decide(paths[i], last, bit)
                    plain({i: c[1] for i, c in choices.items()}, last, bits)
                else:
                    fork(choices, last)
            else:
                for leaf in range(node.leaf, node.leaf + node.size):
                    leaf_pass(leaf)

    try:
        walk()
    except _Stop:
        pass
    metrics = [0xFFFFFF] * 8
    for index, p in enumerate(paths):
        if p is not None:
            metrics[index] = absolute(p.metric)
    alive = [(p.metric, index) for index, p in enumerate(paths) if p is not None]
    payload = [0] * plan.a
    selected = 0
    if alive:
        _, selected = min(alive)
        for bit in plan.info:
            if not bit.is_crc:
                payload[bit.index] = paths[selected].u[bit.leaf]
    return bool(alive), payload, metrics, selected, state["et"]


@pytest.mark.parametrize("a,e,size,factors", [
    (20, 108, 8, None), (20, 108, 4, None), (20, 108, 8, (4, 40)), (20, 108, 8, (12, 0)),
    (30, 216, 2, None), (30, 216, 4, (6, 60)), (12, 72, 8, None)])
def test_second_implementation_agrees(a, e, size, factors):
    plan = planner.dci_plan(a, e)
    rng = np.random.default_rng(a * e + size)
    rnti = [0x3C3C, 0x0F0F]
    for trial in range(4):
        payload = rng.integers(0, 2, a)
        cw = coding.dci_encode(payload, rnti[trial % 2], e)
        es_n0 = 2.0 - 2.0 * trial
        channel = stimulus.ingest(stimulus.quantize(stimulus.qpsk_awgn(cw, es_n0, rng)))
        llrs = coding.rate_recover(channel, plan.code)
        if trial == 3:
            llrs = rng.integers(-40, 41, plan.n)
        bound = None
        limit = None
        if factors is not None:
            limit = decoder.Limit(*factors)
            fill = coding.fill_positions(plan.code)
            scale = sum(abs(int(v)) for v, filled in zip(llrs, fill) if not filled)
            per_leaf = scale * factors[1] // plan.n

            def bound(leaf):
                return scale * factors[0] + per_leaf * (leaf + 1)
        ours = decoder.decode(plan, llrs, size, rnti, limit=limit)
        detected, decoded, metrics, selected, et_index = _second_decoder(
            plan, [int(v) for v in llrs], size, rnti, bound)
        assert ours.detected == detected
        assert ours.et_index == et_index
        assert ours.path_metrics == metrics
        if detected:
            assert ours.selected_path == selected
            assert list(ours.payload) == decoded
