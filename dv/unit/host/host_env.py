import os
import random
import re
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from gsk_model import coding  # noqa: E402

HEADER = REPO / "sw" / "include" / "gsk_regs.h"


def read_header(path=HEADER):
    values = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*#define\s+(GSK_\w+)\s+(0x[0-9a-fA-F]+)u\s*$", line)
        if match:
            values[match.group(1)] = int(match.group(2), 16)
    return values


H = read_header()
SMALL = os.environ.get("GSK_SMALL", "0") == "1"
BUILD = {
    "L": 4 if SMALL else 8,
    "cores": 1 if SMALL else 2,
    "pe": 16 if SMALL else 64,
    "n_max_log2": 9 if SMALL else 10,
    "buffer_words": 512 if SMALL else 2048,
}
BUILD["slots"] = BUILD["buffer_words"] // 8

MEM_SIZE = 1 << 20
DESC_BASE = [0x1000, 0x2000]
CPL_BASE = [0x3000, 0x4000]
TABLE_BASE = 0x10000
RESULT_BASE = 0x40000
PAYLOAD_BASE = 0x30000
RING_LOG2 = 4


def ring_reg(ring, offset):
    return H["GSK_RING0_BLOCK"] + H["GSK_RING_STRIDE"] * ring + offset


def region_reg(region, offset):
    return H["GSK_REGION0_BLOCK"] + H["GSK_REGION_STRIDE"] * region + offset


def rings_reg(region):
    return H["GSK_REGION_RINGS0"] + H["GSK_REGION_RINGS_STRIDE"] * region


def field(value, mask):
    shift = (mask & -mask).bit_length() - 1
    return (value << shift) & mask


def get(value, mask):
    shift = (mask & -mask).bit_length() - 1
    return (value & mask) >> shift


# DESCRIPTORS

def decode_descriptor(tag=0, region=0, occasion=0, last=0, cands=((0, 1),), sizes=(40,),
                      n_max=9, list_size=None, rnti_valid=0x1, rntis=(0x1234, 0, 0, 0),
                      table_addr=TABLE_BASE, result_addr=RESULT_BASE, opcode=None,
                      cand_count=None, size_count=None, limit_enable=0, base_factor=0,
                      slope_factor=0, gate_factor=0, word3_spare=0, reserved_words=None):
    words = [0] * 16
    list_size = BUILD["L"] if list_size is None else list_size
    words[0] = field(H["GSK_OPCODE_DECODE"] if opcode is None else opcode, H["GSK_DESC_OPCODE_MASK"])
    words[0] |= H["GSK_DESC_LAST_OF_OCCASION_MASK"] if last else 0
    words[0] |= field(tag, H["GSK_DESC_JOB_TAG_MASK"])
    words[1] = (field(occasion, H["GSK_DEC_OCCASION_MASK"]) | field(region, H["GSK_DEC_REGION_MASK"])
                | field(len(cands) if cand_count is None else cand_count, H["GSK_DEC_CAND_COUNT_MASK"])
                | field(len(sizes) if size_count is None else size_count, H["GSK_DEC_SIZE_COUNT_MASK"]))
    words[2] = (field(n_max, H["GSK_DEC_N_MAX_MASK"]) | field(list_size, H["GSK_DEC_LIST_SIZE_MASK"])
                | field(rnti_valid, H["GSK_DEC_RNTI_VALID_MASK"]))
    words[3] = (field(base_factor, H["GSK_DEC_BASE_FACTOR_MASK"])
                | field(slope_factor, H["GSK_DEC_SLOPE_FACTOR_MASK"])
                | (H["GSK_DEC_LIMIT_ENABLE_MASK"] if limit_enable else 0)
                | field(gate_factor, H["GSK_DEC_GATE_FACTOR_MASK"]))
    # bits of word 3 outside its fields, and the reserved words, which the block ignores
    words[3] |= word3_spare & ~(H["GSK_DEC_BASE_FACTOR_MASK"] | H["GSK_DEC_SLOPE_FACTOR_MASK"]
                                | H["GSK_DEC_LIMIT_ENABLE_MASK"] | H["GSK_DEC_GATE_FACTOR_MASK"])
    for index, value in (reserved_words or {}).items():
        words[index] = value
    for index, a in enumerate(list(sizes)[:4]):
        words[4] |= (a & 0xFF) << (8 * index)
    words[5] = rntis[0] | (rntis[1] << 16)
    words[6] = rntis[2] | (rntis[3] << 16)
    words[8], words[9] = table_addr & 0xFFFFFFFF, table_addr >> 32
    words[10], words[11] = result_addr & 0xFFFFFFFF, result_addr >> 32
    return b"".join(w.to_bytes(4, "little") for w in words)


