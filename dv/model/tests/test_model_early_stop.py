import numpy as np
import pytest

from gsk_model import coding, decoder, planner, reference, stimulus
from gsk_model.decoder import METRIC_MAX, THRESHOLD_OFF, ListDecoder, hard

A = 40
E = 432


class HardRule(ListDecoder):
    """The CRC rule and the flat threshold as they stood before CRC_GATE and THRESHOLD_RAMP."""

    def _within(self, metric, leaf):
        return self._absolute(metric) <= self.threshold

    def _crc_check(self, j, llr):
        bits = hard(llr)
        expected = (self.crc >> (23 - j)) & 1
        if j < 8:
            self.active &= bits == expected
            return bits
        shift = 15 - (j - 8)
        mask = np.zeros_like(self.mask)
        for r in range(4):
            keep = ((self.mask >> r) & 1).astype(bool)
            keep &= bits == (expected ^ ((self.rnti[r] >> shift) & 1))
            mask |= keep.astype(np.int64) << r
        self.mask = mask
        self.active &= mask != 0
        return bits


def _plan():
    return planner.dci_plan(A, E)


def _crc_leaf(plan, j):
    return next(bit.leaf for bit in plan.info if bit.is_crc and bit.index == j)


def _all_active(plan, paths=4, **kwargs):
    dec = ListDecoder(plan, paths, **kwargs)
    dec.active[:] = True
    return dec


def _frame(rng, noise_only, es_n0, rnti):
    plan = _plan()
    if noise_only:
        channel = stimulus.noise_llrs(E, es_n0, rng)
    else:
        payload = rng.integers(0, 2, A)
        channel = stimulus.qpsk_awgn(coding.dci_encode(payload, rnti, E), es_n0, rng)
    return plan, coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)


# GATED CRC RULE
@pytest.mark.parametrize("gate", [1, 10, 127])
def test_gate_boundary_unmasked_bit(gate):
    plan = _plan()
    dec = _all_active(plan, rnti=[0x1234], crc_gate=gate)
    dec.crc[:] = 1 << 23  # p_0 expects 1, and a positive LLR decides 0
    dec.metric[:] = [5, 5, 5, METRIC_MAX - 2]
    llr = np.array([gate - 1, gate, gate + 1, gate - 1])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 0), 0, llr)
    # one below the gate takes the expected bit and pays, at and above the gate are killed
    assert list(dec.active) == [True, False, False, True]
    assert list(bits[[0, 3]]) == [1, 1]
    assert dec.offset == 5 + gate - 1
    assert list(dec.metric[[0, 3]]) == [0, min(METRIC_MAX - 2 + gate - 1, METRIC_MAX) - dec.offset]


def test_gate_above_llr_range():
    plan = _plan()
    dec = _all_active(plan, paths=2, rnti=[0x1234], crc_gate=255)
    bits = dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([-127, 127]))
    assert dec.active.all() and list(bits) == [0, 0]
    assert list(dec.metric) == [127, 0]


def test_gate_agreeing_bit_unchanged():
    plan = _plan()
    dec = _all_active(plan, rnti=[0x1234], crc_gate=20)
    dec.metric[:] = [0, 3, 6, 9]
    llr = np.array([0, 1, 50, 127])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 0), 0, llr)
    assert dec.active.all() and list(bits) == [0, 0, 0, 0]
    assert list(dec.metric) == [0, 3, 6, 9]


def test_gate_zero_llr():
    plan = _plan()
    dec = _all_active(plan, paths=2, rnti=[0x1234], crc_gate=1)
    dec.crc[:] = 1 << 23
    bits = dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([0, -1]))
    assert list(dec.active) == [True, True] and list(bits) == [1, 1]
    dec = _all_active(plan, paths=2, rnti=[0x1234], crc_gate=0)
    dec.crc[:] = 1 << 23
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([0, -1]))
    assert list(dec.active) == [False, True]


def test_gate_masked_bit_with_disagreeing_rntis():
    plan = _plan()
    rnti = [0x8000, 0x0000, 0x8001, 0x0001]  # p_8 expects 1, 0, 1, 0 with a zero CRC state
    dec = _all_active(plan, rnti=rnti, crc_gate=10)
    dec.crc[:] = 0
    dec.mask[:] = [0b1111, 0b1010, 0b1010, 0b0101]
    dec.metric[:] = [0, 0, 0, 0]
    llr = np.array([3, -3, -20, -20])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 8), 8, llr)
    # path 0 narrows its mask, path 1 keeps RNTIs 1 and 3 by taking 0 at a cost of 3,
    # path 2 has no RNTI for its bit above the gate, path 3 agrees
    assert list(dec.active) == [True, True, False, True]
    assert list(dec.mask[[0, 1, 3]]) == [0b1010, 0b1010, 0b0101]
    assert list(bits[[0, 1, 3]]) == [0, 0, 1]
    assert list(dec.metric[[0, 1, 3]]) == [0, 3, 0]


def test_gate_masked_bit_one_rnti_left():
    plan = _plan()
    dec = _all_active(plan, paths=2, rnti=[0x8000, 0x0000], crc_gate=4)
    dec.crc[:] = 0
    dec.mask[:] = [0b01, 0b01]
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 8), 8, np.array([3, 4]))
    assert list(dec.active) == [True, False]
    assert dec.mask[0] == 0b01 and dec.metric[0] == 0 and dec.offset == 3


