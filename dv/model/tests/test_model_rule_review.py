import sys
from pathlib import Path

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

from gsk_model import blind, budget, coding, decoder, planner, reference, stimulus
from gsk_model.blind import Candidate, DecodeJob
from gsk_model.coreset import Region
from gsk_model.decoder import METRIC_MAX, METRIC_NONE, Limit, ListDecoder

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "bler"))
from run_bler import RECOMMENDED as RECOMMENDED_SETTING  # noqa: E402

RECOMMENDED = RECOMMENDED_SETTING.limit

A = 40
E = 864  # AL8, repetition, so py3gpp encodes the whole chain
RNTIS = [0x4B1D, 0x0001, 0x1234, 0xFFFE]
NOISE_E = 432


def _plan(e=E):
    return planner.dci_plan(A, e)


def _crc_leaf(plan, j):
    return next(bit.leaf for bit in plan.info if bit.is_crc and bit.index == j)


def _parity(payload, rnti):
    """p_0 .. p_23 of a payload after RNTI scrambling, from py3gpp."""
    with_ones = np.concatenate([np.ones(24, dtype=np.int64), np.asarray(payload, np.int64)])
    return nrCRCEncode(with_ones, "24C", mask=rnti & 0xFFFF)[-24:, 0].astype(np.int64)


def _checks(plan, result, rnti):
    """A reported payload checks when the winner's CRC leaves hold its scrambled CRC."""
    parity = _parity(result.payload, rnti[result.rnti_index])
    winner = result.decided[result.selected_path]
    return all(winner[bit.leaf] == parity[bit.index] for bit in plan.info if bit.is_crc)


def _sent(rng, es_n0, rnti, strength=None):
    payload = rng.integers(0, 2, A)
    bits = stimulus.py3gpp_dci_encode(payload, rnti, E)
    if strength is not None:
        channel = np.where(bits == 0, strength, -strength)
    else:
        channel = stimulus.qpsk_awgn(bits, es_n0, rng)
    llrs = stimulus.ingest(stimulus.quantize(channel)) if strength is None else channel
    return payload, coding.rate_recover(np.asarray(llrs, dtype=np.int64), _plan().code)


def _values():
    return dict(limit=RECOMMENDED, gate_factor=RECOMMENDED_SETTING.gate_factor)


def _all_active(plan, paths, **kwargs):
    dec = ListDecoder(plan, paths, **kwargs)
    dec.active[:] = True
    return dec


# INDEPENDENT SC
def _f(a, b):
    return int(np.sign(a) * np.sign(b)) * min(abs(a), abs(b))


def _sat(value):
    return max(-127, min(127, value))


def _sc(llrs, plan, rnti, hard_rule):
    """Leaf-by-leaf SC. CRC leaves follow the hard rule as written when hard_rule is set."""
    kind = plan.leaf_kind
    by_leaf = {bit.leaf: bit for bit in plan.info}
    parity_state = {"payload": np.zeros(A, dtype=np.int64), "mask": (1 << len(rnti)) - 1}
    u = np.zeros(plan.n, dtype=np.int64)

    def leaf_decision(leaf, llr):
        hd = int(llr < 0)
        if kind[leaf] == planner.FROZEN:
            return 0
        bit = by_leaf[leaf]
        if kind[leaf] == planner.PAYLOAD:
            parity_state["payload"][bit.index] = hd
            return hd
        if not hard_rule:
            return hd

        # payload bits after p_j never reach it, so zeros stand in for them
        wanted = [_parity(parity_state["payload"], r)[bit.index] for r in rnti]
        listed = [r for r in range(len(rnti)) if parity_state["mask"] >> r & 1]
        agree = [r for r in listed if wanted[r] == hd]
        if agree:
            if bit.index >= 8:
                parity_state["mask"] = sum(1 << r for r in agree)
            return hd
        raise StopIteration(leaf)

    def node(alpha, first):
        if len(alpha) == 1:
            u[first] = leaf_decision(first, alpha[0])
            return [int(u[first])]
        half = len(alpha) // 2
        left = node([_f(alpha[i], alpha[i + half]) for i in range(half)], first)
        right = node([_sat(alpha[i + half] + (-alpha[i] if left[i] else alpha[i]))
                      for i in range(half)], first + half)
        return [left[i] ^ right[i] for i in range(half)] + right

    try:
        node([int(v) for v in llrs], 0)
    except StopIteration as stop:
        return False, None, stop.args[0], 0
    return True, u, plan.n, parity_state["mask"]


