import numpy as np
import pytest

from gsk_model import blind, budget, coding, decoder, encoder, planner, stimulus
from gsk_model.blind import Candidate, DecodeJob
from gsk_model.coreset import Region
from gsk_model.decoder import METRIC_NONE, Limit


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


@pytest.mark.parametrize("status", [blind.STATUS_LLR_ERROR, blind.STATUS_PARITY_ERROR,
                                    blind.STATUS_TIMEOUT])
def test_error_record_image(status):
    image = blind.error_record(status).to_bytes()
    assert image == bytes([status]) + bytes(39) + b"\xff" * 24


def test_first_size_that_detects_or_fails_decides():
    region = Region(cce_count=16)
    payload = np.random.default_rng(4).integers(0, 2, 40)
    streams = stimulus.candidate_streams(region, 4, 4, _strong(coding.dci_encode(payload, 0x77,
                                                                              432)))
    job = DecodeJob(region, [Candidate(4, 4)], [30, 40, 52], [0x77])
    clean = blind.run_job(job, streams)[0]
    assert clean.detected and clean.size_index == 1

    # an error below the detection decides, one above it is withdrawn
    llr_error = blind.STATUS_LLR_ERROR
    for errors, status in [({0: llr_error}, llr_error), ({1: llr_error}, llr_error),
                           ({2: llr_error}, 0), ({0: blind.STATUS_TIMEOUT, 1: llr_error},
                                                 blind.STATUS_TIMEOUT)]:
        record = blind.run_job(job, streams, {0: errors})[0]
        if status:
            assert record.to_bytes() == blind.error_record(status).to_bytes()
            assert len(record.tasks) == min(errors)
        else:
            assert record.to_bytes() == clean.to_bytes()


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


# EARLY-TERMINATION LIMIT
@pytest.mark.parametrize("enable", [False, True])
def test_one_limit_for_every_level(enable):
    job = DecodeJob(Region(cce_count=16), [Candidate(0, 1)], [40], [1], limit_enable=enable,
                    base_factor=20, slope_factor=51)
    assert job.limit == (Limit(20, 51) if enable else None)


def _mixed_streams(region, rng):
    """A strong AL4 codeword at CCE 0 and a strong AL8 codeword at CCE 8."""
    payloads = {4: rng.integers(0, 2, 40), 8: rng.integers(0, 2, 40)}
    streams = stimulus.candidate_streams(region, 0, 4, _strong(coding.dci_encode(payloads[4],
                                                                              0x77, 432)))
    streams = stimulus.candidate_streams(region, 8, 8, _strong(coding.dci_encode(payloads[8],
                                                                              0x77, 864)),
                                         streams)
    return payloads, streams


@pytest.mark.parametrize("base_factor,detected", [(0, (True, True)), (20, (True, True))])
def test_mixed_job_decodes_each_level_with_the_job_limit(base_factor, detected):
    region = Region(cce_count=16)
    payloads, streams = _mixed_streams(region, np.random.default_rng(12))
    candidates = [Candidate(0, 4), Candidate(8, 8)]
    job = DecodeJob(region, candidates, [40], [0x77], limit_enable=True,
                    base_factor=base_factor, slope_factor=51)
    assert job.check() is None
    records = blind.run_job(job, streams)
    assert tuple(record.detected for record in records) == detected
    for candidate, record in zip(candidates, records):
        plan = planner.dci_plan(40, candidate.e)
        llrs = coding.rate_recover(blind.candidate_llrs(region, candidate, streams), plan.code)
        alone = decoder.decode(plan, llrs, 8, [0x77], limit=Limit(base_factor, 51),
                               scale=coding.llr_scale(llrs, plan.code))
        assert record.tasks[0].et_index == alone.et_index
        assert record.tasks[0].path_metrics == alone.path_metrics
        assert list(record.payload) == list(payloads[candidate.aggregation])


