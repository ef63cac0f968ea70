from collections import namedtuple
from dataclasses import dataclass, field

import numpy as np

from . import coding
from . import coreset
from . import planner
from .decoder import MAX_PATHS, METRIC_NONE, Limit, decode

STATUS_OK = 0x00
STATUS_LLR_ERROR = 0x01
STATUS_PARITY_ERROR = 0x02
STATUS_TIMEOUT = 0x04

AGG_LEVELS = (1, 2, 4, 8, 16)
CAND_MAX = 64
SIZE_MAX = 4
A_MIN = 12
A_MAX = 140
CRC_BITS = 24

# Validation codes of a decode job that the job itself decides, lowest first. Opcode, region,
# alignment and address checks need the descriptor image and the region registers.
DESCRIPTOR_CHECKS = {"BAD_CAND_COUNT": 0x12, "BAD_SIZE_COUNT": 0x13, "BAD_PAYLOAD_SIZE": 0x14,
                     "BAD_N_MAX": 0x15, "BAD_LIST_SIZE": 0x16, "BAD_RNTI_MASK": 0x17}
TABLE_CHECKS = {"BAD_AGG_LEVEL": 0x1E, "BAD_CCE_RANGE": 0x1F, "BAD_CCE_ALIGN": 0x20,
                "BAD_K_E": 0x21}

# Descriptor word that INFO[7:0] names for a table error: TABLE_ADDR for a bad entry, and
# the payload sizes when K is above E
TABLE_CHECK_WORDS = {"BAD_AGG_LEVEL": 8, "BAD_CCE_RANGE": 8, "BAD_CCE_ALIGN": 8, "BAD_K_E": 4}

Rejection = namedtuple("Rejection", "name code info")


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
    n_max_log2: int = 9
    limit_enable: bool = False
    base_factor: int = 0
    slope_factor: int = 0
    gate_factor: int = 0
    last_of_occasion: bool = False  # a closing job may carry no candidate

    def valid_mask(self):
        if self.rnti_valid is None:
            return (1 << len(self.rnti)) - 1
        return self.rnti_valid

    @property
    def limit(self):
        """Limit of every task of the job, None when LIMIT_ENABLE is clear."""
        if not self.limit_enable:
            return None
        return Limit(self.base_factor, self.slope_factor)

    def descriptor_failures(self, list_max=MAX_PATHS, n_max_log2_max=10):
        """Every descriptor check that fails, as (name, word that INFO names)."""
        out = []
        fewest = 0 if self.last_of_occasion else 1
        if not fewest <= len(self.candidates) <= CAND_MAX:
            out.append(("BAD_CAND_COUNT", 1))
        if not 1 <= len(self.sizes) <= SIZE_MAX:
            out.append(("BAD_SIZE_COUNT", 1))
        if any(not A_MIN <= a <= A_MAX for a in self.sizes[:SIZE_MAX]):
            out.append(("BAD_PAYLOAD_SIZE", 4))
        if self.n_max_log2 not in (9, 10) or self.n_max_log2 > n_max_log2_max:
            out.append(("BAD_N_MAX", 2))
        if self.list_size not in (1, 2, 4, 8) or self.list_size > list_max:
            out.append(("BAD_LIST_SIZE", 2))
        if self.valid_mask() & 0xF == 0:
            out.append(("BAD_RNTI_MASK", 2))
        return out

    def table_failures(self):
        """Every candidate-table check that fails, as (name, candidate index)."""
        out = []
        for index, candidate in enumerate(self.candidates):
            level = candidate.aggregation
            if level not in AGG_LEVELS:
                out.append(("BAD_AGG_LEVEL", index))
            if candidate.start_cce + level > self.region.cce_count:
                out.append(("BAD_CCE_RANGE", index))
            if level and candidate.start_cce % level:
                out.append(("BAD_CCE_ALIGN", index))
            if any(a + CRC_BITS > coreset.LLR_PER_CCE * level for a in self.sizes):
                out.append(("BAD_K_E", index))
        return out

    def check(self, list_max=MAX_PATHS, n_max_log2_max=10):
        """Rejection of the job (name, code, INFO), or None when its tasks run.

        The table is checked only when the descriptor passes. The lowest code is reported,
        and a table error names its descriptor word in INFO[7:0] and the lowest failing
        candidate in INFO[15:8].
        """
        found = dict(self.descriptor_failures(list_max, n_max_log2_max))
        if found:
            name = min(found, key=DESCRIPTOR_CHECKS.get)
            return Rejection(name, DESCRIPTOR_CHECKS[name], found[name])
        failures = self.table_failures()
        if not failures:
            return None
        name = min((name for name, _ in failures), key=TABLE_CHECKS.get)
        index = min(index for failed, index in failures if failed == name)
        return Rejection(name, TABLE_CHECKS[name], TABLE_CHECK_WORDS[name] | index << 8)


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
    scale = coding.llr_scale(recovered, plan.code)
    return decode(plan, recovered, job.list_size, job.rnti, job.valid_mask(), job.limit, scale,
                  gate_factor=job.gate_factor)


def error_record(status, tasks=()):
    """Record of a candidate left without a result: its status, and no path active."""
    return CandidateRecord(status, False, 0, 0, 0, 0, 0, np.zeros(0, dtype=np.int8),
                           [METRIC_NONE] * MAX_PATHS, list(tasks))


def decode_candidate(job, candidate, cce_llrs, errors=None):
    """Record of one candidate, decided by the lowest size index that is detected or fails.

    errors maps a size index to the status its task ended with (LLR_ERROR, PARITY_ERROR
    after the retry, or TIMEOUT when the watchdog withdrew it). Sizes above the deciding
    one are withdrawn, so their errors have no effect.
    """
    errors = errors or {}
    channel = candidate_llrs(job.region, candidate, cce_llrs)
    tasks = []
    for size_index in range(len(job.sizes)):
        if size_index in errors:
            return error_record(errors[size_index], tasks)
        result = decode_task(job, candidate, size_index, channel)
        tasks.append(result)
        if result.detected:
            break
    last = tasks[-1]
    return CandidateRecord(STATUS_OK, last.detected, len(tasks) - 1, last.rnti_index,
                           last.selected_path, last.metric, last.et_index, last.payload,
                           list(last.path_metrics), tasks)


def run_job(job, cce_llrs, errors=None):
    """Candidate records of a decode job, in candidate order.

    cce_llrs maps a CCE number of the job's region to its 108 stream LLRs (8-bit values are
    saturated to 6 bits here, as on ingest). errors maps a candidate index to the errors of
    its tasks, as decode_candidate takes them.
    """
    errors = errors or {}
    return [decode_candidate(job, candidate, cce_llrs, errors.get(index))
            for index, candidate in enumerate(job.candidates)]
