import sys
from functools import lru_cache
from pathlib import Path

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode

from gsk_model import blind, budget, coding, decoder, planner, stimulus
from gsk_model.blind import Candidate, DecodeJob
from gsk_model.coreset import Region
from gsk_model.decoder import Limit, ListDecoder

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "bler"))
from run_bler import RECOMMENDED as RECOMMENDED_SETTING  # noqa: E402

RECOMMENDED = RECOMMENDED_SETTING.limit
OPEN_LIMIT = Limit(0xFF, 0xFF)  # ends near 2 S, above any metric of a decode

A = 40
RNTIS = [0x4B1D, 0x0001, 0x1234, 0xFFFE]
CROSSING = {1: 3.0, 2: -1.0, 4: -4.25, 8: -7.0, 16: -10.5}  # Es/N0 near BLER 1e-2, A = 40


def _plan(level, a=A, n_max_log2=9):
    return planner.dci_plan(a, 108 * level, n_max_log2)


def _decode(plan, llrs, limit=RECOMMENDED, rnti=RNTIS, list_size=8):
    gate_factor = RECOMMENDED_SETTING.gate_factor if limit is RECOMMENDED else 0
    return decoder.decode(plan, llrs, list_size, rnti, limit=limit, gate_factor=gate_factor)


def _parity(payload, rnti):
    """p_0 .. p_23 after RNTI scrambling, from py3gpp."""
    with_ones = np.concatenate([np.ones(24, dtype=np.int64), np.asarray(payload, np.int64)])
    return nrCRCEncode(with_ones, "24C", mask=rnti & 0xFFFF)[-24:, 0].astype(np.int64)


def _reports_checking_payload(plan, result, rnti):
    winner = result.decided[result.selected_path]
    parity = _parity(result.payload, rnti[result.rnti_index])
    return all(winner[bit.leaf] == parity[bit.index] for bit in plan.info if bit.is_crc)


def _noise_llrs(plan, es_n0, rng):
    channel = stimulus.noise_llrs(plan.code.e, es_n0, rng)
    return coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)


def _signal_llrs(plan, es_n0, rng, rnti=RNTIS[0]):
    payload = rng.integers(0, 2, plan.a)
    channel = stimulus.qpsk_awgn(coding.dci_encode(payload, rnti, plan.code.e), es_n0, rng)
    return payload, coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)


@lru_cache(maxsize=None)
def _noise_stops(level, es_n0, count, seed):
    plan = _plan(level)
    stops = []
    for frame in range(count):
        result = _decode(plan, _noise_llrs(plan, es_n0, np.random.default_rng([seed, frame])))
        assert not result.detected or _reports_checking_payload(plan, result, RNTIS)
        stops.append(result.et_index)
    return tuple(stops)


def _noise_fraction(level, es_n0, build, count=100, seed=5200):
    plan = _plan(level)
    stops = _noise_stops(level, es_n0, count, seed + level)
    return float(np.mean([budget.cycle_fraction(plan, build, stop) for stop in stops]))


# INDEPENDENT SC
def _butterfly(bits):
    x = np.array(bits, dtype=np.int64) % 2
    step = 1
    while step < len(x):
        for first in range(0, len(x), 2 * step):
            x[first:first + step] ^= x[first + step:first + 2 * step]
        step *= 2
    return x


@lru_cache(maxsize=None)
def _leaf_of_c(e):
    """Leaf of every bit c_k (payload, then scrambled CRC), from py3gpp's polar encoder.

    py3gpp builds the real code only for repetition with N = 512, which AL8 and AL16 use.
    """
    leaves = []
    for k in range(A + 24):
        c = np.zeros(A + 24, dtype=np.int64)
        c[k] = 1
        u = _butterfly(np.asarray(nrPolarEncode(c, e, nmax=9, iil=True)).ravel())
        (leaf,) = np.flatnonzero(u)
        leaves.append(int(leaf))
    return tuple(leaves)