def _payload_of(plan, u):
    payload = np.zeros(A, dtype=np.int64)
    for bit in plan.info:
        if not bit.is_crc:
            payload[bit.index] = u[bit.leaf]
    return payload


def _sc_crc_passes(plan, u, rnti):
    payload = _payload_of(plan, u)
    crc_leaves = {bit.index: bit.leaf for bit in plan.info if bit.is_crc}
    received = np.array([u[crc_leaves[j]] for j in range(24)])
    return any(np.array_equal(received, _parity(payload, r)) for r in rnti)


# FALSE DETECTIONS
def test_noise_false_detections_four_rntis():
    # Expect none in 300 candidates from the specification's estimate
    plan = _plan(NOISE_E)
    detections = 0
    for frame in range(300):
        rng = np.random.default_rng([2718, frame])
        channel = stimulus.noise_llrs(NOISE_E, -4.25, rng)
        llrs = coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)
        result = decoder.decode(plan, llrs, 8, RNTIS, **_values())
        if result.detected:
            detections += 1
            assert _checks(plan, result, RNTIS)
        else:
            assert result.et_index < plan.n
    assert detections == 0


def _mixed_job(candidates, limit=RECOMMENDED):
    """Decode job of mixed AL4 and AL8 candidates with one limit."""
    return DecodeJob(Region(cce_count=16), candidates, [A], RNTIS, limit_enable=limit is not None,
                     base_factor=0 if limit is None else limit.base_factor,
                     slope_factor=0 if limit is None else limit.slope_factor)


def test_loosest_setting_noise_not_detected():
    # No descriptor value lets a CRC mismatch through, so the loosest settings still stop noise
    candidates = [Candidate(0, 4), Candidate(8, 8)]
    for limit in (None, Limit(255, 255)):
        assert _mixed_job(candidates, limit).check() is None
    plan = _plan(NOISE_E)
    for frame in range(6):
        channel = stimulus.noise_llrs(NOISE_E, -4.25, np.random.default_rng([2719, frame]))
        llrs = coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)
        for limit in (None, Limit(255, 255)):
            assert not decoder.decode(plan, llrs, 8, RNTIS, limit=limit).detected


def _noise_candidate(frame):
    plan = _plan(NOISE_E)
    rng = np.random.default_rng([2718, frame])
    channel = stimulus.noise_llrs(NOISE_E, -4.25, rng)
    return plan, coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code), \
        coding.rate_recover_float(channel, plan.code)


def test_noise_candidate_at_recommended_values():
    plan, llrs, exact = _noise_candidate(3722)
    result = decoder.decode(plan, llrs, 8, RNTIS, **_values())
    assert not result.detected
    hard = decoder.decode(plan, llrs, 8, RNTIS)
    assert not hard.detected
    assert not reference.float_scl(exact, plan, 8, RNTIS)[0]


def test_noise_candidate_in_mixed_job():
    # The AL4 candidate of a mixed job takes the job's limit and its own LLR scale
    plan, llrs, _ = _noise_candidate(3722)
    channel = stimulus.noise_llrs(NOISE_E, -4.25, np.random.default_rng([2718, 3722]))
    candidate = Candidate(0, 4)
    job = _mixed_job([candidate, Candidate(8, 8)])
    assert job.check() is None
    streams = stimulus.candidate_streams(job.region, 0, 4, stimulus.quantize(channel))
    record = blind.decode_candidate(job, candidate, streams)
    assert not record.detected
    alone = decoder.decode(plan, llrs, 8, RNTIS, **_values())
    assert record.tasks[0].et_index == alone.et_index


