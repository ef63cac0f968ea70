import numpy as np
import pytest

from gsk_model import coding, crc, decoder, float_list, planner, reference, stimulus


def _leaf_only_plan(a=40):
    """DCI bits on the even leaves of N = 128, so that every node is a single leaf."""
    k = a + 24
    n = 2 * k
    pattern = coding.input_interleaver(k)
    kinds = np.where(pattern < a, planner.PAYLOAD, planner.CRC)
    index = np.where(pattern < a, pattern, pattern - a)
    rows, crc_init = crc.dci_check_rows(a)
    plan = planner.make_plan(n, list(range(0, n, 2)), kinds, index, a, rows, crc_init)
    assert all(node.size_log2 == 0 for node in plan.nodes)
    return plan, pattern


def _leaf_only_codeword(plan, pattern, payload, rnti):
    c = np.asarray(crc.dci_attach(payload, rnti), dtype=np.int64)
    u = np.zeros(plan.n, dtype=np.int64)
    u[0::2] = c[pattern]
    return coding.polar_transform(u)


@pytest.mark.parametrize("a,e,n_max", [(12, 72, 9), (40, 108, 9), (40, 432, 9), (40, 1728, 9),
                                       (84, 864, 9), (140, 1728, 10)])
def test_noiseless(a, e, n_max):
    rng = np.random.default_rng(a + e)
    plan = planner.dci_plan(a, e, n_max)
    payload = rng.integers(0, 2, a)
    llrs = coding.rate_recover_float(1.0 - 2.0 * coding.dci_encode(payload, 0x4321, e, n_max),
                                     plan.code)
    result = float_list.decode(plan, llrs, 8, [0x1111, 0x4321])
    assert result.detected and result.et_index == plan.n
    assert list(result.payload) == list(payload)
    assert result.rnti_index == 1
    assert not float_list.decode(plan, llrs, 8, [0x1111]).detected


def test_noisy_decode_and_wrapper():
    rng = np.random.default_rng(13)
    plan = planner.dci_plan(40, 432)
    payload = rng.integers(0, 2, 40)
    channel = stimulus.qpsk_awgn(coding.dci_encode(payload, 9, 432), -3.0, rng)
    llrs = coding.rate_recover_float(channel, plan.code)
    result = float_list.decode(plan, llrs, 8, [9])
    assert result.detected and list(result.payload) == list(payload)
    detected, decoded, rnti_index = reference.float_scl(llrs, plan, 8, [9], False, False)
    assert detected and list(decoded) == list(payload) and rnti_index == 0


def test_equal_metrics_fork_order():
    """Every fork at metric 0: forks go by parent, then bit, and bit-1 forks take free indices."""
    plan = planner.plain_plan(8, [5, 6, 7])
    result = float_list.decode(plan, np.zeros(8), 4)
    assert result.detected and result.selected_path == 0
    assert list(result.path_metrics) == [0.0] * 4
    info = result.decided[:, [5, 6, 7]].tolist()
    assert info == [[0, 0, 0], [1, 0, 0], [0, 0, 1], [1, 0, 1]]
    fixed = decoder.decode(plan, np.zeros(8, dtype=np.int64), 4)
    assert fixed.decided[:, [5, 6, 7]].tolist() == info


def test_lower_index_wins_a_tie():
    plan = planner.plain_plan(4, [2, 3])
    result = float_list.decode(plan, np.array([0.0, 0.0, 0.0, 0.0]), 2)
    assert result.path_metrics[0] == result.path_metrics[1]
    assert result.selected_path == 0


