import sys
from pathlib import Path

import numpy as np
import pytest

from gsk_model import coding, decoder, planner, stimulus
from gsk_model.decoder import INT_MAX, Limit, ListDecoder, crc_gate

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "bler"))
from run_bler import RECOMMENDED, TailSurvey  # noqa: E402

RNTIS = [0x4B1D, 0x0001, 0x1234, 0xFFFE]
NOISE_ES_N0 = -4.25
NOISE_COUNT = 40
OPEN_LIMIT = Limit(0xFF, 0xFF)  # ends near 2 S, above any metric of a decode


def _noise(seed, a=40, e=432, n_max_log2=9):
    plan = planner.dci_plan(a, e, n_max_log2)
    rng = np.random.default_rng(seed)
    channel = stimulus.noise_llrs(plan.code.e, NOISE_ES_N0, rng)
    llrs = coding.rate_recover(stimulus.ingest(stimulus.quantize(channel)), plan.code)
    return plan, llrs


def _sent(seed, level, a, es_n0, scale, n_max_log2=9):
    plan = planner.dci_plan(a, 108 * level, n_max_log2)
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, a)
    bits = coding.dci_encode(payload, RNTIS[0], plan.code.e, n_max_log2)
    channel = stimulus.qpsk_awgn(bits, es_n0, rng)
    llrs = coding.rate_recover(stimulus.ingest(stimulus.quantize(channel, scale)), plan.code)
    return plan, llrs, payload


# GATE AND FALSE DETECTION
def test_gate_without_limit_noise_not_detected():
    plan, llrs = _noise(7000)
    result = decoder.decode(plan, llrs, 8, RNTIS, limit=None, gate_factor=255)
    assert not result.detected


def test_hard_rule_same_noise_not_detected():
    plan, llrs = _noise(7000)
    assert not decoder.decode(plan, llrs, 8, RNTIS, limit=None, gate_factor=0).detected
    assert not decoder.decode(plan, llrs, 8, RNTIS, limit=RECOMMENDED.limit, gate_factor=255).detected


class GatedTail(ListDecoder):
    """Decoder that also gates the CRC bits after the last payload bit."""

    def gate_at(self, j):
        return self.gate


class GatedTailSurvey(TailSurvey):
    def gate_at(self, j):
        return self.gate


def test_estimate_counts_gate_flips():
    # A limit that never kills keeps the gate on and lets the gate's detections through. The
    # gate is also applied to the tail, which the hardware never does, so that flips happen
    # where the survey has to follow both outcomes.
    weights = []
    detections = 0
    for seed in range(7000, 7000 + NOISE_COUNT):
        plan, llrs = _noise(seed)
        scale = coding.llr_scale(llrs, plan.code)
        gated = GatedTail(plan, 8, RNTIS, None, scale, OPEN_LIMIT, gate_factor=255)
        detections += gated.run(llrs).detected
        survey = GatedTailSurvey(plan, 8, RNTIS, None, scale, OPEN_LIMIT, gate_factor=255)
        survey.run(llrs)
        weights.append(survey.weight())

    # three of the forty are reported, so an estimate that counts them is near 0.075
    assert detections >= 2
    assert np.mean(weights) >= 0.25 * detections / NOISE_COUNT


def test_estimate_of_hard_tail():
    # with the hard tail every path alive at the end weighs its RNTIs times 2^-21
    for seed in range(7000, 7010):
        plan, llrs = _noise(seed)
        scale = coding.llr_scale(llrs, plan.code)
        survey = TailSurvey(plan, 8, RNTIS, None, scale, OPEN_LIMIT, gate_factor=255)
        survey.run(llrs)
        assert survey.tail_flips == 0 and plan.tail_start == 3
        assert survey.weight() == 4 * survey.active.sum() * 2.0 ** -21


# WIDTHS AND SCALE
@pytest.mark.parametrize("level,a", [(1, 60), (2, 100), (2, 140)])
def test_scale_masks_exactly_the_shortening_fills(level, a):
    plan = planner.dci_plan(a, 108 * level)
    assert plan.code.mode == coding.SHORTEN
    llrs = coding.rate_recover(np.full(plan.code.e, -coding.CHAN_MAX), plan.code)
    assert np.array_equal(llrs == 63, coding.fill_positions(plan.code))
    assert coding.llr_scale(llrs, plan.code) == coding.CHAN_MAX * plan.code.e


@pytest.mark.parametrize("n_log2", [5, 9, 10])
def test_limit_and_gate_widths_at_largest_scale(n_log2):
    scale = 63 << n_log2
    rule = Limit(255, 255)
    start = rule.start(scale)
    step = rule.step(scale, n_log2)
    assert scale < 1 << 16 and start < 1 << 24 and step == 16065 and step < 1 << 14
    assert start + step * (1 << n_log2) < 1 << 25
    assert crc_gate(scale, 255, n_log2, 8) == INT_MAX
    assert crc_gate(scale, 255, n_log2, 1) == 0
    assert crc_gate(scale, 255, n_log2, 8, limit_on=False) == 0


def test_saturated_metric_against_largest_limit():
    plan = planner.dci_plan(140, 1728, 10)
    dec = ListDecoder(plan, 8, RNTIS, scale=63 * plan.n, limit=Limit(255, 255))
    dec.offset = decoder.OFFSET_MAX
    assert not dec._within(np.array([0]), plan.n - 1)[0]
    dec.offset = dec.limit(plan.n - 1) >> 8
    assert dec._within(np.array([0]), plan.n - 1)[0]
    assert not dec._within(np.array([1]), plan.n - 1)[0]


# L = 1 AND CORRECT PATHS
@pytest.mark.parametrize("seed", [0, 1])
def test_list1_ignores_word3_at_n1024(seed):
    plan, llrs, _ = _sent(300 + seed, 16, 140, -9.0, 4.0, n_max_log2=10)
    assert plan.n == 1024
    plain = decoder.decode(plan, llrs, 1, RNTIS)
    for rule in (Limit(0, 0), Limit(255, 255)):
        for gate_factor in (1, 255):
            other = decoder.decode(plan, llrs, 1, RNTIS, limit=rule, gate_factor=gate_factor)
            assert other.detected == plain.detected and other.et_index == plain.et_index
            assert np.array_equal(other.decided, plain.decided)


@pytest.mark.parametrize("scale", [0.25, 64.0])
def test_limit_keeps_correct_frames_at_scale_extremes(scale):
    kept = 0
    for seed in range(8):
        plan, llrs, payload = _sent(500 + seed, 4, 40, -1.25, scale)
        free = decoder.decode(plan, llrs, 8, RNTIS[:1])
        if not (free.detected and np.array_equal(free.payload, payload)):
            continue
        kept += 1
        limited = decoder.decode(plan, llrs, 8, RNTIS[:1], limit=RECOMMENDED.limit,
                                 gate_factor=RECOMMENDED.gate_factor)
        assert limited.detected and np.array_equal(limited.payload, payload)
    assert kept >= 2