def _noise_cycle_fraction(level, es_n0, build, mixed=True):
    """Mean budgeted cycle fraction of noise-only candidates at one level, decoded as part of a
    mixed AL4 and AL8 job or of a job of that level alone."""
    e = 108 * level
    plan = _plan(e)
    candidate = Candidate(0, level)
    others = [Candidate(8, 8) if level == 4 else Candidate(8, 4)] if mixed else []
    job = _mixed_job([candidate] + others)
    assert job.check() is None
    fractions = []
    for frame in range(200):
        rng = np.random.default_rng([2721, frame])
        channel = stimulus.noise_llrs(e, es_n0, rng)
        streams = stimulus.candidate_streams(job.region, 0, level, stimulus.quantize(channel))
        record = blind.decode_candidate(job, candidate, streams)
        fractions.append(budget.cycle_fraction(plan, build, record.et_index))
    return float(np.mean(fractions))


@pytest.mark.xfail(strict=True, reason="AL4 noise-only candidates at -4.25 dB budget 0.67 (large) "
                   "and 0.70 (small) of a full decode at the recommended setting")
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al4(build):
    assert _noise_cycle_fraction(4, -4.25, build, mixed=False) <= 0.60


@pytest.mark.xfail(strict=True, reason="the AL4 candidate of a mixed job takes the same limit and "
                   "budgets 0.67 (large) and 0.70 (small) of a full decode at -4.25 dB")
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al4_in_mixed_job(build):
    assert _noise_cycle_fraction(4, -4.25, build) <= 0.60


@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al8(build):
    assert _noise_cycle_fraction(8, -7.0, build) <= 0.60


# MASKED CRC BITS
@pytest.mark.parametrize("magnitude", [5, 100])
def test_rntis_split_then_last_disagrees(magnitude):
    plan = _plan()
    rnti = [0x8000, 0x4000]  # split at p_8, swap at p_9
    wanted = _parity(np.zeros(A, dtype=np.int64), 0)
    dec = _all_active(plan, 2, rnti=rnti)

    # p_8: each hard decision matches one RNTI, whatever the magnitude
    hd = np.array([wanted[8] ^ 1, wanted[8]])
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 8), 8,
              np.where(hd == 1, -100, 100))
    assert list(dec.active) == [True, True]
    assert list(dec.mask) == [0b01, 0b10]
    assert list(dec.metric) == [0, 0] and dec.offset == 0

    # p_9: both paths see the bit their own RNTI rejects, and the hard rule kills both
    reject = np.array([wanted[9] ^ 1, wanted[9]])
    lambdas = np.where(reject == 1, -magnitude, magnitude)
    with pytest.raises(decoder._Terminated):
        dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 9), 9, lambdas)
    assert not dec.active.any()


@pytest.mark.parametrize("limit", [None, RECOMMENDED])
def test_listed_rntis_split_in_decode(limit):
    rng = np.random.default_rng(41)
    payload, llrs = _sent(rng, None, 0x4B1D, strength=40)
    plan = _plan()

    # 0xCB1D leaves at p_8, 0x4B1D is reported from index 1
    result = decoder.decode(plan, llrs, 8, [0xCB1D, 0x4B1D], limit=limit)
    assert result.detected and result.rnti_index == 1
    assert np.array_equal(result.payload, payload)
    assert _checks(plan, result, [0xCB1D, 0x4B1D])


# KILL AT THE LAST CRC BIT
@pytest.mark.parametrize("rnti", [[0x4B1C], [0xCB1D, 0x4B1C], [0x4B1C, 0xCB1D, 0x0B1D]])
def test_kill_at_last_crc_bit(rnti):
    rng = np.random.default_rng(42)
    _, llrs = _sent(rng, None, 0x4B1D, strength=40)
    plan = _plan()
    assert _crc_leaf(plan, 23) == plan.n - 1
    result = decoder.decode(plan, llrs, 8, rnti, **_values())
    assert not result.detected
    assert result.et_index == plan.n - 1
    assert result.payload_int == 0 and result.metric == 0 and result.rnti_index == 0
    assert result.path_metrics == [METRIC_NONE] * 8