def test_single_path_is_sc():
    """At L = 1 the decoder decides as the fixed-point SC, which nothing saturates here."""
    rng = np.random.default_rng(5)
    plan = planner.dci_plan(12, 72)
    detected = 0
    for trial in range(300):
        payload = rng.integers(0, 2, 12)
        bits = coding.dci_encode(payload, 0x77, 72)
        channel = np.where(bits == 0, 1, -1) * (rng.random(72) > 0.08)
        channel = np.where(rng.random(72) < 0.06, -channel, channel)
        llrs = coding.rate_recover(channel, plan.code)
        assert np.abs(llrs).sum() <= decoder.INT_MAX
        fixed = decoder.decode(plan, llrs, 1, [0x77])
        result = float_list.decode(plan, llrs.astype(np.float64), 1, [0x77])
        assert result.detected == fixed.detected
        assert result.et_index == fixed.et_index
        assert list(result.payload) == list(fixed.payload)
        u, _ = reference.sc_decode(llrs, plan.leaf_kind == planner.FROZEN)
        if result.detected:
            assert list(result.decided[0]) == list(u)
        detected += result.detected
    assert 0 < detected < 300


def test_agrees_with_fixed_point_on_leaf_nodes():
    """With only leaf nodes, the limit off and gate 0, the two decoders make the same list."""
    rng = np.random.default_rng(8)
    plan, pattern = _leaf_only_plan()
    outcomes = set()
    for trial in range(200):
        payload = rng.integers(0, 2, plan.a)
        x = _leaf_only_codeword(plan, pattern, payload, 0x5A5A)
        llrs = np.where(x == 0, 1, -1) * (rng.random(plan.n) > 0.05)
        llrs = np.where(rng.random(plan.n) < 0.02, -llrs, llrs)
        assert np.abs(llrs).sum() <= decoder.INT_MAX
        fixed = decoder.decode(plan, llrs, 8, [0x5A5A, 0x1234])
        result = float_list.decode(plan, llrs.astype(np.float64), 8, [0x5A5A, 0x1234])
        assert result.detected == fixed.detected
        assert result.et_index == fixed.et_index
        outcomes.add((result.detected, result.detected and list(result.payload) == list(payload)))
        if not result.detected:
            continue
        metrics = [m if np.isfinite(m) else decoder.METRIC_NONE for m in result.path_metrics]
        assert metrics == fixed.path_metrics[:8]
        assert result.selected_path == fixed.selected_path
        assert list(result.payload) == list(fixed.payload)
        assert result.rnti_index == fixed.rnti_index
        active = np.isfinite(result.path_metrics)
        assert (result.decided[active] == fixed.decided[active]).all()
    assert len(outcomes) >= 2


def test_noiseless_leaf_only_plan():
    plan, pattern = _leaf_only_plan()
    payload = np.arange(plan.a) % 3 == 0
    x = _leaf_only_codeword(plan, pattern, payload.astype(np.int64), 0x0BAD)
    result = float_list.decode(plan, 1.0 - 2.0 * x, 8, [0x0BAD])
    assert result.detected and list(result.payload) == list(payload.astype(np.int8))


@pytest.mark.parametrize("a,e", [(12, 72), (12, 84), (16, 64)])
def test_node_rules_agree_with_leaves(a, e):
    """Rate-0, REP, rate-1 and SPC nodes give the leaf-by-leaf min-sum metrics exactly.

    Nothing saturates, as every root magnitude is at most 1 and E is below 128.
    """
    rng = np.random.default_rng(a * e)
    plan = planner.dci_plan(a, e)
    detected = 0
    for trial in range(150):
        payload = rng.integers(0, 2, a)
        bits = coding.dci_encode(payload, 0x77, e)
        channel = np.where(bits == 0, 1, -1) * (rng.random(e) > 0.1)
        channel = np.where(rng.random(e) < 0.06, -channel, channel)
        llrs = coding.rate_recover(channel, plan.code)
        assert np.abs(llrs).sum() <= decoder.INT_MAX
        fixed = decoder.decode(plan, llrs, 8, [0x77, 0x1])
        result = float_list.decode(plan, llrs.astype(np.float64), 8, [0x77, 0x1])
        assert (result.detected, result.et_index) == (fixed.detected, fixed.et_index)
        if result.detected:
            metrics = [m if np.isfinite(m) else decoder.METRIC_NONE for m in result.path_metrics]
            assert metrics == fixed.path_metrics[:8]
            assert result.selected_path == fixed.selected_path
            assert list(result.payload) == list(fixed.payload)
            detected += 1
    assert 0 < detected < 150