def _sc_then_crc(llrs, e, rnti):
    """SC leaf by leaf, then the CRC of the decided payload against every listed RNTI.

    Also gives the first CRC leaf, in decoding order, that no listed RNTI agrees with, and the
    decision LLR of every leaf.
    """
    leaves = _leaf_of_c(e)
    information = set(leaves)
    u = [0] * len(llrs)
    leaf_llr = [0] * len(llrs)

    def f(a, b):
        magnitude = min(abs(a), abs(b))
        return -magnitude if (a < 0) != (b < 0) and a and b else magnitude

    def g(a, b, bit):
        return max(-127, min(127, b - a if bit else b + a))

    def node(alpha, first):
        if len(alpha) == 1:
            leaf_llr[first] = alpha[0]
            u[first] = int(alpha[0] < 0) if first in information else 0
            return [u[first]]
        half = len(alpha) // 2
        left = node([f(alpha[i], alpha[i + half]) for i in range(half)], first)
        right = node([g(alpha[i], alpha[i + half], left[i]) for i in range(half)], first + half)
        return [left[i] ^ right[i] for i in range(half)] + right

    node([int(v) for v in llrs], 0)
    payload = np.array([u[leaves[k]] for k in range(A)], dtype=np.int64)
    received = [u[leaves[A + j]] for j in range(24)]

    # expected bits from the payload decided before each CRC leaf
    consistent = list(range(len(rnti)))
    stop = None
    for j in sorted(range(24), key=lambda j: leaves[A + j]):
        known = np.array([u[leaves[k]] if leaves[k] < leaves[A + j] else 0 for k in range(A)])
        consistent = [r for r in consistent if _parity(known, rnti[r])[j] == received[j]]
        if not consistent:
            stop = leaves[A + j]
            break
    return dict(u=np.array(u), leaf_llr=np.array(leaf_llr), payload=payload, stop=stop,
                rnti_index=consistent[0] if consistent else None)


def _agrees_with_sc(result, reference, n):
    if reference["stop"] is not None:
        return not result.detected and result.et_index == reference["stop"]
    return (result.detected and result.et_index == n
            and np.array_equal(result.decided[0], reference["u"])
            and np.array_equal(result.payload, reference["payload"])
            and result.rnti_index == reference["rnti_index"])


# N = 1,024
@pytest.mark.parametrize("level", [8, 16])
def test_n1024_first_pass_limit(level):
    # A above 40 with N_MAX 10 gives N = 1,024, whose first node is a rate-0 of 256 leaves
    plan = _plan(level, 100, 10)
    first = plan.nodes[0]
    assert plan.n == 1024 and first.kind == planner.RATE0 and first.last_leaf == 255
    dec = ListDecoder(plan, 8, RNTIS, scale=4000, limit=RECOMMENDED)
    base, slope = RECOMMENDED
    assert dec.limit(first.last_leaf) == 4000 * base + (4000 * slope >> 10) * 256 > 0


def _clean_n1024(level):
    plan = _plan(level, 100, 10)
    payload = np.random.default_rng([5300, level]).integers(0, 2, 100)
    bits = coding.dci_encode(payload, RNTIS[0], plan.code.e, 10)
    llrs = coding.rate_recover(stimulus.ingest(np.where(bits == 0, 31, -31)), plan.code)
    return plan, payload, llrs


@pytest.mark.parametrize("level", [8, 16])
def test_n1024_clean_codeword_without_limit(level):
    plan, payload, llrs = _clean_n1024(level)
    for limit in [Limit(0, 0), None]:
        result = _decode(plan, llrs, limit, RNTIS[:1])
        assert result.detected and np.array_equal(result.payload, payload)
        assert result.metric == 0


@pytest.mark.parametrize("level", [8, 16])
def test_n1024_clean_codeword_recommended(level):
    plan, payload, llrs = _clean_n1024(level)
    result = _decode(plan, llrs, RECOMMENDED, RNTIS[:1])
    assert result.detected and np.array_equal(result.payload, payload)


# NOISE-ONLY CYCLES OFF THE AL4 POINT
@pytest.mark.xfail(strict=True, reason="AL4 noise-only candidates at the AL8 crossing (-7.0 dB) "
                   "budget 0.69 (large) and 0.72 (small) of a full decode at the recommended "
                   "setting")
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al4_at_al8_point(build):
    assert _noise_fraction(4, CROSSING[8], build) <= 0.60


@pytest.mark.xfail(strict=True, reason="AL4 noise-only candidates at the AL4 crossing budget 0.66 "
                   "(large) and 0.70 (small) of a full decode at the recommended setting")
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al4_at_al4_point(build):
    assert _noise_fraction(4, CROSSING[4], build) <= 0.60