def test_gate_rep_node_crc_bit():
    plan = _plan()
    rep = next(node for node in plan.nodes if node.rep_crc)
    j = plan.leaf_index[rep.last_leaf]
    dec = _all_active(plan, paths=2, rnti=[0x1234], crc_gate=8)
    wanted = (dec.crc[0] >> (23 - j)) & 1
    sign = 1 if wanted else -1  # LLR sign that disagrees with the expected bit
    alpha = np.array([[sign * 4, sign * 3], [sign * 5, sign * 3]])
    beta = dec._rep(alpha, rep)
    # lambda 7 is below the gate and lambda 8 is at it, base 0 on both
    assert list(dec.active) == [True, False]
    assert list(beta[0]) == [wanted, wanted]
    assert dec.offset == 7


# RAMPED THRESHOLD
def test_ramp_limit_ends():
    plan = _plan()
    dec = ListDecoder(plan, 8, threshold=100, threshold_ramp=3)
    assert dec.limit(plan.n - 1) == 1600
    assert dec.limit(0) == 1600 - 3 * (plan.n - 1)
    assert ListDecoder(plan, 8, threshold=5, threshold_ramp=0xFFFF).limit(0) < 0


@pytest.mark.parametrize("leaf,metric,alive", [(511, 100, True), (511, 101, False),
                                               (510, 99, True), (510, 100, False),
                                               (0, 4, True), (0, 5, False)])
def test_ramp_plain_pass(leaf, metric, alive):
    plan = _plan()
    # limit(510) is 1597 sixteenths and limit(0) is 67
    dec = _all_active(plan, paths=2, threshold=100, threshold_ramp=3)
    dec.offset = 2
    dec.metric[:] = [metric - 2, 0]
    dec.plain(np.zeros(2, dtype=np.int64), leaf)
    assert dec.active[0] == alive


def test_ramp_fork_pass_far_end():
    plan = _plan()
    dec = _all_active(plan, paths=2, threshold=100, threshold_ramp=0xFFFF)
    dec.metric[:] = [90, 95]
    parent, bit = dec.fork(np.array([0, 0]), np.zeros(2, dtype=np.int64), np.array([10, 5]),
                           plan.n - 1)
    # forks at 90, 100 and 95 are eligible, 100 is kept only as the third of two slots
    assert list(parent) == [0, 1] and list(bit) == [0, 0]
    dec = _all_active(plan, paths=2, threshold=100, threshold_ramp=1)
    dec.metric[:] = [90, 95]
    dec.fork(np.array([0, 0]), np.zeros(2, dtype=np.int64), np.array([10, 5]), plan.n - 2)
    assert list(dec.active) == [True, True] and dec.offset == 90


def test_ramp_first_pass_in_decode():
    rng = np.random.default_rng(3)
    payload = rng.integers(0, 2, A)
    plan = _plan()
    llrs = coding.rate_recover(np.where(coding.dci_encode(payload, 7, E) == 0, 31, -31),
                               plan.code)
    first = plan.nodes[0].last_leaf
    span = plan.n - 1 - first
    # a zero metric at the first pass survives a limit of 0 and dies at -1 sixteenth
    kept = decoder.decode(plan, llrs, 8, [7], threshold=span, threshold_ramp=16)
    assert kept.detected and list(kept.payload) == list(payload)
    lost = decoder.decode(plan, llrs, 8, [7], threshold=span - 1, threshold_ramp=16)
    assert not lost.detected and lost.et_index == first


# AGAINST INDEPENDENT RULES
@pytest.mark.parametrize("seed", range(6))
def test_both_zero_equals_hard_rule(seed):
    rng = np.random.default_rng(1000 + seed)
    for trial in range(8):
        rnti = [int(r) for r in rng.integers(0, 1 << 16, int(rng.integers(1, 5)))]
        plan, llrs = _frame(rng, trial % 2 == 1, float(rng.uniform(-5, 2)), rnti[0])
        size = int(rng.choice([1, 2, 4, 8]))
        threshold = int(rng.choice([THRESHOLD_OFF, 200, 512]))
        new = decoder.decode(plan, llrs, size, rnti, threshold=threshold)
        old = HardRule(plan, size, rnti, threshold=threshold).run(llrs)
        for name in ("detected", "rnti_index", "metric", "path_metrics", "selected_path",
                     "et_index", "fork_passes", "plain_passes"):
            assert getattr(new, name) == getattr(old, name), name
        assert np.array_equal(new.payload, old.payload)
        assert np.array_equal(new.decided, old.decided)


@pytest.mark.parametrize("gate", [0, 6, 24, 255])
def test_list1_matches_gated_sc(gate):
    rng = np.random.default_rng(2000 + gate)
    flipped = 0
    for trial in range(16):
        rnti = [int(r) for r in rng.integers(0, 1 << 16, 1 + trial % 4)]
        plan, llrs = _frame(rng, trial % 3 == 0, float(rng.uniform(-2, 4)), rnti[-1])

        # decode() takes the gate as 0 at L = 1
        result = decoder.decode(plan, llrs, 1, rnti, crc_gate=gate)
        detected, u, stop, mask = reference.sc_gated(llrs, plan, rnti, 0)
        assert result.detected == detected and result.et_index == stop
        if detected:
            assert np.array_equal(result.decided[0], u)
            assert result.rnti_index == (mask & -mask).bit_length() - 1

        # the gated rule itself, run with one path by setting the gate after construction
        one_path = ListDecoder(plan, 1, rnti)
        one_path.crc_gate = gate
        result = one_path.run(llrs)
        detected, u, stop, mask = reference.sc_gated(llrs, plan, rnti, gate)
        assert result.detected == detected and result.et_index == stop
        if detected:
            assert np.array_equal(result.decided[0], u)
            assert result.rnti_index == (mask & -mask).bit_length() - 1
            plain_u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
            flipped += int(not np.array_equal(plain_u, u))
    if gate == 255:
        assert flipped > 0, "no frame took a bit against its hard decision"
