import numpy as np
import pytest

from gsk_model import coding, decoder, planner, reference, stimulus
from gsk_model.decoder import METRIC_MAX, Limit, ListDecoder, hard

A = 40
E = 432


class WrittenLimit(ListDecoder):
    """The limit as a rational number of metric units, compared without shifts."""

    def _within(self, metric, leaf):
        if self.limit_rule is None:
            return np.ones(np.shape(metric), dtype=bool)
        n = self.plan.n
        rule = self.limit_rule
        step = (self.scale * rule.slope_factor) // n
        bound = self.scale * rule.base_factor + step * (leaf + 1)
        return np.array([256 * int(a) <= bound for a in np.ravel(self._absolute(metric))]
                        ).reshape(np.shape(metric))


def _plan():
    return planner.dci_plan(A, E)


def _crc_leaf(plan, j):
    return next(bit.leaf for bit in plan.info if bit.is_crc and bit.index == j)


def _all_active(plan, paths=4, **kwargs):
    dec = ListDecoder(plan, paths, **kwargs)
    dec.active[:] = True
    return dec


def _gated(plan, paths, **kwargs):
    # The gate runs only beside the limit, so the decoder is built with one. The limit is then
    # taken off, so that the pass checks the CRC rule alone.
    dec = _all_active(plan, paths, limit=Limit(0, 0), **kwargs)
    dec.limit_rule = None
    return dec


def _frame(rng, noise_only, es_n0, rnti, level=4, a=A):
    plan = planner.dci_plan(a, 108 * level)
    if noise_only:
        channel = stimulus.noise_llrs(plan.code.e, es_n0, rng)
    else:
        payload = rng.integers(0, 2, a)
        channel = stimulus.qpsk_awgn(coding.dci_encode(payload, rnti, plan.code.e), es_n0, rng)
    return plan, coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)


# HARD CRC RULE
@pytest.mark.parametrize("magnitude", [0, 1, 10, 127])
def test_mismatch_kills_at_any_magnitude(magnitude):
    plan = _plan()
    dec = _all_active(plan, paths=2, rnti=[0x1234])
    dec.crc[:] = 1 << 23  # p_0 expects 1
    dec.metric[:] = [5, 7]
    llr = np.array([magnitude, -max(magnitude, 1)])
    bits = dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, llr)
    assert list(dec.active) == [False, True]
    assert bits[1] == 1 and dec.offset == 7 and dec.metric[1] == 0
    assert dec.crc_kills[0] == 1 and dec.crc_checks[0] == 2


def test_agreeing_bit_unchanged():
    plan = _plan()
    dec = _all_active(plan, rnti=[0x1234])
    dec.metric[:] = [0, 3, 6, 9]
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 0), 0,
                     np.array([0, 1, 50, 127]))
    assert dec.active.all() and list(bits) == [0, 0, 0, 0]
    assert list(dec.metric) == [0, 3, 6, 9]


def test_masked_bit_with_disagreeing_rntis():
    plan = _plan()
    rnti = [0x8000, 0x0000, 0x8001, 0x0001]  # p_8 expects 1, 0, 1, 0 with a zero CRC state
    dec = _all_active(plan, rnti=rnti)
    dec.crc[:] = 0
    dec.mask[:] = [0b1111, 0b1010, 0b1010, 0b0101]
    llr = np.array([3, -3, 20, -20])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 8), 8, llr)

    # path 0 narrows its mask, paths 1 and 2 have no RNTI for their bit, path 3 agrees
    assert list(dec.active) == [True, False, True, True]
    assert list(dec.mask[[0, 2, 3]]) == [0b1010, 0b1010, 0b0101]
    assert list(bits[[0, 2, 3]]) == [0, 0, 1]
    assert list(dec.metric[[0, 2, 3]]) == [0, 0, 0]


def test_masked_bit_one_rnti_left():
    plan = _plan()
    dec = _all_active(plan, paths=2, rnti=[0x8000, 0x0000])
    dec.crc[:] = 0
    dec.mask[:] = [0b01, 0b10]
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 8), 8, np.array([3, 3]))
    assert list(dec.active) == [False, True]
    assert dec.mask[1] == 0b10 and dec.offset == 0


