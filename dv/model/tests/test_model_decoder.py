import itertools

import numpy as np
import pytest

from gsk_model import banks, coding, decoder, planner, reference, stimulus
from gsk_model.decoder import METRIC_NONE, ListDecoder


def _strong(bits, magnitude=31):
    return np.where(np.asarray(bits) == 0, magnitude, -magnitude)


def _recovered(payload, rnti, a, e, n_max=9, magnitude=31):
    plan = planner.dci_plan(a, e, n_max)
    cw = coding.dci_encode(payload, rnti, e, n_max)
    return plan, coding.rate_recover(_strong(cw, magnitude), plan.code)


@pytest.mark.parametrize("a,e,n_max", [(12, 108, 9), (40, 108, 9), (40, 216, 9), (40, 432, 9),
                                       (40, 864, 9), (60, 432, 9), (140, 1728, 9),
                                       (100, 1728, 10)])
def test_noiseless_decode(a, e, n_max):
    rng = np.random.default_rng(a * e)
    payload = rng.integers(0, 2, a)
    plan, llrs = _recovered(payload, 0x4321, a, e, n_max)
    result = decoder.decode(plan, llrs, 8, [0x1111, 0x4321])
    assert result.detected
    assert list(result.payload) == list(payload)
    assert result.rnti_index == 1
    assert result.metric == 0 and result.et_index == plan.n
    assert result.path_metrics[result.selected_path] == 0
    assert result.payload_int == sum(int(b) << i for i, b in enumerate(payload))


def test_wrong_rnti_and_unlisted_rnti():
    rng = np.random.default_rng(5)
    payload = rng.integers(0, 2, 40)
    plan, llrs = _recovered(payload, 0x00AA, 40, 432)
    assert not decoder.decode(plan, llrs, 8, [0x00AB]).detected
    miss = decoder.decode(plan, llrs, 8, [0x1234, 0x00AA], rnti_valid=0b01)
    assert not miss.detected
    assert miss.metric == 0 and miss.path_metrics == [METRIC_NONE] * 8
    assert miss.et_index < plan.n
    hit = decoder.decode(plan, llrs, 8, [0x1234, 0x00AA, 0, 0x00AA], rnti_valid=0b1010)
    assert hit.detected and hit.rnti_index == 1


@pytest.mark.parametrize("list_size", [1, 2, 4])
def test_small_list_sizes_report_inactive_indices(list_size):
    payload = np.random.default_rng(1).integers(0, 2, 40)
    plan, llrs = _recovered(payload, 9, 40, 432)
    result = decoder.decode(plan, llrs, list_size, [9])
    assert result.detected and list(result.payload) == list(payload)
    assert result.path_metrics[list_size:] == [METRIC_NONE] * (8 - list_size)


def test_n32_decode():
    rng = np.random.default_rng(32)
    for _ in range(4):
        payload = rng.integers(0, 2, 4)
        plan, llrs = _recovered(payload, 0xBEEF, 4, 32)
        assert plan.n == 32
        result = decoder.decode(plan, llrs, 8, [0xBEEF])
        assert result.detected and list(result.payload) == list(payload)
    noisy = llrs + rng.integers(-40, 41, 32)
    one = decoder.decode(plan, np.clip(noisy, -63, 63), 1, [0xBEEF])
    u, _ = reference.sc_decode(np.clip(noisy, -63, 63), plan.leaf_kind == planner.FROZEN)
    failure, _ = reference.crc_first_failure(plan, u, [0xBEEF])
    assert one.detected == (failure is None)
    if failure is not None:
        assert one.et_index == failure


def test_repetition_with_saturation_decodes():
    rng = np.random.default_rng(16)
    payload = rng.integers(0, 2, 57)
    plan, llrs = _recovered(payload, 7, 57, 1728)
    assert set(np.abs(llrs)) == {63}
    result = decoder.decode(plan, llrs, 8, [7])
    assert result.detected and list(result.payload) == list(payload)


def _random_frozen(rng, n):
    k = int(rng.integers(1, n))
    order = coding.reliability_order(n)
    return sorted(int(q) for q in order[n - k:])