def encode_descriptor(tag=0, a=40, e=200, loopback=0, bit_interleave=1, rnti=0,
                      payload_addr=PAYLOAD_BASE, opcode=None, extra_words=None):
    words = [0] * 16
    words[0] = field(H["GSK_OPCODE_ENCODE"] if opcode is None else opcode, H["GSK_DESC_OPCODE_MASK"])
    words[0] |= field(tag, H["GSK_DESC_JOB_TAG_MASK"])
    words[1] = field(a, H["GSK_ENC_A_MASK"]) | field(e, H["GSK_ENC_E_MASK"])
    words[2] = (H["GSK_ENC_MODE_MASK"] if loopback else 0) | (
        H["GSK_ENC_BIT_INTERLEAVE_MASK"] if bit_interleave else 0)
    words[3] = rnti & 0xFFFF
    words[8], words[9] = payload_addr & 0xFFFFFFFF, payload_addr >> 32
    for index, value in (extra_words or {}).items():
        words[index] |= value
    return b"".join(w.to_bytes(4, "little") for w in words)


def limit_mismatches(job, fields):
    """Word 3 fields of a decode job that differ from its descriptor's."""
    want = dict(limit_enable=int(bool(fields.get("limit_enable", 0))),
                base_factor=fields.get("base_factor", 0),
                slope_factor=fields.get("slope_factor", 0),
                gate_factor=fields.get("gate_factor", 0))
    return {name: (job[name], value) for name, value in want.items() if job[name] != value}


def candidate_table(cands):
    out = b""
    for start, level in cands:
        out += (field(start, H["GSK_CAND_START_CCE_MASK"])
                | field(level, H["GSK_CAND_AGG_LEVEL_MASK"])).to_bytes(4, "little")
    return out


def candidate_record_bytes(status, detected, size_index, payload, rnti_index, metric,
                           path_metrics, selected, cycles, et_index, list_build):
    """Expected 64-byte candidate record, built from the record layout."""
    word0 = (field(status, H["GSK_CREC_STATUS_MASK"])
             | (H["GSK_CREC_DETECTED_MASK"] if detected else 0)
             | field(size_index, H["GSK_CREC_SIZE_INDEX_MASK"]))
    if detected:
        word0 |= field(rnti_index, H["GSK_CREC_RNTI_INDEX_MASK"])
        word0 |= field(selected, H["GSK_CREC_SELECTED_PATH_MASK"])
    record = bytearray(64)
    record[0:4] = word0.to_bytes(4, "little")
    record[4:8] = ((metric if detected else 0) & H["GSK_CREC_METRIC_MASK"]).to_bytes(4, "little")
    record[8:12] = (et_index & H["GSK_CREC_ET_INDEX_MASK"]).to_bytes(4, "little")
    record[12:16] = (cycles & 0xFFFF).to_bytes(4, "little")
    if detected:
        start = H["GSK_CREC_PAYLOAD_BYTE"]
        record[start:start + H["GSK_CREC_PAYLOAD_BYTES"]] = payload.to_bytes(
            H["GSK_CREC_PAYLOAD_BYTES"], "little")
    for path in range(8):
        value = path_metrics[path] if path < list_build else H["GSK_METRIC_NONE"]
        offset = H["GSK_CREC_PATH_METRIC_BYTE"] + 3 * path
        record[offset:offset + 3] = value.to_bytes(3, "little")
    return bytes(record)


class JobRecord:
    def __init__(self, data):
        words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(16)]
        self.words = words
        self.seq = get(words[0], H["GSK_JOB_SEQ_MASK"])
        self.tag = get(words[0], H["GSK_JOB_TAG_MASK"])
        self.status = get(words[1], H["GSK_JOB_STATUS_MASK"])
        self.opcode = get(words[1], H["GSK_JOB_OPCODE_MASK"])
        self.failed = get(words[1], H["GSK_JOB_FAILED_WRITES_MASK"])
        self.written = get(words[2], H["GSK_JOB_CAND_RECORDS_MASK"])
        self.detected = get(words[2], H["GSK_JOB_DETECTED_MASK"])
        self.cand_errors = get(words[2], H["GSK_JOB_CAND_ERRORS_MASK"])
        self.info = words[3]

    def __repr__(self):
        return (f"JobRecord(seq={self.seq}, tag={self.tag:#x}, status={self.status:#x}, "
                f"op={self.opcode}, failed={self.failed}, written={self.written}, "
                f"detected={self.detected}, errors={self.cand_errors}, info={self.info:#x})")