# SCALED CRC GATE
def test_gate_arithmetic():
    plan = _plan()
    limit = Limit(0, 0)
    assert ListDecoder(plan, 8, scale=4096, limit=limit, gate_factor=20).gate == 10  # 81,920 >> 13
    assert ListDecoder(plan, 8, scale=4095, limit=limit, gate_factor=20).gate == 9
    assert ListDecoder(plan, 8, scale=4096, limit=limit, gate_factor=0).gate == 0
    assert ListDecoder(plan, 8, scale=0xFFFF, limit=limit, gate_factor=0xFF).gate == 127
    assert ListDecoder(plan, 2, scale=0xFFFF, limit=limit, gate_factor=1).gate == 7
    for factor in (0, 1, 128, 0xFF):
        assert ListDecoder(plan, 1, scale=0xFFFF, limit=limit, gate_factor=factor).gate == 0
        assert ListDecoder(plan, 8, scale=0xFFFF, gate_factor=factor).gate == 0  # limit off
    with pytest.raises(ValueError):
        ListDecoder(plan, 8, scale=100, gate_factor=256)


def test_gate_below_and_at_gate():
    plan = _plan()
    dec = _gated(plan, 4, rnti=[0x1234], scale=4096, gate_factor=20)
    dec.crc[:] = 1 << 23  # p_0 expects 1
    dec.metric[:] = [4, 6, 0, METRIC_MAX - 2]
    llr = np.array([9, 10, -3, 0])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 0), 0, llr)

    # 9 and 0 are below the gate and take the expected bit, 10 is not
    assert list(dec.active) == [True, False, True, True]
    assert list(bits[[0, 2, 3]]) == [1, 1, 1]
    assert list(dec.metric[[0, 2, 3]]) == [13, 0, METRIC_MAX - 2]
    assert dec.crc_kills[0] == 1 and dec.crc_flips[0] == 2
    dec = _gated(plan, 2, rnti=[0x1234], scale=4096, gate_factor=20)
    dec.crc[:] = 1 << 23
    dec.metric[:] = [METRIC_MAX - 2, 0]
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([9, -1]))
    assert dec.active.all() and dec.metric[0] == METRIC_MAX


def test_masked_bit_keeps_hard_rule():
    plan = _plan()
    assert plan.tail_start <= 8
    rnti = [0x8000, 0x0000]  # p_8 expects 1 and 0 with a zero CRC state
    dec = _gated(plan, 4, rnti=rnti, scale=4096, gate_factor=20)
    dec.crc[:] = 0
    dec.mask[:] = [0b01, 0b10, 0b11, 0b01]
    llr = np.array([3, -3, 3, 12])
    bits = dec.plain(np.zeros(4, dtype=np.int64), _crc_leaf(plan, 8), 8, llr)

    # paths 0 and 1 are below the gate and still killed, path 2 narrows
    assert list(dec.active) == [False, False, True, False]
    assert bits[2] == 0 and dec.mask[2] == 0b10 and dec.metric[2] == 0
    assert dec.crc_kills[8] == 3 and dec.crc_flips[8] == 0


@pytest.mark.parametrize("a,tail_start", [(12, 3), (40, 3), (98, 3), (99, 7), (140, 7)])
def test_gate_stops_at_tail(a, tail_start):
    plan = planner.dci_plan(a, 864)
    assert plan.tail_start == tail_start
    for j, flips in ((tail_start - 1, 1), (tail_start, 0)):
        dec = _gated(plan, 2, rnti=[0x1234], scale=4096, gate_factor=20)
        dec.crc[:] = 1 << (23 - j)  # p_j expects 1
        dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, j), j, np.array([9, -9]))
        assert dec.gate == 10 and dec.crc_flips[j] == flips
        assert list(dec.active) == [bool(flips), True]


def test_tail_follows_last_payload_bit():
    for a in range(12, 141):
        for e in (108, 216, 432, 864, 1728):
            if a + 24 > e:
                continue
            plan = planner.dci_plan(a, e, 10)
            last = max(bit.leaf for bit in plan.info if not bit.is_crc)
            tail = sorted(bit.index for bit in plan.info if bit.is_crc and bit.leaf > last)
            assert tail == list(range(3 if a <= 98 else 7, 24))


def test_gate_bit_enters_rep_codeword():
    plan = _plan()
    rep = next(node for node in plan.nodes if node.rep_crc)
    j = plan.leaf_index[rep.last_leaf]
    dec = _gated(plan, 2, rnti=[0x1234], scale=0xFFFF, gate_factor=0xFF)
    wanted = (dec.crc[0] >> (23 - j)) & 1
    sign = 1 if wanted else -1
    alpha = np.array([[sign * 4, sign * 3], [-sign * 5, -sign * 3]])
    beta = dec._rep(alpha, rep)

    # path 0 decides against the expected bit at abs(lambda) 7 and pays 7
    assert dec.active.all()
    assert list(beta[0]) == [wanted, wanted] and list(beta[1]) == [wanted, wanted]
    assert dec.metric[0] + dec.offset == 7 and dec.metric[1] + dec.offset == 0