def test_last_crc_bit_listed_rnti_survives():
    rng = np.random.default_rng(42)
    payload, llrs = _sent(rng, None, 0x4B1D, strength=40)
    plan = _plan()
    result = decoder.decode(plan, llrs, 8, [0x4B1C, 0xCB1D, 0x4B1D], **_values())
    assert result.detected and result.et_index == plan.n
    assert result.rnti_index == 2 and np.array_equal(result.payload, payload)


def _transform(u):
    x = np.array(u, dtype=np.int64) % 2
    step = 1
    while step < len(x):
        for first in range(0, len(x), 2 * step):
            x[first:first + step] ^= x[first + step:first + 2 * step]
        step *= 2
    return x


def _wrong_p2_codeword():
    rng = np.random.default_rng(44)
    _, llrs = _sent(rng, None, RNTIS[0], strength=40)
    plan = _plan()
    sent, u, _, _ = _sc(llrs, plan, RNTIS[:1], False)
    assert sent and np.array_equal(_transform(u), (llrs < 0).astype(np.int64))

    # p_2 inverted in the codeword, so the REP at u488 sees a large abs(lambda) against it
    u[489] ^= 1
    return plan, u, np.where(_transform(u) == 0, 40, -40)


def test_rep_crc_bit_kill_at_l1():
    plan, _, received = _wrong_p2_codeword()
    result = decoder.decode(plan, received, 1, RNTIS[:1], **_values())
    assert not result.detected and result.et_index == 489


def test_rep_crc_bit_wrong_list_result_checks():
    plan, u, received = _wrong_p2_codeword()
    result = decoder.decode(plan, received, 8, RNTIS[:1], **_values())
    if result.detected:
        assert _checks(plan, result, RNTIS[:1])
        assert not np.array_equal(result.decided[result.selected_path], u)
    else:
        assert result.et_index >= 489


# LIMIT
@pytest.mark.parametrize("leaf,absolute,alive", [
    (511, 288, True), (511, 289, False),  # 13,000 + 119 x 512 = 73,928
    (500, 283, True), (500, 284, False),  # 72,619
    (0, 51, True), (0, 52, False),  # 13,119
])
def test_limit_at_13_61(leaf, absolute, alive):
    plan = _plan()
    dec = _all_active(plan, 2, scale=1000, limit=Limit(13, 61))
    dec.offset = 30
    dec.metric[:] = [absolute - 30, 0]
    dec.plain(np.zeros(2, dtype=np.int64), leaf)
    assert dec.active[0] == alive


@pytest.mark.parametrize("limit", [Limit(0, 0), RECOMMENDED, Limit(255, 255)])
def test_clean_codeword_survives_every_setting(limit):
    rng = np.random.default_rng(43)
    payload, llrs = _sent(rng, None, 0x4B1D, strength=40)
    plan = _plan()
    dec = ListDecoder(plan, 8, [0x4B1D], scale=coding.llr_scale(llrs, plan.code), limit=limit)
    assert dec.limit(plan.nodes[0].last_leaf) >= 0
    result = decoder.decode(plan, llrs, 8, [0x4B1D], limit=limit)
    assert result.detected and np.array_equal(result.payload, payload) and result.metric == 0