@pytest.mark.xfail(strict=True, reason="AL4 noise-only tasks of a 100-bit payload size budget "
                   "0.92 (large) and 0.92 (small) of a full decode at the recommended setting")
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al4_large_payload(build):
    plan = _plan(4, 100)
    fractions = []
    for frame in range(60):
        llrs = _noise_llrs(plan, CROSSING[4], np.random.default_rng([5250, frame]))
        result = _decode(plan, llrs)
        fractions.append(budget.cycle_fraction(plan, build, result.et_index))
    assert np.mean(fractions) <= 0.60


@pytest.mark.xfail(strict=True, reason="AL1 (N = 128) and AL2 (N = 256) noise-only candidates at "
                   "their own crossings budget 0.78 to 0.80 of a full decode at the recommended "
                   "setting")
@pytest.mark.parametrize("level", [1, 2])
@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_low_levels(level, build):
    assert _noise_fraction(level, CROSSING[level], build) <= 0.60


@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al16(build):
    assert _noise_fraction(16, CROSSING[16], build) <= 0.60


@pytest.mark.parametrize("build", ["large", "small"])
def test_noise_cycles_al8(build):
    assert _noise_fraction(8, CROSSING[8], build, count=200) <= 0.60


@pytest.mark.parametrize("level", [1, 2])
def test_other_levels_keep_correct_paths(level):
    # Frames near the level's crossing give the same outcome at the recommended limit and at
    # a limit that never kills, both with the recommended gate
    plan = _plan(level)
    rng = np.random.default_rng([5400, level])
    detections = 0
    for _ in range(30):
        payload, llrs = _signal_llrs(plan, CROSSING[level], rng)
        limited = _decode(plan, llrs, RECOMMENDED, RNTIS[:1])
        unlimited = decoder.decode(plan, llrs, 8, RNTIS[:1], limit=OPEN_LIMIT,
                                   gate_factor=RECOMMENDED_SETTING.gate_factor)
        assert limited.detected == unlimited.detected
        if limited.detected:
            detections += 1
            assert np.array_equal(limited.payload, payload)
            assert np.array_equal(limited.payload, unlimited.payload)
            assert limited.metric == unlimited.metric
    assert detections >= 25


# CORRECT PATHS ABOVE THE CROSSING
ABOVE = {4: (-2.0, [6104, 335]), 8: (-4.0, [6248, 67]), 16: (-8.0, [6116, 363])}


@pytest.mark.parametrize("level", [4, 8, 16])
def test_above_crossing_without_limit_keeps_path(level):
    es_n0, seed = ABOVE[level]
    plan = _plan(level)
    payload, llrs = _signal_llrs(plan, es_n0, np.random.default_rng(seed))
    result = _decode(plan, llrs, None, RNTIS[:1])
    assert result.detected and np.array_equal(result.payload, payload)


@pytest.mark.parametrize("level", [4, 8, 16])
def test_above_crossing_limit_keeps_path(level):
    es_n0, seed = ABOVE[level]
    plan = _plan(level)
    payload, llrs = _signal_llrs(plan, es_n0, np.random.default_rng(seed))
    result = _decode(plan, llrs, RECOMMENDED, RNTIS[:1])
    assert result.detected and np.array_equal(result.payload, payload)
    unlimited = _decode(plan, llrs, None, RNTIS[:1])
    assert result.metric == unlimited.metric


# FALSE DETECTIONS IN A MIXED JOB
@pytest.mark.parametrize("level", [4, 8])
def test_mixed_job_noise_not_detected(level):
    plan = _plan(level)
    for frame in range(150):
        llrs = _noise_llrs(plan, CROSSING[level], np.random.default_rng([5500, level, frame]))
        result = _decode(plan, llrs)
        assert not result.detected
        assert result.et_index < plan.n


# EQUAL CCES AT DIFFERENT LEVELS
def _nested_job(limit, streams, sizes):
    region = Region(cce_count=16, duration=2)
    candidates = [Candidate(0, 4), Candidate(0, 8), Candidate(0, 16), Candidate(8, 8)]
    job = DecodeJob(region, candidates, sizes, RNTIS, limit_enable=limit is not None,
                    base_factor=0 if limit is None else limit.base_factor,
                    slope_factor=0 if limit is None else limit.slope_factor)
    return job, blind.run_job(job, streams)