@pytest.mark.parametrize("n", [32, 64, 128, 256])
def test_l1_equals_sc_random(n):
    rng = np.random.default_rng(n)
    for trial in range(25):
        info = _random_frozen(rng, n) if trial % 2 else sorted(
            int(q) for q in rng.choice(n, int(rng.integers(1, n)), replace=False))
        plan = planner.plain_plan(n, info)
        if trial % 3 == 0:
            llrs = rng.choice([-63, -62, -1, 0, 1, 62, 63], n)
        else:
            llrs = rng.integers(-63, 64, n)
        result = decoder.decode(plan, llrs, 1)
        u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
        assert list(result.decided[0]) == list(u)
        assert result.et_index == n


def test_l1_equals_sc_crafted():
    n = 64
    plan = planner.plain_plan(n, _random_frozen(np.random.default_rng(2), n))
    for llrs in (np.zeros(n, int), np.full(n, 63), np.full(n, -63),
                 np.tile([63, -63], n // 2), np.tile([0, -1, 1, 0], n // 4)):
        result = decoder.decode(plan, llrs, 1)
        u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
        assert list(result.decided[0]) == list(u)


def test_l1_clipping_rep_sums():
    # a size-8 REP node whose g-tree saturates: the order of the saturating sums matters
    plan = planner.plain_plan(8, [7])
    assert [node.kind for node in plan.nodes] == [planner.REP]
    for llrs in ([63, 63, 63, 63, -63, -63, -63, -62], [-63, -63, 63, 63, 63, 63, 63, -63],
                 [63, 63, 63, 63, 63, 63, -63, -63], [-60, -60, 62, 62, 60, 60, -62, -62]):
        result = decoder.decode(plan, llrs, 1)
        u, leaf = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
        assert list(result.decided[0]) == list(u)


def test_l1_dci_against_sc():
    rng = np.random.default_rng(11)
    plan = planner.dci_plan(40, 432)
    detected = 0
    for trial in range(30):
        payload = rng.integers(0, 2, 40)
        cw = coding.dci_encode(payload, 3, 432)
        channel = stimulus.ingest(stimulus.quantize(stimulus.qpsk_awgn(cw, -3.0 - trial / 10, rng)))
        llrs = coding.rate_recover(channel, plan.code)
        result = decoder.decode(plan, llrs, 1, [3])
        u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
        failure, _ = reference.crc_first_failure(plan, u, [3])
        if failure is None:
            detected += 1
            assert result.detected and list(result.decided[0]) == list(u)
        else:
            assert not result.detected and result.et_index == failure
    assert 0 < detected < 30


NODE_CASES = [
    ("rate1", 2, [0, 1]), ("rate1", 4, [0, 1, 2, 3]), ("spc", 4, [1, 2, 3]),
    ("rep", 2, [1]), ("rep", 4, [3])]
ALPHABET = [-127, -64, -2, -1, 0, 1, 3, 64, 127]


class _RowsAtL1(ListDecoder):
    """Each row is an independent L = 1 decoder: a fork keeps the hard decision."""

    def __init__(self, plan, rows):
        super().__init__(plan, 1)
        self.size = rows
        self.active = np.ones(rows, dtype=bool)
        self.metric = np.zeros(rows, dtype=np.int64)
        self.crc = np.zeros(rows, dtype=np.int64)
        self.mask = np.zeros(rows, dtype=np.int64)
        self.state = np.zeros((rows, 7 * plan.n), dtype=np.int16)

    def fork(self, hd, base, flip, leaf):
        self.metric = self.metric + base
        return np.arange(self.size), hd

    def plain(self, penalty, leaf, crc_index=None, bits=None):
        self.metric = self.metric + penalty


@pytest.mark.parametrize("kind,size,info", NODE_CASES)
def test_node_rules_exhaustive_at_l1(kind, size, info):
    plan = planner.plain_plan(size, info)
    node = plan.nodes[0]
    assert node.kind == kind
    frozen = plan.leaf_kind == planner.FROZEN
    inputs = np.array(list(itertools.product(ALPHABET, repeat=size)), dtype=np.int64)
    rows = _RowsAtL1(plan, len(inputs))
    beta = rows._rep(inputs, node) if kind == "rep" else rows._small(inputs, node)
    for row, llrs in enumerate(inputs):
        u, _ = reference.sc_decode(llrs, frozen)
        assert list(rows.decided[row]) == list(u), llrs
        assert list(beta[row]) == list(coding.polar_transform(u)), llrs


@pytest.mark.parametrize("kind,size,info", NODE_CASES)
def test_node_rules_through_decode_at_l1(kind, size, info):
    plan = planner.plain_plan(size, info)
    frozen = plan.leaf_kind == planner.FROZEN
    for llrs in itertools.product([-127, -1, 0, 2, 64], repeat=size):
        result = decoder.decode(plan, llrs, 1)
        u, _ = reference.sc_decode(llrs, frozen)
        assert list(result.decided[0]) == list(u), llrs


def _two_path_decoder(plan, list_size=2):
    dec = ListDecoder(plan, list_size)
    dec.active[:] = False
    dec.active[:2] = True
    return dec


def test_rep_worked_example():
    plan = planner.plain_plan(2, [1])
    node = plan.nodes[0]
    assert node.kind == planner.REP
    dec = _two_path_decoder(plan)
    beta = dec._rep(np.array([[10, -9], [1, 0]]), node)
    # forks: path 0 gets 9 and 10, path 1 gets 0 and 1, so path 1 keeps both
    assert list(dec.metric) == [1, 0]
    assert list(dec.active) == [True, True]
    assert list(beta[:, 0]) == [1, 0]
    assert dec.offset == 0


def test_rep_penalties_hard_decision_one():
    plan = planner.plain_plan(4, [3])
    dec = ListDecoder(plan, 2)
    dec._rep(np.array([[-5, 2, -7, -1], [0, 0, 0, 0]]), plan.nodes[0])
    # lambda = -11, hd = 1: bit 1 costs 2, bit 0 costs 2 + 11 and keeps the parent index
    assert dec.offset == 2 and list(dec.metric) == [11, 0]


def test_fork_ties_keep_lower_parent_then_bit_zero():
    plan = planner.plain_plan(2, [0, 1])
    dec = _two_path_decoder(plan)
    zero = np.zeros(2, dtype=np.int64)
    parent, bit = dec.fork(zero, zero, np.array([5, 5]), 0)
    assert list(parent) == [0, 1] and list(bit) == [0, 0]
    dec = _two_path_decoder(plan)
    parent, bit = dec.fork(zero, zero, zero, 0)
    assert list(parent) == [0, 0] and list(bit) == [0, 1]
    dec = ListDecoder(plan, 1)
    parent, bit = dec.fork(np.array([1]), np.array([0]), np.array([0]), 0)
    assert list(parent) == [0] and list(bit) == [0]


def test_index_assignment():
    plan = planner.plain_plan(2, [0, 1])
    dec = ListDecoder(plan, 4)
    dec.active[:] = [True, True, True, False]
    dec.metric[:] = [0, 50, 1, 0]
    hd = np.array([0, 0, 1, 0])
    parent, bit = dec.fork(hd, np.zeros(4, dtype=np.int64), np.array([2, 9, 3, 0]), 0)
    # kept: p0 b0 (0), p2 b1 (1), p0 b1 (2), p2 b0 (4); p1 is retired, both parents keep
    # their index for bit 0, and the bit-1 forks take indices 1 and 3 in parent order
    assert list(parent) == [0, 0, 2, 2] and list(bit) == [0, 1, 0, 1]
    assert list(dec.metric) == [0, 2, 4, 1]


def test_every_path_killed_at_first_crc_bit():
    plan = planner.dci_plan(40, 432)
    first = next(bit for bit in plan.info if bit.is_crc)
    dec = ListDecoder(plan, 8, [0x1234])
    dec.active[:] = True
    dec.crc[:] = plan.crc_init
    expected = (plan.crc_init >> (23 - first.index)) & 1
    llr = np.full(8, 20 if expected else -20)
    with pytest.raises(decoder._Terminated) as stop:
        dec.info_leaf(llr, first.leaf)
    assert stop.value.leaf == first.leaf


def test_every_path_killed_at_first_crc_bit_end_to_end():
    plan = planner.dci_plan(40, 432)
    first = next(bit for bit in plan.info if bit.is_crc)
    rng = np.random.default_rng(0)
    for _ in range(400):
        llrs = rng.integers(-63, 64, plan.n)
        result = decoder.decode(plan, llrs, 4, [0x5A5A])
        if result.et_index == first.leaf:
            assert not result.detected and result.path_metrics == [METRIC_NONE] * 8
            return
    raise AssertionError("no input found that kills every path at the first CRC bit")


def test_limit_terminates_noise_early():
    rng = np.random.default_rng(8)
    plan = planner.dci_plan(40, 432)
    llrs = rng.integers(-31, 32, plan.n)
    free = decoder.decode(plan, llrs, 8, [1])
    tight = decoder.decode(plan, llrs, 8, [1], limit=decoder.Limit(1, 0))
    assert tight.et_index < plan.n and not tight.detected
    assert tight.et_index <= free.et_index


def test_limit_keeps_clean_codeword():
    payload = np.random.default_rng(4).integers(0, 2, 40)
    plan, llrs = _recovered(payload, 2, 40, 432)
    result = decoder.decode(plan, llrs, 8, [2], limit=decoder.Limit(0, 0))
    assert result.detected and list(result.payload) == list(payload)


def test_metrics_within_limit_and_offset():
    rng = np.random.default_rng(12)
    plan = planner.dci_plan(40, 864)
    for trial in range(10):
        payload = rng.integers(0, 2, 40)
        cw = coding.dci_encode(payload, 5, 864)
        channel = stimulus.ingest(stimulus.quantize(stimulus.qpsk_awgn(cw, -4.0, rng)))
        llrs = coding.rate_recover(channel, plan.code)
        scale = coding.llr_scale(llrs, plan.code)
        result = decoder.decode(plan, llrs, 8, [5], limit=decoder.Limit(12, 40))
        active = [m for m in result.path_metrics if m != METRIC_NONE]
        assert all(256 * m <= scale * 12 + (scale * 40 >> 9) * 512 for m in active)
        if result.detected:
            assert result.metric == min(active)


def test_bank_table_split_then_write():
    table = banks.BankTable(3, 2)
    table.clone(np.array([0, 0]))
    assert list(table.refcounts()[0]) == [2, 0]
    assert list(table.alloc(0, [True, True])) == [0, 1]
    assert list(table.refcounts()[0]) == [1, 1] and list(table.refcounts()[1]) == [2, 0]


def test_bank_table_follows_a_decode():
    rng = np.random.default_rng(21)
    plan = planner.dci_plan(40, 432)
    llrs = rng.integers(-20, 21, plan.n)
    result = decoder.decode(plan, llrs, 8, [1], track_banks=True)
    assert result.bank_log
    table = banks.BankTable(plan.n_log2, 8)
    for event, stage, (pointers, counts) in result.bank_log:
        active = (pointers >= 0).all(axis=0)
        assert counts.sum(axis=1).tolist() == [int(active.sum())] * plan.n_log2
        if event == "alloc":
            written = pointers[stage][active]
            assert len(set(written.tolist())) == len(written)


def test_float_scl_decodes():
    rng = np.random.default_rng(13)
    plan = planner.dci_plan(40, 432)
    payload = rng.integers(0, 2, 40)
    cw = coding.dci_encode(payload, 9, 432)
    llrs = coding.rate_recover_float(stimulus.qpsk_awgn(cw, 2.0, rng), plan.code)
    for crc_fork in (True, False):
        detected, decoded, rnti_index = reference.float_scl(llrs, plan, 8, [9], crc_fork)
        assert detected and list(decoded) == list(payload) and rnti_index == 0
