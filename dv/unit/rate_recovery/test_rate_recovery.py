import os
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
from gsk_model import coding, coreset  # noqa: E402
from gsk_tb import runner  # noqa: E402

MODE_CODE = {coding.REPEAT: 0, coding.PUNCTURE: 1, coding.SHORTEN: 2}
SIZE_CODE = {2: 0, 3: 1, 6: 2}
READ_LATENCY = 3
BUILDS = {"large": dict(n_max_log2=10, cores=2, row_llrs=128, cce_slots=256),
          "small": dict(n_max_log2=9, cores=1, row_llrs=32, cce_slots=64)}


class CandidateBuffer:
    """Behavioural candidate buffer: in-order responses after a fixed latency, random stalls."""

    def __init__(self, dut, words, bad_words, rng):
        self.dut = dut
        self.words = words
        self.bad_words = bad_words
        self.rng = rng
        self.in_flight = []
        self.reads = []

    async def run(self):
        dut = self.dut
        while True:
            ready = int(self.rng.random() < 0.8)
            dut.buf_req_ready_i.value = ready
            due = [item for item in self.in_flight if item[0] == 0]
            if due:
                _, address = due[0]
                self.in_flight.remove(due[0])
                data = 0
                for element, value in enumerate(self.words.get(address, [0] * 16)):
                    data |= (value & 0x3F) << (6 * element)
                dut.buf_rsp_valid_i.value = 1
                dut.buf_rsp_data_i.value = data
                dut.buf_rsp_uncorrectable_i.value = int(address in self.bad_words)
            else:
                dut.buf_rsp_valid_i.value = 0
                dut.buf_rsp_uncorrectable_i.value = 0
            await ReadOnly()
            accepted = ready and int(dut.buf_req_valid_o.value)
            address = int(dut.buf_req_addr_o.value) if accepted else None
            await RisingEdge(dut.clk_i)
            self.in_flight = [(max(delay - 1, 0), word) for delay, word in self.in_flight]
            if accepted:
                self.reads.append(address)
                self.in_flight.append((READ_LATENCY - 1, address))