def _nested_streams():
    region = Region(cce_count=16, duration=2)
    rng = np.random.default_rng(6000)
    payload = rng.integers(0, 2, A)
    codeword = coding.dci_encode(payload, RNTIS[2], 864)
    streams = stimulus.candidate_streams(region, 0, 8, np.where(codeword == 0, 100, -100))
    streams = stimulus.candidate_streams(region, 8, 8, rng.integers(-40, 41, 864), streams)
    return region, payload, streams


@pytest.mark.parametrize("limit", [None, Limit(0, 0), RECOMMENDED])
def test_nested_candidates_take_their_own_scale(limit):
    region, payload, streams = _nested_streams()
    sizes = [44, A]
    job, records = _nested_job(limit, streams, sizes)
    assert job.check() is None
    for candidate, record in zip(job.candidates, records):
        channel = blind.candidate_llrs(region, candidate, streams)

        # every task of the candidate runs the job's limit with its own recovery's scale
        for size_index, task in enumerate(record.tasks):
            plan = planner.dci_plan(sizes[size_index], candidate.e)
            llrs = coding.rate_recover(channel, plan.code)
            alone = decoder.decode(plan, llrs, 8, RNTIS, limit=limit,
                                   scale=coding.llr_scale(llrs, plan.code))
            assert task.et_index == alone.et_index
            assert task.path_metrics == alone.path_metrics
            assert task.detected == alone.detected
    sent = records[1]
    assert sent.detected and sent.size_index == 1 and sent.rnti_index == 2
    assert np.array_equal(sent.payload, payload)


def test_jobs_sharing_a_candidate_keep_their_limits():
    _, payload, streams = _nested_streams()
    _, limited = _nested_job(Limit(0, 0), streams, [A])
    _, unlimited = _nested_job(None, streams, [A])
    for records in (limited, unlimited):
        assert records[1].detected and np.array_equal(records[1].payload, payload)
    first = planner.dci_plan(A, 864).nodes[0].last_leaf
    assert not limited[3].detected and limited[3].et_index == first
    assert unlimited[3].et_index > first


# CRC MISMATCHES AT EVERY MAGNITUDE
def _two_paths_at_p0(magnitude):
    plan = _plan(8)
    dec = ListDecoder(plan, 2, rnti=RNTIS[:1])
    dec.active[:] = True
    wanted = _parity(np.zeros(A, dtype=np.int64), RNTIS[0])[0]
    llr = magnitude if wanted else -magnitude
    p0 = next(bit.leaf for bit in plan.info if bit.is_crc and bit.index == 0)
    try:
        dec.plain(np.zeros(2, dtype=np.int64), p0, 0, np.array([llr, -llr]))
    except decoder._Terminated:
        pass
    return dec


@pytest.mark.parametrize("magnitude", [1, 8, 126, 127])
def test_mismatch_kills_at_every_magnitude(magnitude):
    assert list(_two_paths_at_p0(magnitude).active) == [False, True]


def test_loosest_setting_noise_not_detected():
    plan = _plan(4)
    for frame in range(4):
        llrs = _noise_llrs(plan, CROSSING[4], np.random.default_rng([5600, frame]))
        for limit in (None, Limit(255, 255)):
            assert not _decode(plan, llrs, limit).detected


# LIST SIZE 1
@pytest.mark.parametrize("limit", [None, Limit(0, 0), RECOMMENDED])
def test_list1_equals_sc_then_crc(limit):
    plan = _plan(8)
    rng = np.random.default_rng([5700, 0 if limit is None else limit.base_factor + 1])
    outcomes = set()
    for trial in range(24):
        rnti = RNTIS[:1 + trial % 4]
        _, llrs = _signal_llrs(plan, float(rng.uniform(-9.0, -5.0)), rng, rnti[-1])
        result = _decode(plan, llrs, limit, rnti, list_size=1)
        reference = _sc_then_crc(llrs, plan.code.e, rnti)
        assert _agrees_with_sc(result, reference, plan.n)
        outcomes.add(result.detected)
    assert outcomes == {True, False}