def test_rep_node_crc_bit():
    plan = _plan()
    rep = next(node for node in plan.nodes if node.rep_crc)
    j = plan.leaf_index[rep.last_leaf]
    dec = _all_active(plan, paths=2, rnti=[0x1234])
    wanted = (dec.crc[0] >> (23 - j)) & 1
    sign = 1 if wanted else -1  # LLR sign that disagrees with the expected bit
    alpha = np.array([[sign * 4, sign * 3], [-sign * 5, -sign * 3]])
    beta = dec._rep(alpha, rep)
    assert list(dec.active) == [False, True]
    assert list(beta[1]) == [wanted, wanted]
    assert dec.offset == 0


# LIMIT ARITHMETIC
def test_limit_start_and_step():
    plan = _plan()
    dec = ListDecoder(plan, 8, scale=1000, limit=Limit(20, 51))
    assert dec.limit_start == 20000
    assert dec.limit_step == 51000 >> 9 == 99
    assert dec.limit(-1) == 20000
    assert dec.limit(0) == 20099
    assert dec.limit(plan.n - 1) == 20000 + 99 * 512


def test_limit_widths():
    # S is at most 63 N, so the start fits 24 bits, the step 14 bits and the limit 25 bits
    for n_log2 in range(5, 11):
        scale = min(63 << n_log2, 0xFFFF)
        rule = Limit(0xFF, 0xFF)
        assert rule.start(scale) < 1 << 24
        assert rule.step(scale, n_log2) < 1 << 14
        assert rule.start(scale) + (rule.step(scale, n_log2) << n_log2) < 1 << 25


@pytest.mark.parametrize("leaf,absolute,alive", [(511, 192, True), (511, 193, False),
                                                 (255, 138, True), (255, 139, False),
                                                 (0, 84, True), (0, 85, False)])
def test_limit_plain_pass(leaf, absolute, alive):
    plan = _plan()
    # start 21,600 and step 54 (28,080 >> 9) in 1/256 units: 49,248, 35,424 and 21,654
    dec = _all_active(plan, paths=2, scale=1080, limit=Limit(20, 26))
    assert dec.limit_step == 54
    dec.offset = 2
    dec.metric[:] = [absolute - 2, 0]
    dec.plain(np.zeros(2, dtype=np.int64), leaf)
    assert dec.active[0] == alive


def test_limit_exact_boundary():
    plan = _plan()
    dec = _all_active(plan, paths=2, scale=256, limit=Limit(1, 0))
    dec.metric[:] = [1, 2]
    dec.plain(np.zeros(2, dtype=np.int64), 100)
    assert list(dec.active) == [True, False]


def test_limit_fork_pass():
    plan = _plan()
    dec = _all_active(plan, paths=2, scale=2560, limit=Limit(10, 0))  # 100 metric units
    dec.metric[:] = [90, 95]
    parent, bit = dec.fork(np.array([0, 0]), np.zeros(2, dtype=np.int64), np.array([10, 6]),
                           plan.n - 1)
    # forks at 90, 100 and 95 are eligible, 101 is not, and two slots keep 90 and 95
    assert list(parent) == [0, 1] and list(bit) == [0, 0]
    dec = _all_active(plan, paths=2, scale=2560, limit=Limit(10, 0))
    dec.metric[:] = [90, 95]
    dec.fork(np.array([0, 0]), np.zeros(2, dtype=np.int64), np.array([11, 6]), plan.n - 1)
    assert list(dec.active) == [True, True] and dec.offset == 90


def test_limit_saturated_metric():
    plan = _plan()
    dec = _all_active(plan, paths=2, scale=0xFFFF, limit=Limit(0xFF, 0xFF))
    dec.offset = decoder.OFFSET_MAX
    dec.metric[:] = [METRIC_MAX, 0]
    with pytest.raises(decoder._Terminated):
        dec.plain(np.zeros(2, dtype=np.int64), plan.n - 1)


def test_limit_first_pass_in_decode():
    rng = np.random.default_rng(3)
    payload = rng.integers(0, 2, A)
    plan = _plan()
    llrs = coding.rate_recover(np.where(coding.dci_encode(payload, 7, E) == 0, 31, -31),
                               plan.code)

    # a clean codeword keeps metric 0 and survives a limit of 0
    kept = decoder.decode(plan, llrs, 8, [7], limit=Limit(0, 0))
    assert kept.detected and list(kept.payload) == list(payload) and kept.metric == 0

    # one inverted LLR charges the first rate-0 node and kills every path there
    first = plan.nodes[0]
    assert first.kind == planner.RATE0
    stops = set()
    for position in np.flatnonzero(llrs)[:8]:
        noisy = llrs.copy()
        noisy[position] = -noisy[position]
        lost = decoder.decode(plan, noisy, 8, [7], limit=Limit(0, 0))
        unlimited = decoder.decode(plan, noisy, 8, [7])
        assert unlimited.detected and np.array_equal(unlimited.payload, payload)
        if unlimited.metric > 0:
            assert not lost.detected
            stops.add(lost.et_index)
    assert first.last_leaf in stops


