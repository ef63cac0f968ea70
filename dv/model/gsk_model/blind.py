from dataclasses import dataclass, field

import numpy as np

from . import coding
from . import coreset
from . import planner
from .decoder import MAX_PATHS, THRESHOLD_OFF, decode

STATUS_OK = 0x00


@dataclass(frozen=True)
class Candidate:
    start_cce: int
    aggregation: int  # 1, 2, 4, 8 or 16

    @property
    def e(self):
        return coreset.LLR_PER_CCE * self.aggregation


@dataclass
class DecodeJob:
    region: coreset.Region
    candidates: list
    sizes: list  # payload bits A, up to four
    rnti: list  # up to four 16-bit RNTIs (entries beyond the list read as 0)
    rnti_valid: int = None  # 4-bit mask, all given entries by default
    list_size: int = 8
    threshold: int = THRESHOLD_OFF
    n_max_log2: int = 9
    crc_gate: int = 0
    threshold_ramp: int = 0  # sixteenths of a metric unit per leaf

    def valid_mask(self):
        if self.rnti_valid is None:
            return (1 << len(self.rnti)) - 1
        return self.rnti_valid


@dataclass
class CandidateRecord:
    """Candidate record fields as the interface specification lays them out."""

    status: int
    detected: bool
    size_index: int
    rnti_index: int
    selected_path: int
    metric: int
    et_index: int
    payload: np.ndarray
    path_metrics: list
    tasks: list = field(default_factory=list, repr=False)  # DecodeResult of each task run

    @property
    def payload_int(self):
        return sum(int(b) << i for i, b in enumerate(self.payload))

    def to_bytes(self, cycles=0):
        """The 64-byte record with the given CYCLES value."""
        out = bytearray(64)
        word0 = (self.status & 0xFF) | (int(self.detected) << 8) | (self.size_index << 9)
        word0 |= (self.rnti_index << 12) | (self.selected_path << 16)
        out[0:4] = word0.to_bytes(4, "little")
        out[4:8] = (self.metric & 0xFFFFFF).to_bytes(4, "little")
        out[8:12] = (self.et_index & 0x7FF).to_bytes(4, "little")
        out[12:16] = (cycles & 0xFFFF).to_bytes(4, "little")
        for i, bit in enumerate(self.payload):
            if bit:
                out[16 + i // 8] |= 1 << (i % 8)
        for p in range(MAX_PATHS):
            out[40 + 3 * p:43 + 3 * p] = (self.path_metrics[p] & 0xFFFFFF).to_bytes(3, "little")
        return bytes(out)


def candidate_llrs(region, candidate, cce_llrs):
    """The candidate's E channel LLRs (6-bit) from the per-CCE streams."""
    gathered = coreset.gather(region, candidate.start_cce, candidate.aggregation, cce_llrs)
    return np.clip(gathered, -coding.CHAN_MAX, coding.CHAN_MAX)


def decode_task(job, candidate, size_index, channel_llrs):
    """One task: rate recovery and CA-SCL decoding of a candidate for one payload size."""
    plan = planner.dci_plan(job.sizes[size_index], candidate.e, job.n_max_log2)
    recovered = coding.rate_recover(channel_llrs, plan.code)
    return decode(plan, recovered, job.list_size, job.rnti, job.valid_mask(), job.threshold,
                  crc_gate=job.crc_gate, threshold_ramp=job.threshold_ramp)


def decode_candidate(job, candidate, cce_llrs):
    """Record of one candidate: the lowest detected size index, later sizes withdrawn."""
    channel = candidate_llrs(job.region, candidate, cce_llrs)
    tasks = []
    for size_index in range(len(job.sizes)):
        result = decode_task(job, candidate, size_index, channel)
        tasks.append(result)
        if result.detected:
            break
    last = tasks[-1]
    return CandidateRecord(STATUS_OK, last.detected, len(tasks) - 1, last.rnti_index,
                           last.selected_path, last.metric, last.et_index, last.payload,
                           list(last.path_metrics), tasks)


def run_job(job, cce_llrs):
    """Candidate records of a decode job, in candidate order.

    cce_llrs maps a CCE number of the job's region to its 108 stream LLRs (8-bit values are
    saturated to 6 bits here, as on ingest).
    """
    return [decode_candidate(job, candidate, cce_llrs) for candidate in job.candidates]