def _rep_crc_case(toward_wrong):
    """AL8 codeword whose REP at u488 sees a small lambda against p_2.

    The 64 positions that u489 reaches are set to magnitude 1, toward_wrong of them leaning to
    the codeword with p_2 inverted.
    """
    plan = _plan(8)
    leaves = _leaf_of_c(plan.code.e)
    payload = np.random.default_rng(5801).integers(0, 2, A)  # p_2 = 1
    c = np.concatenate([payload, _parity(payload, RNTIS[0])])
    u = np.zeros(plan.n, dtype=np.int64)
    u[list(leaves)] = c
    p2 = leaves[A + 2]
    x = _butterfly(u)
    flipped = u.copy()
    flipped[p2] ^= 1
    x_wrong = _butterfly(flipped)
    reached = np.flatnonzero(x != x_wrong)
    llrs = np.where(x == 0, 40, -40)
    llrs[reached[:toward_wrong]] = np.where(x_wrong[reached[:toward_wrong]] == 0, 1, -1)
    llrs[reached[toward_wrong:]] = np.where(x[reached[toward_wrong:]] == 0, 1, -1)
    return plan, payload, llrs, p2, int(u[p2])


@pytest.mark.parametrize("toward_wrong,magnitude", [(32, 0), (34, 4), (35, 6)])
def test_list1_rep_crc_bit_small_lambda(toward_wrong, magnitude):
    plan, payload, llrs, p2, wanted = _rep_crc_case(toward_wrong)
    rep = next(node for node in plan.nodes if node.rep_crc)
    assert rep.last_leaf == p2 == 489
    reference = _sc_then_crc(llrs, plan.code.e, RNTIS[:1])
    lam = int(reference["leaf_llr"][p2])
    assert abs(lam) == magnitude and int(lam < 0) != wanted
    assert np.array_equal(reference["payload"], payload) and reference["stop"] == p2

    # one path stops where SC's CRC fails
    for limit in (None, RECOMMENDED):
        one = _decode(plan, llrs, limit, RNTIS[:1], list_size=1)
        assert _agrees_with_sc(one, reference, plan.n)


@pytest.mark.parametrize("toward_wrong,magnitude", [(32, 0), (34, 4), (35, 6)])
def test_list2_rep_crc_bit_small_lambda(toward_wrong, magnitude):
    plan, payload, llrs, _, _ = _rep_crc_case(toward_wrong)
    # The gate takes p_2 at its cost. Without the limit the gate is off, and the hard CRC rule
    # kills the path that carries this codeword.
    two = _decode(plan, llrs, RECOMMENDED, RNTIS[:1], list_size=2)
    assert two.detected and np.array_equal(two.payload, payload)


def _ramp_case():
    plan = _plan(8)
    rng = np.random.default_rng([5900, 320])
    payload = rng.integers(0, 2, A)
    es_n0 = float(rng.uniform(-8.0, -5.0))
    channel = stimulus.qpsk_awgn(coding.dci_encode(payload, RNTIS[0], plan.code.e), es_n0, rng)
    return plan, payload, coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)),
                                              plan.code)


def test_list1_without_limit_equals_sc():
    plan, payload, llrs = _ramp_case()
    reference = _sc_then_crc(llrs, plan.code.e, RNTIS[:1])
    assert np.array_equal(reference["payload"], payload)
    result = _decode(plan, llrs, None, RNTIS[:1], list_size=1)
    assert _agrees_with_sc(result, reference, plan.n)
    assert result.metric == 532


def test_list1_recommended_limit_equals_sc():
    plan, _, llrs = _ramp_case()
    reference = _sc_then_crc(llrs, plan.code.e, RNTIS[:1])
    result = _decode(plan, llrs, RECOMMENDED, RNTIS[:1], list_size=1)
    assert _agrees_with_sc(result, reference, plan.n)
    tight = _decode(plan, llrs, Limit(0, 0), RNTIS[:1], list_size=1)
    assert _agrees_with_sc(tight, reference, plan.n)


# VALIDATION ORDER
@pytest.mark.parametrize("enable,factors", [(True, (255, 255)), (True, (0, 0)), (False, (7, 9))])
def test_limit_fields_never_outrank_table_codes(enable, factors):
    # the table (AGG_LEVEL 3, code 0x1E) is reported whatever the limit fields hold
    job = DecodeJob(Region(cce_count=16), [Candidate(0, 4), Candidate(4, 3)], [A], RNTIS,
                    limit_enable=enable, base_factor=factors[0], slope_factor=factors[1])
    assert job.check() == ("BAD_AGG_LEVEL", 0x1E, 0x0108)