def test_mismatch_near_saturated_metric():
    plan = _plan()
    dec = _all_active(plan, 2, rnti=[0])
    wanted = _parity(np.zeros(A, dtype=np.int64), 0)[0]
    dec.metric[:] = [METRIC_MAX - 3, 0]
    llr = 5 if wanted else -5
    dec.plain(np.zeros(2, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([llr, -llr]))
    assert list(dec.active) == [False, True]
    assert dec.metric[1] == 0 and dec.offset == 0


# LIST SIZE 1
@pytest.mark.parametrize("limit", [None, RECOMMENDED])
def test_list1_against_independent_sc(limit):
    rng = np.random.default_rng(3000 + (limit is None))
    plan = _plan()
    detections = 0
    for trial in range(24):
        rnti = RNTIS[:1 + trial % 4]
        _, llrs = _sent(rng, float(rng.uniform(-6.5, -3.0)), rnti[-1])
        result = decoder.decode(plan, llrs, 1, rnti, limit=limit)
        detected, u, stop, mask = _sc(llrs, plan, rnti, True)
        assert result.detected == detected and result.et_index == stop
        if not detected:
            continue
        detections += 1
        assert np.array_equal(result.decided[0], u)
        assert result.rnti_index == (mask & -mask).bit_length() - 1
        assert _checks(plan, result, rnti)
        _, plain, _, _ = _sc(llrs, plan, rnti, False)
        assert np.array_equal(plain, u)
    assert detections > 0


class _CrcBits(ListDecoder):
    def _crc_check(self, j, llr):
        self.taken = super()._crc_check(j, llr)
        return self.taken


def test_list1_crc_leaf_decides_as_sc():
    # The single path keeps its hard decision, which fails the CRC, so it stops at p_0
    plan = _plan()
    dec = _CrcBits(plan, 1, rnti=RNTIS[:1], **_values())
    wanted = _parity(np.zeros(A, dtype=np.int64), RNTIS[0])[0]
    llr = 3 if wanted else -3
    with pytest.raises(decoder._Terminated):
        dec.plain(np.zeros(1, dtype=np.int64), _crc_leaf(plan, 0), 0, np.array([llr]))
    assert dec.taken[0] == int(llr < 0)
    assert not dec.active.any() and dec.offset == 0


def test_list1_frame_decides_as_sc():
    # SC decides this frame's payload right and a CRC bit wrong, so one path is not detected
    rng = np.random.default_rng([3300, 137])
    payload, llrs = _sent(rng, float(rng.uniform(-9, -5)), RNTIS[0])
    plan = _plan()
    result = decoder.decode(plan, llrs, 1, RNTIS[:1], **_values())
    _, plain, _, _ = _sc(llrs, plan, RNTIS[:1], False)
    assert np.array_equal(_payload_of(plan, plain), payload)
    assert not _sc_crc_passes(plan, plain, RNTIS[:1])
    first_failure, _ = reference.crc_first_failure(plan, plain, RNTIS[:1])
    assert not result.detected and result.et_index == first_failure


# SURVIVORS
def test_survivors_report_checking_payloads():
    plan = _plan()
    survivors = 0
    for frame in range(12):
        rng = np.random.default_rng([2720, frame])
        _, llrs = _sent(rng, -7.5, RNTIS[frame % 4])
        result = decoder.decode(plan, llrs, 8, RNTIS)
        if not result.detected:
            continue
        assert _checks(plan, result, RNTIS)
        for path in range(8):
            if result.path_metrics[path] == METRIC_NONE:
                continue
            survivors += 1
            u = result.decided[path]
            assert any(np.array_equal(
                [u[bit.leaf] for bit in sorted(plan.info, key=lambda b: b.index) if bit.is_crc],
                _parity(_payload_of(plan, u), r)) for r in RNTIS)
    assert survivors > 0


@pytest.mark.parametrize("limit", [None, RECOMMENDED])
def test_rep_crc_leaf_at_l1(limit):
    # The REP at u488 ends in p_2, and its lambda is the g of both leaves
    plan = _plan()
    rep = next(node for node in plan.nodes if node.rep_crc)
    assert (rep.leaf, rep.size, _crc_leaf(plan, 2)) == (488, 2, 489)
    rng = np.random.default_rng(3200)
    seen = 0
    for trial in range(30):
        _, llrs = _sent(rng, float(rng.uniform(-8.0, -5.0)), RNTIS[0])
        result = decoder.decode(plan, llrs, 1, RNTIS[:1], limit=limit)
        detected, u, stop, _ = _sc(llrs, plan, RNTIS[:1], True)
        assert result.detected == detected and result.et_index == stop
        if detected:
            assert np.array_equal(result.decided[0], u)
            seen += 1
    assert seen > 0
