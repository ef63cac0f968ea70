import numpy as np
import pytest

from gsk_model import blind, budget, coding, encoder, planner, stimulus
from gsk_model.blind import Candidate, DecodeJob
from gsk_model.coreset import Region
from gsk_model.decoder import METRIC_NONE


def _strong(bits):
    return np.where(np.asarray(bits) == 0, 100, -100)


def test_blind_job_reports_lowest_detected_size():
    region = Region(cce_count=16, duration=2, interleaved=True, bundle_size=2,
                    interleaver_size=2, shift_index=3)
    rng = np.random.default_rng(9)
    sizes = [30, 40, 52]
    payload = rng.integers(0, 2, 40)
    codeword = coding.dci_encode(payload, 0x77, 432)
    streams = stimulus.candidate_streams(region, 4, 4, _strong(codeword))
    streams = stimulus.candidate_streams(region, 8, 8, rng.integers(-40, 41, 864), streams)
    job = DecodeJob(region, [Candidate(4, 4), Candidate(8, 8)], sizes, [0x10, 0x77])
    hit, miss = blind.run_job(job, streams)
    assert hit.detected and hit.size_index == 1 and hit.rnti_index == 1
    assert list(hit.payload) == list(payload) and len(hit.tasks) == 2
    assert not miss.detected and miss.size_index == 2 and len(miss.tasks) == 3
    assert miss.metric == 0 and miss.selected_path == 0 and not miss.payload.any()
    assert miss.path_metrics == [METRIC_NONE] * 8
    assert miss.et_index == miss.tasks[-1].et_index
    beats = stimulus.region_beats(streams)
    assert [cce for cce, _ in beats] == list(range(4, 16))
    assert all(len(cce_beats) == 7 for _, cce_beats in beats)


def test_record_image():
    payload = np.array([1, 0, 0, 0, 0, 0, 0, 0, 1])
    record = blind.CandidateRecord(0, True, 2, 3, 5, 0x123456, 431, payload,
                                   [7] + [METRIC_NONE] * 7)
    image = record.to_bytes(cycles=0x1ABCD)
    assert int.from_bytes(image[0:4], "little") == (1 << 8) | (2 << 9) | (3 << 12) | (5 << 16)
    assert int.from_bytes(image[4:8], "little") == 0x123456
    assert int.from_bytes(image[8:12], "little") == 431
    assert int.from_bytes(image[12:16], "little") == 0xABCD
    assert image[16] == 1 and image[17] == 1
    assert image[40:43] == bytes([7, 0, 0]) and image[43:46] == b"\xff\xff\xff"


def test_loopback_encode_is_the_dci_chain():
    payload = np.random.default_rng(2).integers(0, 2, 40)
    bits = encoder.encode(encoder.LOOPBACK, payload, 864, rnti=0x55, bit_interleave=False)
    assert list(bits) == list(stimulus.py3gpp_dci_encode(payload, 0x55, 864))
    with pytest.raises(ValueError):
        encoder.encode(encoder.LOOPBACK, payload, 864, bit_interleave=True)


def test_uplink_encode_limits():
    rng = np.random.default_rng(3)
    assert len(encoder.encode(encoder.UPLINK, rng.integers(0, 2, 12), 18 + 3)) == 21
    with pytest.raises(ValueError):
        encoder.encode(encoder.UPLINK, rng.integers(0, 2, 12), 20)
    with pytest.raises(ValueError):
        encoder.encode(encoder.UPLINK, rng.integers(0, 2, 360), 1088)
    assert len(encoder.encode(encoder.UPLINK, rng.integers(0, 2, 359), 8192)) == 8192


def test_codeword_beats():
    bits = np.zeros(100, dtype=np.int64)
    bits[[0, 63, 64, 99]] = 1
    beats = encoder.codeword_beats(bits, tag=0x1234)
    assert len(beats) == 2
    assert beats[0] == ((1 << 63) | 1, 0xFF, False, 0x1234)
    assert beats[1] == ((1 << 35) | 1, 0x1F, True, 0x1234)
    assert encoder.payload_bytes([1, 0, 0, 0, 0, 0, 0, 0, 0, 1]) == bytes([1, 2])


def test_target_code_plan_and_budget():
    plan = planner.dci_plan(40, 432)
    counts = plan.node_counts()
    assert (counts["rate0"], counts["rep"], counts["spc"], counts["rate1"]) == (9, 11, 7, 3)
    assert counts["info"] + counts["crc"] == 26
    crc_info = [k for k, bit in enumerate(plan.info) if bit.is_crc]
    assert crc_info == [20, 34, 41] + list(range(43, 64))
    words = planner.node_words(plan)
    assert words[-1]["last"] == 1 and sum(w["last"] for w in words) == 1
    assert len(planner.info_words(plan)) == 64
    large = budget.plan_budget(plan, "large")
    assert large.fg_steps == 110 and large.fork_passes == 40 and large.crc_passes == 24
    assert large.total("large", 2) <= 900
    assert budget.plan_budget(plan, "small").total("small", 2) <= 1500


@pytest.mark.parametrize("a,al", [(12, 1), (40, 1), (40, 2), (40, 4), (57, 8), (140, 16)])
def test_dci_plans_obey_the_crc_order(a, al):
    plan = planner.dci_plan(a, 108 * al)
    nodes = plan.nodes
    assert sum(node.size for node in nodes) == plan.n
    assert all(node.kind not in ("rate1", "spc") or
               not (plan.leaf_kind[node.leaf:node.leaf + node.size] == planner.CRC).any()
               for node in nodes)