# SCHEDULER STAND-IN

class Scheduler:
    """Takes jobs from the host and answers with candidate records and a job completion."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.accept = True
        self.ring_accept = [True, True]  # decode-job slots free, per ring
        self.enc_accept = True
        self.auto_reply = True
        self.jobs = []
        self.enc_jobs = []
        self.replies = deque()
        self.held = []
        self.random = random.Random(seed)
        self.expected_records = {}
        self.ready_prob = 1.0
        self.cycle = 0
        for name in ("dec_ready_i", "enc_ready_i", "cand_valid_i", "done_valid_i"):
            getattr(dut, name).value = 0

    def start(self):
        cocotb.start_soon(self._take())
        cocotb.start_soon(self._reply())

    def _read_dec(self, ring):
        d = self.dut

        def field(name, width):
            return (int(getattr(d, name).value) >> (width * ring)) & ((1 << width) - 1)

        cands_word = field("dec_cands_o", 704)
        count = field("dec_num_cands_o", 7)
        cands = []
        for index in range(count):
            entry = (cands_word >> (11 * index)) & 0x7FF
            cands.append(((entry >> 3) & 0xFF, 1 << (entry & 0x7)))
        sizes_word = field("dec_sizes_o", 32)
        rnti_word = field("dec_rnti_o", 64)
        return {
            "ring": field("dec_ring_o", 1), "seq": field("dec_seq_o", 16),
            "tag": field("dec_tag_o", 16), "region": field("dec_region_o", 2),
            "occasion": field("dec_occasion_o", 8), "last": field("dec_last_o", 1),
            "cands": cands, "num_sizes": field("dec_num_sizes_o", 3),
            "sizes": [(sizes_word >> (8 * i)) & 0xFF for i in range(4)],
            "n_max_ten": field("dec_nmax_ten_o", 1),
            "rnti_valid": field("dec_rnti_valid_o", 4),
            "rntis": [(rnti_word >> (16 * i)) & 0xFFFF for i in range(4)],
            "list_log2": field("dec_list_log2_o", 2),
            "limit_enable": field("dec_limit_enable_o", 1),
            "base_factor": field("dec_base_factor_o", 8),
            "slope_factor": field("dec_slope_factor_o", 8),
            "gate_factor": field("dec_gate_factor_o", 8),
            "result_addr": field("dec_result_addr_o", 40),
        }

    def _read_enc(self):
        d = self.dut
        return {
            "ring": int(d.enc_ring_o.value), "seq": int(d.enc_seq_o.value),
            "tag": int(d.enc_tag_o.value), "loopback": int(d.enc_loopback_o.value),
            "bit_interleave": int(d.enc_bit_interleave_o.value), "a": int(d.enc_a_o.value),
            "k": int(d.enc_k_o.value), "n_pc": int(d.enc_n_pc_o.value),
            "e": int(d.enc_e_o.value), "n_log2": int(d.enc_n_log2_o.value),
            "mode": int(d.enc_mode_o.value), "rnti": int(d.enc_rnti_o.value),
            "payload_addr": int(d.enc_payload_addr_o.value),
        }

    async def _take(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if not int(d.rst_ni.value):
                d.dec_ready_i.value = 0
                d.enc_ready_i.value = 0
                continue
            take = self.accept and self.random.random() < self.ready_prob
            valid = int(d.dec_valid_o.value)
            ready = 0
            for ring in range(2):
                if take and self.ring_accept[ring]:
                    ready |= 1 << ring
            d.dec_ready_i.value = ready
            for ring in range(2):
                if valid & ready & (1 << ring):
                    job = self._read_dec(ring)
                    self.jobs.append(job)
                    self._plan_replies(job)
            enc_valid = int(d.enc_valid_o.value)
            d.enc_ready_i.value = 1 if take and self.enc_accept else 0
            take = take and self.enc_accept
            if take and enc_valid:
                job = self._read_enc()
                self.enc_jobs.append(job)
                if self.auto_reply:
                    self.replies.append(("done", job["ring"], job["seq"], 0, self.cycle))
                else:
                    self.held.append(job)

    def _plan_replies(self, job):
        if not self.auto_reply:
            self.held.append(job)
            return
        self.reply_job(job)

    def reply_job(self, job, status=0, cand_status=None):
        expected = []
        for index in range(len(job["cands"])):
            detected = self.random.random() < 0.5
            rec = {
                "status": 0 if cand_status is None else cand_status,
                "detected": int(detected),
                "size_index": self.random.randrange(4),
                "payload": self.random.getrandbits(140),
                "rnti_index": self.random.randrange(4),
                "metric": self.random.getrandbits(24),
                "path_metrics": [self.random.getrandbits(24) for _ in range(8)],
                "selected": self.random.randrange(8),
                "cycles": self.random.getrandbits(16),
                "et_index": self.random.randrange(1025),
            }
            self.replies.append(("cand", job["ring"], job["seq"], index, rec, self.cycle))
            expected.append(rec)
        self.expected_records[(job["ring"], job["seq"])] = (job, expected)
        self.replies.append(("done", job["ring"], job["seq"], status, self.cycle))

    async def _reply(self):
        d = self.dut
        current = None
        while True:
            await FallingEdge(d.clk_i)
            if not int(d.rst_ni.value):
                current = None
                d.cand_valid_i.value = 0
                d.done_valid_i.value = 0
                continue
            # a reply planned at this edge waits for the job handshake on the coming edge
            if current is None and self.replies and self.replies[0][-1] < self.cycle:
                current = self.replies.popleft()[:-1]
                d.cand_valid_i.value = 0
                d.done_valid_i.value = 0
                if current[0] == "cand":
                    _, ring, seq, index, rec = current
                    d.cand_ring_i.value = ring
                    d.cand_seq_i.value = seq
                    d.cand_index_i.value = index
                    d.cand_status_i.value = rec["status"]
                    d.cand_detected_i.value = rec["detected"]
                    d.cand_size_index_i.value = rec["size_index"]
                    d.cand_payload_i.value = rec["payload"]
                    d.cand_rnti_index_i.value = rec["rnti_index"]
                    d.cand_metric_i.value = rec["metric"]
                    value = 0
                    for path, metric in enumerate(rec["path_metrics"]):
                        value |= metric << (24 * path)
                    d.cand_path_metrics_i.value = value
                    d.cand_selected_i.value = rec["selected"]
                    d.cand_cycles_i.value = rec["cycles"]
                    d.cand_et_index_i.value = rec["et_index"]
                    d.cand_valid_i.value = 1
                else:
                    _, ring, seq, status = current
                    d.done_ring_i.value = ring
                    d.done_seq_i.value = seq
                    d.done_status_i.value = status
                    d.done_valid_i.value = 1
            if current is None:
                d.cand_valid_i.value = 0
                d.done_valid_i.value = 0
                continue
            ready = int(d.cand_ready_o.value) if current[0] == "cand" else int(d.done_ready_o.value)
            if ready:
                current = None


# ENVIRONMENT

class HostEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.clock = Clock(dut.clk_i, 2, unit="ns")
        cocotb.start_soon(self.clock.start())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, size=MEM_SIZE)
        self.sched = Scheduler(dut, seed)
        self.prod = [0, 0]
        self.cons = [0, 0]
        for name in ("inject_wr_error_i", "inject_rd_error_i", "inject_rd_one_i",
                     "buffer_init_busy_i",
                     "ecc_corrected_i", "ecc_uncorrectable_i", "malformed_cce_i", "stale_cce_i",
                     "scrub_pass_i", "hold_rd_i",
                     "log_valid_i", "occasion0_i"):
            getattr(dut, name).value = 0
        dut.inject_wr_addr_i.value = 0
        dut.inject_rd_addr_i.value = 0
        dut.inject_rd_beat_i.value = 0
        dut.log_code_i.value = 0
        dut.log_info_i.value = 0

    async def reset(self, cycles=5):
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await ClockCycles(self.dut.clk_i, 2)

    async def start(self):
        self.sched.start()
        await self.reset()

    async def read(self, addr):
        return await self.axil.read_dword(addr)

    async def write(self, addr, value):
        await self.axil.write_dword(addr, value)

    async def setup_region(self, region=0, base=0, count=16, duration=1, interleaved=0,
                           bundle=2, interleaver=0, shift=0, rings=0b11):
        await self.write(region_reg(region, H["GSK_REGION_SLOTS"]),
                         field(base, H["GSK_REGION_SLOTS_BASE_SLOT_MASK"])
                         | field(count, H["GSK_REGION_SLOTS_CCE_COUNT_MASK"]))
        await self.write(region_reg(region, H["GSK_REGION_MAP"]),
                         field(duration, H["GSK_REGION_MAP_DURATION_MASK"])
                         | (H["GSK_REGION_MAP_INTERLEAVED_MASK"] if interleaved else 0)
                         | field(bundle, H["GSK_REGION_MAP_BUNDLE_SIZE_MASK"])
                         | field(interleaver, H["GSK_REGION_MAP_INTERLEAVER_SIZE_MASK"])
                         | field(shift, H["GSK_REGION_MAP_SHIFT_INDEX_MASK"]))
        await self.write(rings_reg(region), field(rings, H["GSK_REGION_RINGS_RING_MASK_MASK"]))

    async def setup_ring(self, ring, log2=RING_LOG2, enable=True):
        await self.write(ring_reg(ring, H["GSK_RING_DESC_BASE_LO"]), DESC_BASE[ring])
        await self.write(ring_reg(ring, H["GSK_RING_DESC_BASE_HI"]), 0)
        await self.write(ring_reg(ring, H["GSK_RING_DESC_SIZE"]), log2)
        await self.write(ring_reg(ring, H["GSK_RING_CPL_BASE_LO"]), CPL_BASE[ring])
        await self.write(ring_reg(ring, H["GSK_RING_CPL_BASE_HI"]), 0)
        await self.write(ring_reg(ring, H["GSK_RING_CPL_SIZE"]), log2)
        self.ring_size = 1 << log2
        if enable:
            await self.write(ring_reg(ring, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])

    def put(self, ring, descriptor):
        """Place a descriptor at the producer index, without ringing the doorbell."""
        slot = self.prod[ring] % self.ring_size
        self.ram.write(DESC_BASE[ring] + 64 * slot, descriptor)
        self.prod[ring] = (self.prod[ring] + 1) % self.ring_size

    async def doorbell(self, ring):
        await self.write(ring_reg(ring, H["GSK_RING_DESC_PROD"]), self.prod[ring])

    async def post(self, ring, descriptors):
        for descriptor in descriptors:
            self.put(ring, descriptor)
        await self.doorbell(ring)

    async def wait_records(self, ring, count, timeout=20000):
        """Wait for count new job records, consume them and return them in ring order."""
        records = []
        cycles = 0
        while len(records) < count:
            prod = await self.read(ring_reg(ring, H["GSK_RING_CPL_PROD"]))
            while self.cons[ring] != prod and len(records) < count:
                slot = self.cons[ring] % self.ring_size
                records.append(JobRecord(self.ram.read(CPL_BASE[ring] + 64 * slot, 64)))
                self.cons[ring] = (self.cons[ring] + 1) % self.ring_size
                await self.write(ring_reg(ring, H["GSK_RING_CPL_CONS"]), self.cons[ring])
            if len(records) < count:
                await ClockCycles(self.dut.clk_i, 20)
                cycles += 20
                assert cycles < timeout, (
                    f"ring {ring}: {len(records)} of {count} job records after {cycles} cycles")
        return records

    def check_candidate_records(self, ring, seq):
        job, expected = self.sched.expected_records[(ring, seq)]
        for index, rec in enumerate(expected):
            seen = self.ram.read(job["result_addr"] + 64 * index, 64)
            want = candidate_record_bytes(
                rec["status"], rec["detected"], rec["size_index"], rec["payload"],
                rec["rnti_index"], rec["metric"], rec["path_metrics"], rec["selected"],
                rec["cycles"], rec["et_index"], BUILD["L"])
            assert seen == want, (
                f"ring {ring} seq {seq} candidate {index}:\n seen {seen.hex()}\n want {want.hex()}")
        return expected


def n_log2_encode(a, e, loopback):
    """Expected N of an encode job from the model's code-length rule."""
    if loopback:
        k = a + 24
        n_max = 9
    else:
        k = a + (6 if a <= 19 else 11)
        n_max = 10
    return k, coding.select_n_log2(k, e, n_max)