def random_region(rng, cce_slots, need_cces):
    """A legal CORESET with at least need_cces CCEs that fits the buffer."""
    while True:
        duration = rng.choice([1, 2, 3])
        interleaved = rng.random() < 0.6
        bundle = rng.choice([3, 6] if duration == 3 else [2, 6]) if interleaved else 6
        rows = rng.choice([2, 3, 6])
        count = rng.randint(need_cces, min(cce_slots, max(need_cces, 48)))
        if interleaved and (count * 6 // bundle) % rows:
            continue
        return coreset.Region(cce_count=count, duration=duration, interleaved=interleaved,
                              bundle_size=bundle, interleaver_size=rows,
                              shift_index=rng.randint(0, 274) if interleaved else 0,
                              base_slot=rng.randint(0, cce_slots - count))


def buffer_order(region, start_cce, al):
    """Candidate-buffer (word, element) of each LLR in channel order."""
    cces, offsets = coreset.candidate_gather(region, start_cce, al)
    return [((region.base_slot + int(cce)) * 8 + int(offset) // 16, int(offset) % 16)
            for cce, offset in zip(cces, offsets)]


def expected_slot(llrs, n, e, mode):
    """Recovered LLRs d_0..d_{N-1} from the model."""
    return coding.rate_recover(np.array(llrs), SimpleNamespace(n=n, e=e, mode=mode))


async def run_case(dut, case, build, rng):
    region, start_cce, al, n, mode, core, bad = (case[key] for key in
                                                 ("region", "start_cce", "al", "n", "mode",
                                                  "core", "bad"))
    e = 108 * al
    order = buffer_order(region, start_cce, al)
    words = {}
    extreme = case.get("extreme", False)
    for slot in range(region.base_slot, region.base_slot + region.cce_count):
        for beat in range(8):
            words[slot * 8 + beat] = [rng.choice([-31, 31]) if extreme else rng.randint(-31, 31)
                                      for _ in range(16)]
    llrs = [words[word][element] for word, element in order]
    bad_words = set()
    if bad is not None:
        bad_words.add(order[int(bad * (e - 1))][0])
    memory = CandidateBuffer(dut, words, bad_words, rng)
    task = cocotb.start_soon(memory.run())

    dut.req_base_slot_i.value = region.base_slot
    dut.req_cce_count_i.value = region.cce_count
    dut.req_duration_i.value = region.duration
    dut.req_interleaved_i.value = int(region.interleaved)
    dut.req_bundle_size_i.value = SIZE_CODE[region.bundle_size]
    dut.req_interleaver_size_i.value = SIZE_CODE[region.interleaver_size]
    dut.req_shift_index_i.value = region.shift_index
    dut.req_start_cce_i.value = start_cce
    dut.req_al_log2_i.value = al.bit_length() - 1
    dut.req_e_i.value = e
    dut.req_n_log2_i.value = n.bit_length() - 1
    dut.req_mode_i.value = MODE_CODE[mode]
    dut.req_core_i.value = core
    dut.req_slot_i.value = case["slot"]
    dut.req_valid_i.value = 1
    for _ in range(5000):
        await RisingEdge(dut.clk_i)
        if int(dut.req_ready_o.value):
            break
    else:
        task.cancel()
        return ["request never accepted"], 0
    dut.req_valid_i.value = 0
    rows = {}
    cycles = 0
    problems = []
    row_llrs = BUILDS[build]["row_llrs"]
    while True:
        await ReadOnly()
        valid = int(dut.chan_wr_valid_o.value)
        if valid:
            if valid != core or int(dut.chan_wr_slot_o.value) != case["slot"]:
                problems.append(f"write to core {valid:#x} slot {int(dut.chan_wr_slot_o.value)}")
            data = int(dut.chan_wr_data_o.value)
            row = int(dut.chan_wr_row_o.value)
            values = []
            for index in range(row_llrs):
                raw = (data >> (7 * index)) & 0x7F
                values.append(raw - 128 if raw & 0x40 else raw)
            if row in rows:
                problems.append(f"row {row} written twice")
            rows[row] = values
        if int(dut.done_valid_o.value):
            error = int(dut.done_llr_error_o.value)
            scale = int(dut.done_scale_o.value)
            break
        await RisingEdge(dut.clk_i)
        cycles += 1
        if cycles > 5000:
            problems.append("no completion")
            error = None
            break
    await RisingEdge(dut.clk_i)
    task.cancel()
    dut.buf_rsp_valid_i.value = 0

    wanted_reads = sorted(set(word for word, _ in order))
    if bad is not None:
        if error != 1:
            problems.append(f"llr_error {error}, expected 1")
        if rows:
            problems.append(f"{len(rows)} rows written after an uncorrectable error")
        return problems, cycles + 1
    if error != 0:
        problems.append(f"llr_error {error}")
    if not set(memory.reads) <= set(wanted_reads):
        problems.append("read outside the candidate")
    elif set(memory.reads) != set(wanted_reads):
        problems.append(f"{len(set(wanted_reads) - set(memory.reads))} words of the candidate "
                        "not read")
    expected = expected_slot(llrs, n, e, mode)
    expected_scale = coding.llr_scale(expected, SimpleNamespace(n=n, e=e, mode=mode))
    if scale != expected_scale:
        problems.append(f"LLR scale {scale}, expected {expected_scale}")
    row_count = max(1, n // row_llrs)
    if sorted(rows) != list(range(row_count)):
        problems.append(f"rows {sorted(rows)}, expected 0..{row_count - 1}")
    else:
        seen = [value for row in range(row_count) for value in rows[row]][:n]
        mismatch = [i for i in range(n) if seen[i] != expected[i]]
        if mismatch:
            i = mismatch[0]
            problems.append(f"{len(mismatch)} LLRs differ, first d_{i}: expected {expected[i]}, "
                            f"seen {seen[i]}")
    return problems, cycles + 1


def make_cases(build, rng):
    config = BUILDS[build]
    n_max = 1 << config["n_max_log2"]
    cases = []

    def add(group, region, al, n, mode, **extra):
        start = rng.randint(0, region.cce_count - al) // al * al
        cases.append(dict(group=group, region=region, start_cce=start, al=al, n=n, mode=mode,
                          core=1 << rng.randrange(config["cores"]), slot=rng.randrange(2),
                          bad=None, **extra))

    def region_for(al, **fixed):
        while True:
            region = random_region(rng, config["cce_slots"], al)
            if all(getattr(region, key) == value for key, value in fixed.items()):
                return region

    target = coreset.Region(cce_count=16, base_slot=3)
    cases.append(dict(group="target", region=target, start_cce=4, al=4, n=512,
                      mode=coding.PUNCTURE, core=1, slot=0, bad=None, target=True))
    # Every duration and mapping
    for duration in (1, 2, 3):
        for interleaved in (False, True):
            for _ in range(4):
                al = rng.choice([1, 2, 4, 8, 16])
                e = 108 * al
                n = rng.choice([1 << b for b in range(5, config["n_max_log2"] + 1)])
                mode = coding.REPEAT if e >= n else rng.choice([coding.PUNCTURE, coding.SHORTEN])
                add(f"duration{duration}", region_for(al, duration=duration,
                                                      interleaved=interleaved), al, n, mode)
    # Repetition with saturation into small codes
    for n in (32, 64, 256):
        add("repetition", region_for(16), 16, n, coding.REPEAT, extreme=True)
    # Puncturing and shortening at the largest code
    for al, mode in ((8, coding.PUNCTURE), (8, coding.SHORTEN), (4, coding.SHORTEN),
                     (1, coding.PUNCTURE), (2, coding.SHORTEN)):
        if 108 * al < n_max:
            add("largest", region_for(al), al, n_max, mode)
    # Uncorrectable errors early, in the middle and on the last word
    for where in (0.0, 0.5, 1.0):
        add("errors", region_for(4), 4, 512, coding.PUNCTURE)
        cases[-1]["bad"] = where
    # A clean task right after an error
    add("errors", region_for(4), 4, 512, coding.PUNCTURE)
    # LLR scale with shortening fills, codes shorter than a channel row and saturated sums
    for al, n, mode in ((1, 128, coding.SHORTEN), (2, 256, coding.SHORTEN),
                        (4, 512, coding.SHORTEN), (1, 128, coding.PUNCTURE),
                        (2, 32, coding.REPEAT), (16, 64, coding.REPEAT)):
        if n <= n_max:
            add("scale", region_for(al), al, n, mode, extreme=True)
            add("scale", region_for(al), al, n, mode)
    # An uncorrectable first word, then a clean task on another region, under random stalls
    aborted = coreset.Region(cce_count=48, duration=3, base_slot=9)
    clean = coreset.Region(cce_count=9, duration=1, interleaved=True, bundle_size=2,
                           interleaver_size=3, shift_index=67, base_slot=3)
    for _ in range(8):
        cases.append(dict(group="abort", region=aborted, start_cce=40, al=4, n=512,
                          mode=coding.PUNCTURE, core=1, slot=0, bad=0.0))
        cases.append(dict(group="abort", region=clean, start_cce=4, al=4, n=512,
                          mode=coding.PUNCTURE, core=1, slot=1, bad=None))
    return cases


GROUPS = ["target", "duration1", "duration2", "duration3", "repetition", "largest", "errors",
          "scale", "abort"]


async def run_group(dut, group):
    build = os.environ["GSK_BUILD"]
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.req_valid_i.value = 0
    dut.buf_rsp_valid_i.value = 0
    dut.buf_req_ready_i.value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)

    # Every group draws the whole case list from one seed and runs its own share, each case
    # with its own data seed, so a group runs alone and gives the same cases every time.
    cases = [(index, case) for index, case in enumerate(make_cases(build, random.Random(2024)))
             if case["group"] == group]
    assert cases, f"no cases in group {group}"
    failures = []
    for index, case in cases:
        problems, cycles = await run_case(dut, case, build, random.Random(f"{build}-{index}"))
        if case.get("target"):
            dut._log.info("target N=512 E=432 AL4 puncturing recovered in %d cycles with "
                          "20%% read stalls", cycles)
        if problems:
            failures.append((case, problems))
    for case, problems in failures[:10]:
        summary = {key: case[key] for key in ("start_cce", "al", "n", "mode", "bad")}
        dut._log.error("%s %s: %s", case["region"], summary, "; ".join(problems[:3]))
    dut._log.info("%s: %d cases, %d failing", group, len(cases), len(failures))
    assert not failures, f"{len(failures)} of {len(cases)} cases differ from the model"


@cocotb.test()
async def rr_target(dut):
    await run_group(dut, "target")


@cocotb.test()
async def rr_duration1(dut):
    await run_group(dut, "duration1")


@cocotb.test()
async def rr_duration2(dut):
    await run_group(dut, "duration2")


@cocotb.test()
async def rr_duration3(dut):
    await run_group(dut, "duration3")


@cocotb.test()
async def rr_repetition(dut):
    await run_group(dut, "repetition")


@cocotb.test()
async def rr_largest(dut):
    await run_group(dut, "largest")


@cocotb.test()
async def rr_errors(dut):
    await run_group(dut, "errors")


@cocotb.test()
async def rr_scale(dut):
    await run_group(dut, "scale")


@cocotb.test()
async def rr_abort(dut):
    await run_group(dut, "abort")


def sources():
    return runner.read_file_list(ROOT / "rtl" / "front" / "front.f") + [
        HERE / "tb_gsk_rate_recovery.sv"]


@pytest.mark.parametrize("group", GROUPS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_rate_recovery(build, group):
    # Every flop starts random, so nothing passes on a zero initial state
    runner.run("rate_recovery", build, "tb_gsk_rate_recovery", sources(), __file__,
               f"rr_{group}", seed=3)