def test_job_limit_kills_at_the_first_node():
    # one LLR inverted in every CCE charges the first rate-0 node, and a zero limit stops there
    region = Region(cce_count=16)
    payloads, streams = _mixed_streams(region, np.random.default_rng(12))
    for cce in streams:
        streams[cce] = np.array(streams[cce])
        streams[cce][::9] *= -1
    candidates = [Candidate(0, 4), Candidate(8, 8)]
    job = DecodeJob(region, candidates, [40], [0x77], limit_enable=True)
    records = blind.run_job(job, streams)
    for candidate, record in zip(candidates, records):
        plan = planner.dci_plan(40, candidate.e)
        assert not record.detected and record.et_index == plan.nodes[0].last_leaf


# VALIDATION
def _job(**fields):
    base = dict(region=Region(cce_count=16), candidates=[Candidate(0, 4), Candidate(8, 8)],
                sizes=[40], rnti=[0x77], limit_enable=True, base_factor=20, slope_factor=51)
    base.update(fields)
    return DecodeJob(**base)


@pytest.mark.parametrize("enable,base_factor,slope_factor,gate_factor", [
    (False, 0, 0, 0), (True, 0, 0, 255), (True, 255, 255, 0), (False, 255, 0, 128),
    (True, 0, 255, 1),
])
def test_limit_fields_never_rejected(enable, base_factor, slope_factor, gate_factor):
    job = _job(limit_enable=enable, base_factor=base_factor, slope_factor=slope_factor,
               gate_factor=gate_factor)
    assert job.check() is None


def test_table_checked_after_descriptor():
    # a bad table is never read when the descriptor fails
    table = [Candidate(0, 4), Candidate(2, 3)]
    assert _job(candidates=table).check() == ("BAD_AGG_LEVEL", 0x1E, 0x0108)
    assert _job(candidates=table, list_size=3).check() == ("BAD_LIST_SIZE", 0x16, 2)

    # lower descriptor codes win
    assert _job(list_size=3, rnti_valid=0).check() == ("BAD_LIST_SIZE", 0x16, 2)
    assert _job(rnti_valid=0, candidates=table).check() == ("BAD_RNTI_MASK", 0x17, 2)


@pytest.mark.parametrize("fields,expected", [
    (dict(sizes=[]), ("BAD_SIZE_COUNT", 0x13, 1)),
    (dict(sizes=[40, 141]), ("BAD_PAYLOAD_SIZE", 0x14, 4)),
    (dict(n_max_log2=8), ("BAD_N_MAX", 0x15, 2)),
    (dict(candidates=[]), ("BAD_CAND_COUNT", 0x12, 1)),
    (dict(candidates=[Candidate(0, 1)] * 65), ("BAD_CAND_COUNT", 0x12, 1)),
    (dict(candidates=[Candidate(0, 4), Candidate(16, 1)]), ("BAD_CCE_RANGE", 0x1F, 0x0108)),
    (dict(candidates=[Candidate(0, 1), Candidate(4, 4), Candidate(2, 4)]),
     ("BAD_CCE_ALIGN", 0x20, 0x0208)),
    (dict(candidates=[Candidate(1, 1), Candidate(0, 1)], sizes=[100]),
     ("BAD_K_E", 0x21, 0x0004)),
    (dict(candidates=[Candidate(0, 4), Candidate(4, 1)], sizes=[40, 100]),
     ("BAD_K_E", 0x21, 0x0104)),
])
def test_other_checks(fields, expected):
    assert _job(**fields).check() == expected


def test_build_limits():
    assert _job(list_size=8).check(list_max=4) == ("BAD_LIST_SIZE", 0x16, 2)
    assert _job(n_max_log2=10).check(n_max_log2_max=9) == ("BAD_N_MAX", 0x15, 2)
    assert _job(list_size=4, n_max_log2=10).check(list_max=4) is None


def test_closing_job_may_carry_no_candidate():
    assert _job(candidates=[], last_of_occasion=True).check() is None
    assert _job(candidates=[]).check() == ("BAD_CAND_COUNT", 0x12, 1)
    assert blind.run_job(_job(candidates=[], last_of_occasion=True), {}) == []