def test_scale_ignores_shortening_fills():
    plan = planner.dci_plan(40, 108)
    assert plan.code.mode == coding.SHORTEN
    recovered = coding.rate_recover(np.full(108, -5), plan.code)
    assert int((recovered == coding.REC_MAX).sum()) == plan.n - 108
    assert coding.llr_scale(recovered, plan.code) == 5 * 108
    assert coding.llr_scale(recovered) == 5 * 108 + 63 * (plan.n - 108)


def test_scale_of_repetition_and_puncturing():
    plan = planner.dci_plan(40, 864)
    recovered = coding.rate_recover(np.full(864, 31), plan.code)
    assert coding.llr_scale(recovered, plan.code) == int(np.abs(recovered).sum())
    plan = planner.dci_plan(40, 432)
    recovered = coding.rate_recover(np.full(432, -31), plan.code)
    assert coding.llr_scale(recovered, plan.code) == 31 * 432


def test_scale_range_checked():
    plan = _plan()
    with pytest.raises(ValueError):
        ListDecoder(plan, 8, scale=0x10000, limit=Limit(1, 1))
    with pytest.raises(ValueError):
        ListDecoder(plan, 8, scale=100, limit=Limit(256, 1))


# AGAINST INDEPENDENT RULES
@pytest.mark.parametrize("seed", range(6))
def test_limit_against_written_rule(seed):
    rng = np.random.default_rng(1000 + seed)
    for trial in range(8):
        rnti = [int(r) for r in rng.integers(0, 1 << 16, int(rng.integers(1, 5)))]
        level = int(rng.choice([1, 2, 4, 8]))
        plan, llrs = _frame(rng, trial % 2 == 1, float(rng.uniform(-8, 3)), rnti[0], level)
        size = int(rng.choice([2, 4, 8]))
        rule = Limit(int(rng.integers(0, 40)), int(rng.integers(0, 120)))
        gate_factor = int(rng.integers(0, 256))
        scale = coding.llr_scale(llrs, plan.code)
        new = decoder.decode(plan, llrs, size, rnti, limit=rule, gate_factor=gate_factor)
        old = WrittenLimit(plan, size, rnti, scale=scale, limit=rule,
                           gate_factor=gate_factor).run(llrs)
        for name in ("detected", "rnti_index", "metric", "path_metrics", "selected_path",
                     "et_index", "fork_passes", "plain_passes"):
            assert getattr(new, name) == getattr(old, name), name
        assert np.array_equal(new.payload, old.payload)
        assert np.array_equal(new.decided, old.decided)


def _sc_outcome(plan, llrs, rnti):
    u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
    stop, mask = reference.crc_first_failure(plan, u, rnti)
    return u, stop, mask


@pytest.mark.parametrize("gate_factor", [0, 16, 255])
@pytest.mark.parametrize("rule", [None, Limit(0, 0), Limit(20, 51), Limit(255, 255)])
def test_list1_equals_sc_then_crc(rule, gate_factor):
    rng = np.random.default_rng(2000 + (0 if rule is None else rule.base_factor))
    outcomes = set()
    for trial in range(16):
        rnti = [int(r) for r in rng.integers(0, 1 << 16, 1 + trial % 4)]
        level = (1, 2, 4, 8)[trial % 4]
        plan, llrs = _frame(rng, trial % 3 == 0, float(rng.uniform(-8, 4)), rnti[-1], level)
        alone = ListDecoder(plan, 1, rnti, limit=rule, gate_factor=gate_factor)
        assert alone.limit(plan.n - 1) is None and alone.gate == 0
        result = decoder.decode(plan, llrs, 1, rnti, limit=rule, gate_factor=gate_factor)
        u, stop, mask = _sc_outcome(plan, llrs, rnti)
        outcomes.add(stop is None)
        if stop is not None:
            assert not result.detected and result.et_index == stop
            continue
        assert result.detected and result.et_index == plan.n
        assert np.array_equal(result.decided[0], u)
        assert result.rnti_index == (mask & -mask).bit_length() - 1
    assert outcomes == {True, False}
