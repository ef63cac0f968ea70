import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from gsk_tb.pkg import build  # noqa: E402

BUILD = build(os.environ.get("GSK_BUILD", "large"))
SLOTS = BUILD.cce_slots
LLRS_PER_CCE = 108
BEATS = 7
WORDS_PER_SLOT = 8
REASON_COUNT, REASON_KEEP, REASON_TAG, REASON_RANGE = 1, 2, 4, 8


def sat6(value):
    return max(-31, min(31, value))


def pack_word(llrs):
    word = 0
    for lane, value in enumerate(llrs):
        word |= (sat6(value) & 0x3F) << (6 * lane)
    return word


def expected_words(llrs):
    words = []
    for beat in range(BEATS):
        lanes = llrs[beat * 16:(beat + 1) * 16]
        lanes = lanes + [0] * (16 - len(lanes))
        words.append(pack_word(lanes))
    return words


def tuser(region, cce, tag):
    return region | (cce << 2) | ((tag & 0xF) << 10)


def legal_mask(regions):
    """Legal flags of the host for slot ranges alone, the other region fields being legal.

    A region is legal when CCE_COUNT is not 0, BASE_SLOT + CCE_COUNT is at most the slot count
    and it does not overlap a lower-numbered region with a CCE_COUNT other than 0.
    """
    mask = 0
    for region, (base, count) in enumerate(regions):
        overlap = any(count and other_count and other_base < base + count
                      and base < other_base + other_count
                      for other_base, other_count in regions[:region])
        if count and base + count <= SLOTS and not overlap:
            mask |= 1 << region
    return mask


def random_llrs(rng):
    corner = [-128, -127, -33, -32, -31, -30, -1, 0, 1, 30, 31, 32, 33, 127]
    return [rng.choice(corner) if rng.random() < 0.3 else rng.randint(-128, 127)
            for _ in range(LLRS_PER_CCE)]


def make_frame(llrs, region, cce, tag, nbytes=None, keep_holes=(), user_changes=None):
    data = [v & 0xFF for v in llrs]
    if nbytes is not None:
        data = (data * 2)[:nbytes]
    user = [tuser(region, cce, tag)] * len(data)
    if user_changes:
        for beat, value in user_changes.items():
            for i in range(beat * 16, min(len(data), beat * 16 + 16)):
                user[i] = value
    keep = [1] * len(data)
    for i in keep_holes:
        keep[i] = 0
    return AxiStreamFrame(tdata=data, tkeep=keep, tuser=user)


class Env:
    def __init__(self, dut, seed, pause=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_llr"), dut.clk_i)
        if pause:
            rng = self.rng

            def pauses():
                while True:
                    yield rng.random() < pause

            self.source.set_pause_generator(pauses())
        self.read_queue = []
        self.responses = []
        self.events = {"malformed": [], "stale": []}
        self.event_info = {"malformed": [], "stale": []}  # (tuser, beats) per event
        self.accepted_beats = 0
        self.stall_cycles = 0
        self.cycle = 0
        self.scrub_passes = []  # cycle of every pass pulse

    async def start(self, regions):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.engine_rst_ni.value = 1
        bases = 0
        counts = 0
        for r, (base, count) in enumerate(regions):
            bases |= base << (8 * r)
            counts |= count << (8 * r)
        dut.region_base_i.value = bases
        dut.region_count_i.value = counts
        dut.region_legal_i.value = legal_mask(regions)
        dut.release_i.value = 0
        dut.force_release_i.value = 0
        dut.occasion_advance_i.value = 0
        dut.clamp_i.value = 0
        dut.buf_req_valid_i.value = 0
        dut.buf_req_addr_i.value = 0
        dut.scrub_enable_i.value = 0
        dut.scrub_interval_i.value = 0
        dut.ecc_inject_single_i.value = 0
        dut.ecc_inject_double_i.value = 0
        dut.ecc_inject_bit_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.reader())
        await self.wait_ready()

    async def wait_ready(self):
        for _ in range(BUILD.buf_words + 50):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.ready_o.value):
                return
        raise AssertionError("zero fill never finished")

    async def monitor(self):
        dut = self.dut
        while True:
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_ni.value):
                if int(dut.s_axis_llr_tvalid.value):
                    if int(dut.s_axis_llr_tready.value):
                        self.accepted_beats += 1
                    else:
                        self.stall_cycles += 1
                if int(dut.buf_rsp_valid_o.value):
                    self.responses.append((int(dut.buf_rsp_data_o.value),
                                           int(dut.buf_rsp_uncorrectable_o.value)))
                info = (int(dut.event_user_o.value), int(dut.event_beats_o.value))
                if int(dut.malformed_o.value):
                    self.events["malformed"].append((int(dut.malformed_region_o.value),
                                                     int(dut.malformed_cce_o.value),
                                                     int(dut.malformed_reason_o.value)))
                    self.event_info["malformed"].append(info)
                if int(dut.stale_o.value):
                    self.events["stale"].append(int(dut.stale_region_o.value))
                    self.event_info["stale"].append(info[0])
                if int(dut.scrub_wrap_o.value):
                    self.scrub_passes.append(self.cycle)
                if int(dut.buf_req_valid_i.value) and int(dut.buf_req_ready_o.value):
                    self.read_queue.pop(0)
            await RisingEdge(dut.clk_i)

    async def reader(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.read_queue:
                dut.buf_req_valid_i.value = 1
                dut.buf_req_addr_i.value = self.read_queue[0]
            else:
                dut.buf_req_valid_i.value = 0

    async def read_words(self, addresses):
        start = len(self.responses)
        self.read_queue.extend(addresses)
        for _ in range(20 * len(addresses) + 100):
            await RisingEdge(self.dut.clk_i)
            if len(self.responses) - start >= len(addresses) and not self.read_queue:
                break
        await ClockCycles(self.dut.clk_i, 5)
        got = self.responses[start:]
        assert len(got) == len(addresses), f"{len(got)} responses for {len(addresses)} reads"
        return got

    async def read_slot(self, slot):
        return await self.read_words([slot * WORDS_PER_SLOT + b for b in range(BEATS)])

    async def drain(self, extra=30, limit=20000):
        for _ in range(limit):
            if self.source.empty() and not self.source.active:
                break
            await RisingEdge(self.dut.clk_i)
        else:
            dut = self.dut
            raise AssertionError(
                f"stream stuck: tready {dut.s_axis_llr_tready.value} tuser "
                f"{int(dut.s_axis_llr_tuser.value):#x} occasions "
                f"{[self.occasion(r) for r in range(4)]} valid {sorted(self.valid_slots())}")
        await ClockCycles(self.dut.clk_i, extra)

    def slot_valid(self, slot):
        return (int(self.dut.slot_valid_o.value) >> slot) & 1

    def valid_slots(self):
        value = int(self.dut.slot_valid_o.value)
        return {s for s in range(SLOTS) if (value >> s) & 1}

    def occasion(self, region):
        return (int(self.dut.occasion_o.value) >> (8 * region)) & 0xFF

    async def pulse(self, signal, bit=None):
        signal.value = (1 << bit) if bit is not None else 1
        await RisingEdge(self.dut.clk_i)
        signal.value = 0


def default_regions():
    quarter = SLOTS // 4
    return [(0, quarter), (quarter, quarter // 2), (quarter * 2, quarter), (quarter * 3, quarter)]


async def check_slot(env, slot, llrs):
    got = await env.read_slot(slot)
    for beat, ((data, unc), want) in enumerate(zip(got, expected_words(llrs))):
        assert unc == 0, f"slot {slot} word {beat}: uncorrectable"
        assert data == want, f"slot {slot} word {beat}: {data:#x} expected {want:#x}"


@cocotb.test()
async def well_formed_cces(dut):
    """Random well-formed CCEs under backpressure set exactly their slots, data saturated."""
    env = Env(dut, 1, pause=0.3)
    regions = default_regions()
    await env.start(regions)
    sent = {}
    for region, (base, count) in enumerate(regions):
        for cce in env.rng.sample(range(count), min(count, 6)):
            llrs = random_llrs(env.rng)
            sent[base + cce] = llrs
            await env.source.send(make_frame(llrs, region, cce, 0))
    # Compete for the port with reads of the first CCE while the rest stream in.
    first_slot = next(iter(sent))
    for _ in range(4):
        await env.read_words([first_slot * 8 + b for b in range(7)] * 3)
    await env.drain()
    assert env.valid_slots() == set(sent)
    for slot, llrs in sent.items():
        await check_slot(env, slot, llrs)
    assert not env.events["malformed"] and not env.events["stale"]
    assert int(dut.corrected_count_o.value) == 0


@cocotb.test()
async def malformed_cces(dut):
    """Each malformed CCE is drained and logged, and good traffic after it still flows."""
    env = Env(dut, 2, pause=0.2)
    regions = default_regions()
    await env.start(regions)
    base, count = regions[2]
    cases = [
        ("extra beat", lambda t: dict(nbytes=124), REASON_COUNT, 2),
        ("short", lambda t: dict(nbytes=80), REASON_COUNT, 3),
        ("bad tkeep", lambda t: dict(keep_holes=range(20, 24)), REASON_KEEP, 4),
        ("tag change", lambda t: dict(user_changes={3: tuser(2, 5, t + 1)}), REASON_TAG, 5),
        ("outside region", lambda t: dict(), REASON_RANGE, count),
        ("region change", lambda t: dict(user_changes={6: tuser(1, 6, t)}), REASON_TAG, 6),
    ]
    for index, (name, extra, reason, cce) in enumerate(cases):
        tag = env.occasion(2)
        assert tag == index
        good_cce = (cce + 1) % count
        await env.source.send(make_frame(random_llrs(env.rng), 2, cce, tag, **extra(tag)))
        good = random_llrs(env.rng)
        await env.source.send(make_frame(good, 2, good_cce, tag))
        await env.drain()
        assert len(env.events["malformed"]) == index + 1, f"{name}: not logged"
        region, logged_cce, logged_reason = env.events["malformed"][-1]
        assert (region, logged_cce) == (2, cce), f"{name}: logged {region}, {logged_cce}"
        assert logged_reason & reason, f"{name}: reason {logged_reason:#x}"
        assert env.valid_slots() == {base + good_cce}, f"{name}: valid {env.valid_slots()}"
        await check_slot(env, base + good_cce, good)
        await env.pulse(dut.force_release_i, 2)
        await ClockCycles(dut.clk_i, 2)
        assert not env.valid_slots()
    assert int(dut.malformed_count_o.value) == len(cases)
    assert not env.events["stale"]


@cocotb.test()
async def occasion_tags(dut):
    """Stale tags are drained without writing, newer tags wait for the release."""
    env = Env(dut, 3, pause=0.1)
    regions = default_regions()
    await env.start(regions)
    base, count = regions[1]
    first = random_llrs(env.rng)
    await env.source.send(make_frame(first, 1, 0, 0))
    await env.drain()
    assert env.valid_slots() == {base}

    # Tags 8 to 15 behind the counter are stale, even for a valid slot.
    for tag in (15, 8, 12):
        await env.source.send(make_frame(random_llrs(env.rng), 1, 0, tag))
        await env.source.send(make_frame(random_llrs(env.rng), 1, 1, tag))
    await env.drain()
    assert env.events["stale"] == [1] * 6
    assert int(dut.stale_count_o.value) == 6
    assert env.valid_slots() == {base}
    await check_slot(env, base, first)

    # Tags 1 to 7 ahead are held off until the region advances.
    newer = random_llrs(env.rng)
    await env.source.send(make_frame(newer, 1, 2, 1))
    other = random_llrs(env.rng)
    stalls_before = env.stall_cycles
    await ClockCycles(dut.clk_i, 100)
    assert env.valid_slots() == {base}
    assert env.stall_cycles - stalls_before > 90, "newer CCE was not held"
    await env.pulse(dut.release_i, 1)
    await env.source.send(make_frame(other, 0, 3, 0))
    await env.drain()
    assert env.occasion(1) == 1
    assert env.valid_slots() == {base + 2, regions[0][0] + 3}
    await check_slot(env, base + 2, newer)
    await check_slot(env, regions[0][0] + 3, other)
    assert env.events["stale"] == [1] * 6

    # The 8-bit counters compare on their low four bits. The scheduler never releases in the
    # cycle after a step, so neither does this loop.
    for _ in range(17):
        await env.pulse(dut.release_i, 3)
        await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 1)
    assert env.occasion(3) == 17
    wrapped = random_llrs(env.rng)
    await env.source.send(make_frame(wrapped, 3, 1, 17 & 0xF))
    await env.drain()
    assert env.slot_valid(regions[3][0] + 1)
    await check_slot(env, regions[3][0] + 1, wrapped)


@cocotb.test()
async def release_and_hold_off(dut):
    """A CCE for a valid slot waits until the release, and is then stale."""
    env = Env(dut, 4)
    regions = default_regions()
    await env.start(regions)
    base, count = regions[0]
    first = random_llrs(env.rng)
    await env.source.send(make_frame(first, 0, 4, 0))
    await env.drain()
    assert env.valid_slots() == {base + 4}
    await env.source.send(make_frame(random_llrs(env.rng), 0, 4, 0))
    # Traffic for another region queues behind the held CCE.
    behind = random_llrs(env.rng)
    await env.source.send(make_frame(behind, 2, 0, 0))
    stalls_before = env.stall_cycles
    await ClockCycles(dut.clk_i, 200)
    assert env.valid_slots() == {base + 4}
    assert env.stall_cycles - stalls_before > 190, "held CCE was not held"
    await check_slot(env, base + 4, first)
    await env.pulse(dut.release_i, 0)
    await env.drain()
    assert env.occasion(0) == 1
    assert env.events["stale"] == [0]
    assert env.valid_slots() == {regions[2][0]}
    await check_slot(env, regions[2][0], behind)

    # Each release input clears only its own region.
    again = random_llrs(env.rng)
    await env.source.send(make_frame(again, 0, 4, 1))
    await env.drain()
    assert env.valid_slots() == {base + 4, regions[2][0]}
    await env.pulse(dut.force_release_i, 2)
    await ClockCycles(dut.clk_i, 2)
    assert env.valid_slots() == {base + 4}
    assert env.occasion(2) == 1 and env.occasion(0) == 1
    await check_slot(env, base + 4, again)


@cocotb.test()
async def ecc_single_and_double(dut):
    """A single-bit error is corrected and counted, a double-bit error is flagged."""
    env = Env(dut, 5)
    regions = default_regions()
    await env.start(regions)
    base = regions[0][0]
    llrs = [random_llrs(env.rng) for _ in range(2)]
    await env.pulse(dut.ecc_inject_single_i)
    await env.source.send(make_frame(llrs[0], 0, 0, 0))
    await env.drain()
    await env.pulse(dut.ecc_inject_double_i)
    await env.source.send(make_frame(llrs[1], 0, 1, 0))
    await env.drain()
    got = await env.read_slot(base)
    assert [d for d, _ in got] == expected_words(llrs[0])
    assert all(u == 0 for _, u in got)
    assert int(dut.corrected_count_o.value) == 1
    got = await env.read_slot(base + 1)
    assert got[0][1] == 1, "double-bit error not flagged"
    assert [u for _, u in got[1:]] == [0] * 6
    assert [d for d, _ in got[1:]] == expected_words(llrs[1])[1:]
    assert int(dut.uncorrectable_count_o.value) == 1
    # Reads do not write back, so a second read corrects again.
    await env.read_words([base * 8])
    assert int(dut.corrected_count_o.value) == 2
    # Unwritten words read as zero with good check bits.
    got = await env.read_words([(SLOTS - 1) * 8 + b for b in range(8)])
    assert got == [(0, 0)] * 8


@cocotb.test()
async def scrub_under_full_traffic(dut):
    """The scrubber takes idle cycles only and writes back a corrected word."""
    env = Env(dut, 6)
    regions = [(0, SLOTS // 2), (SLOTS // 2, SLOTS // 2), (0, 0), (0, 0)]
    await env.start(regions)
    dut.scrub_enable_i.value = 1
    dut.scrub_interval_i.value = 2
    victim = random_llrs(env.rng)
    await env.pulse(dut.ecc_inject_single_i)
    await env.source.send(make_frame(victim, 1, 0, 0))
    await env.drain(extra=5)
    corrected_before = int(dut.corrected_count_o.value)
    frames = []
    for cce in range(min(SLOTS // 2, 24)):
        llrs = random_llrs(env.rng)
        frames.append((cce, llrs))
        await env.source.send(make_frame(llrs, 0, cce, 0))
    beats_before = env.accepted_beats
    stalls_before = env.stall_cycles
    await env.source.wait()
    assert env.accepted_beats - beats_before == 7 * len(frames)
    stalls = env.stall_cycles - stalls_before
    assert stalls == 0, f"stream stalled {stalls} cycles"
    for _ in range(BUILD.buf_words * 4 + 100):
        await RisingEdge(dut.clk_i)
        if int(dut.corrected_count_o.value) > corrected_before:
            break
    assert int(dut.corrected_count_o.value) == corrected_before + 1, "scrub did not correct"
    await ClockCycles(dut.clk_i, BUILD.buf_words * 3 + 100)
    assert int(dut.corrected_count_o.value) == corrected_before + 1, "scrub did not write back"
    dut.scrub_enable_i.value = 0
    await check_slot(env, SLOTS // 2, victim)
    assert int(dut.corrected_count_o.value) == corrected_before + 1
    for cce, llrs in frames[:4]:
        await check_slot(env, cce, llrs)


async def drive_beats(dut, beats, stop):
    """Plain stream driver that keeps its beat valid across a reset."""
    index = 0
    while index < len(beats) and not stop():
        data, keep, last, user = beats[index]
        dut.s_axis_llr_tvalid.value = 1
        dut.s_axis_llr_tdata.value = data
        dut.s_axis_llr_tkeep.value = keep
        dut.s_axis_llr_tlast.value = last
        dut.s_axis_llr_tuser.value = user
        await ReadOnly()
        taken = int(dut.s_axis_llr_tready.value) and int(dut.rst_ni.value)
        await RisingEdge(dut.clk_i)
        if taken:
            index += 1
    dut.s_axis_llr_tvalid.value = 0
    return index


def frame_beats(llrs, region, cce, tag):
    beats = []
    for beat in range(BEATS):
        lanes = llrs[beat * 16:(beat + 1) * 16]
        data = 0
        for lane, value in enumerate(lanes):
            data |= (value & 0xFF) << (8 * lane)
        keep = (1 << len(lanes)) - 1
        beats.append((data, keep, int(beat == BEATS - 1), tuser(region, cce, tag)))
    return beats


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of a CCE, then a beat waiting in the first cycle after reset."""
    env = Env(dut, 7)
    regions = default_regions()
    await env.start(regions)
    await env.pulse(dut.release_i, 0)
    old = [random_llrs(env.rng) for _ in range(3)]
    beats = [b for i, l in enumerate(old) for b in frame_beats(l, 0, i, 1)]
    stop = {"flag": False}
    driver = cocotb.start_soon(drive_beats(dut, beats, lambda: stop["flag"]))
    await ClockCycles(dut.clk_i, 18)
    assert regions[0][0] in env.valid_slots(), "first CCE not in before the reset"
    assert int(dut.s_axis_llr_tvalid.value) == 1, "reset does not fall in mid-traffic"
    dut.rst_ni.value = 0
    for _ in range(4):
        await ReadOnly()
        assert int(dut.s_axis_llr_tready.value) == 0, "tready high in reset"
        assert int(dut.slot_valid_o.value) == 0
        await RisingEdge(dut.clk_i)
    stop["flag"] = True
    await driver
    fresh = random_llrs(env.rng)
    new_beats = frame_beats(fresh, 0, 1, 0)
    # The new CCE's first beat is already valid when reset ends.
    dut.s_axis_llr_tvalid.value = 1
    dut.s_axis_llr_tdata.value = new_beats[0][0]
    dut.s_axis_llr_tkeep.value = new_beats[0][1]
    dut.s_axis_llr_tlast.value = 0
    dut.s_axis_llr_tuser.value = new_beats[0][3]
    dut.rst_ni.value = 1
    driver = cocotb.start_soon(drive_beats(dut, new_beats, lambda: False))
    fill_cycles = 0
    while True:
        await ReadOnly()
        if int(dut.s_axis_llr_tready.value):
            break
        fill_cycles += 1
        await RisingEdge(dut.clk_i)
    assert fill_cycles >= BUILD.buf_words, f"stream accepted after {fill_cycles} cycles"
    await driver
    await ClockCycles(dut.clk_i, 20)
    assert env.occasion(0) == 0
    assert env.valid_slots() == {regions[0][0] + 1}
    await check_slot(env, regions[0][0] + 1, fresh)
    got = await env.read_slot(regions[0][0])
    assert got == [(0, 0)] * 7, "array not zero-filled after reset"


class IngestModel:
    """Expected slot state of the candidate buffer, from the ingest rules."""

    def __init__(self, regions):
        self.regions = regions
        self.occasion = [0] * 4
        self.valid = {}  # slot -> (region, words)
        self.malformed = []
        self.stale = []

    def release(self, region):
        self.occasion[region] = (self.occasion[region] + 1) & 0xFF
        self.valid = {s: v for s, v in self.valid.items() if v[0] != region}

    def good(self, region, cce, llrs):
        self.valid[self.regions[region][0] + cce] = (region, expected_words(llrs))

    def free_cces(self, region):
        base, count = self.regions[region]
        return [c for c in range(count) if base + c not in self.valid]


@cocotb.test()
async def random_mixed_traffic(dut):
    """Random good, malformed and stale CCEs with releases, reads and ECC errors, against a model."""
    env = Env(dut, 8, pause=0.25)
    regions = default_regions()
    await env.start(regions)
    dut.scrub_enable_i.value = 1
    dut.scrub_interval_i.value = 16
    model = IngestModel(regions)
    # The traffic has its own generator, apart from the pauses, so a change in the timing of the
    # port does not change the traffic.
    rng = random.Random(88)
    kinds = ["good"] * 6 + ["extra", "short", "keep", "tag", "range", "stale"]
    for round_index in range(30):
        region = rng.randrange(4)
        base, count = regions[region]
        tag = model.occasion[region] & 0xF
        free = model.free_cces(region)
        rng.shuffle(free)
        # Reads of slots that are already valid compete with the stream for the port.
        reads = []
        for slot, (_, words) in rng.sample(sorted(model.valid.items()), min(3, len(model.valid))):
            reads.append((slot, words))
        read_task = None
        if reads:
            addresses = [slot * 8 + b for slot, _ in reads for b in range(BEATS)]
            read_task = cocotb.start_soon(env.read_words(addresses))
        for _ in range(rng.randint(3, 8)):
            kind = rng.choice(kinds)
            llrs = random_llrs(rng)
            if kind == "good":
                if not free:
                    continue
                cce = free.pop()
                frame = make_frame(llrs, region, cce, tag)
                model.good(region, cce, llrs)
            elif kind == "stale":
                cce = rng.randrange(count)
                # One to eight occasions behind the counter.
                frame = make_frame(llrs, region, cce, (tag - rng.randint(1, 8)) & 0xF)
                model.stale.append(region)
            else:
                # A malformed CCE for a valid slot would be held off, so it gets a free one.
                if kind != "range" and not free:
                    continue
                cce = free[-1] if kind != "range" else count + rng.randrange(4)
                extra = {
                    "extra": dict(nbytes=124),
                    "short": dict(nbytes=16 * rng.randint(1, 6)),
                    "keep": dict(keep_holes=[16 * rng.randrange(6) + rng.randrange(16)]),
                    "tag": dict(user_changes={rng.randint(1, 6): tuser(region, cce, tag + 1)}),
                    "range": dict(),
                }[kind]
                frame = make_frame(llrs, region, cce, tag, **extra)
                model.malformed.append((region, cce))
            if rng.random() < 0.2:
                await env.pulse(dut.ecc_inject_single_i)
            await env.source.send(frame)
        await env.drain()
        if read_task is not None:
            got = await read_task
            flat = [w for _, words in reads for w in words]
            assert [d for d, _ in got] == flat, f"round {round_index}: read data mismatch"
            assert all(u == 0 for _, u in got)
        assert env.valid_slots() == set(model.valid), f"round {round_index}: valid bits"
        assert [(r, c) for r, c, _ in env.events["malformed"]] == model.malformed
        assert env.events["stale"] == model.stale
        for r in range(4):
            assert env.occasion(r) == model.occasion[r]
        if rng.random() < 0.5:
            released = rng.randrange(4)
            await env.pulse(dut.release_i if rng.random() < 0.5 else dut.force_release_i, released)
            model.release(released)
            await ClockCycles(dut.clk_i, 2)
            assert env.valid_slots() == set(model.valid)
    for slot, (_, words) in sorted(model.valid.items()):
        got = await env.read_slot(slot)
        assert [d for d, _ in got] == words, f"slot {slot}"
    assert int(dut.uncorrectable_count_o.value) == 0
    assert len(model.malformed) > 5 and len(model.valid) > 5



async def counts_after_stream(env, name):
    """A counter one clock after the stream's last handshake, as a register read sees it."""
    await env.source.wait()
    await RisingEdge(env.dut.clk_i)
    await ReadOnly()
    value = int(getattr(env.dut, name).value)
    await RisingEdge(env.dut.clk_i)
    return value


@cocotb.test()
async def malformed_back_to_back(dut):
    """Six malformed CCEs with no gap: each counted by the end of the stream, tuser and beats logged."""
    env = Env(dut, 10)
    quarter = SLOTS // 4
    regions = [(0, quarter), (quarter, quarter), (2 * quarter, quarter), (0, 0)]
    await env.start(regions)
    reserved = 0xC000
    cases = [
        (dict(nbytes=96), 0, 0, 0, 6),
        (dict(nbytes=124), 0, 1, 0, 8),
        (dict(keep_holes=[16 * 2 + 3]), 0, 2, reserved, 7),
        (dict(user_changes={3: tuser(0, 3, 1)}), 0, 3, 0, 7),
        (dict(), 0, quarter, 0, 7),
        (dict(), 3, 0, 0, 7),
    ]
    want = []
    for extra, region, cce, high, beats in cases:
        frame = make_frame(random_llrs(env.rng), region, cce, 0, **extra)
        first = tuser(region, cce, 0) | high
        for i in range(16):
            frame.tuser[i] = first
        want.append((first, beats))
        await env.source.send(frame)
    count = await counts_after_stream(env, "malformed_count_o")
    assert count == len(cases), f"malformed count {count} one clock after the stream"
    await env.drain()
    assert env.event_info["malformed"] == want, f"{env.event_info['malformed']}"
    assert not env.valid_slots() and not env.events["stale"]


@cocotb.test()
async def stale_back_to_back(dut):
    """A released occasion resent with no gap: every CCE counted as stale by the end of the stream."""
    env = Env(dut, 11)
    regions = default_regions()
    await env.start(regions)
    base = regions[1][0]
    sent = {cce: random_llrs(env.rng) for cce in range(8)}
    for cce, llrs in sent.items():
        await env.source.send(make_frame(llrs, 1, cce, 0))
    await env.drain()
    assert env.valid_slots() == {base + cce for cce in sent}
    await env.pulse(dut.release_i, 1)
    await ClockCycles(dut.clk_i, 2)
    for cce, llrs in sent.items():
        await env.source.send(make_frame(llrs, 1, cce, 0))
    count = await counts_after_stream(env, "stale_count_o")
    assert count == len(sent), f"stale count {count} one clock after the stream"
    await env.drain()
    assert env.event_info["stale"] == [tuser(1, cce, 0) for cce in sent]
    assert not env.valid_slots() and not env.events["malformed"]


@cocotb.test()
async def scrub_enable_and_interval(dut):
    """SCRUB_ENABLE gates the walk, and an interval of 0 or 1 still never stalls the stream."""
    env = Env(dut, 12)
    regions = [(0, SLOTS // 2), (SLOTS // 2, SLOTS // 2), (0, 0), (0, 0)]
    await env.start(regions)
    words = BUILD.buf_words

    # Disabled with interval 0: no scrub read finds the planted error.
    dut.scrub_interval_i.value = 0
    victim = random_llrs(env.rng)
    await env.pulse(dut.ecc_inject_single_i)
    await env.source.send(make_frame(victim, 1, 0, 0))
    await env.drain(extra=5)
    await ClockCycles(dut.clk_i, 4 * words)
    assert int(dut.corrected_count_o.value) == 0, "scrub ran while disabled"
    assert not env.scrub_passes, "scrub pass counted while disabled"

    # Enabled with interval 0: every idle cycle may scrub, so one pass finds it.
    dut.scrub_enable_i.value = 1
    await ClockCycles(dut.clk_i, 4 * words)
    assert int(dut.corrected_count_o.value) == 1, "scrub at interval 0 did not correct"
    assert env.scrub_passes, "no scrub pass in 4 idle cycles a word"
    await ClockCycles(dut.clk_i, 4 * words)
    assert int(dut.corrected_count_o.value) == 1, "scrub did not write back"

    # A pass reads every word once, at most one a cycle, so passes lie a buffer apart.
    gaps = [b - a for a, b in zip(env.scrub_passes, env.scrub_passes[1:])]
    assert len(gaps) >= 1 and min(gaps) >= words, f"pass pulses at {env.scrub_passes}"

    # Full traffic with errors planted in the stream: no stall, data intact.
    async def plant():
        while True:
            await ClockCycles(dut.clk_i, 37)
            await env.pulse(dut.ecc_inject_single_i)

    for interval in (0, 1):
        dut.scrub_interval_i.value = interval
        sent = {}
        for cce in range(SLOTS // 2):
            llrs = random_llrs(env.rng)
            sent[cce] = llrs
            await env.source.send(make_frame(llrs, 0, cce, interval))
        stalls_before = env.stall_cycles
        planter = cocotb.start_soon(plant())
        await env.source.wait()
        planter.cancel()
        dut.ecc_inject_single_i.value = 0
        assert env.stall_cycles == stalls_before, f"interval {interval}: stream stalled"
        await env.drain()
        assert env.valid_slots() == {cce for cce in sent} | {SLOTS // 2}
        for cce, llrs in sent.items():
            await check_slot(env, cce, llrs)
        await env.pulse(dut.release_i, 0)
    assert int(dut.uncorrectable_count_o.value) == 0
    await check_slot(env, SLOTS // 2, victim)


@cocotb.test()
async def scrub_races_stream_writes(dut):
    """Writes over words the scrubber is correcting: the newer data always wins."""
    env = Env(dut, 13, pause=0.5)
    regions = [(0, 4), (0, 0), (0, 0), (0, 0)]
    await env.start(regions)
    dut.scrub_enable_i.value = 1
    dut.scrub_interval_i.value = 0
    # Four slots rewritten over and over keep the scrubber's walk crossing fresh writes.
    for occasion in range(40):
        sent = {}
        for cce in range(4):
            llrs = random_llrs(env.rng)
            sent[cce] = llrs
            if env.rng.random() < 0.5:
                await env.pulse(dut.ecc_inject_single_i)
            await env.source.send(make_frame(llrs, 0, cce, occasion))
        await env.drain(extra=10 + env.rng.randint(0, 40))
        assert env.valid_slots() == set(sent)
        for cce, llrs in sent.items():
            await check_slot(env, cce, llrs)
        await env.pulse(dut.release_i, 0)
    assert int(dut.uncorrectable_count_o.value) == 0



async def count_rises(dut, signal, out):
    """Appends the cycle of every rise of a one-bit output."""
    previous = 0
    cycle = 0
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        cycle += 1
        value = int(signal.value)
        if value and not previous:
            out.append(cycle)
        previous = value


@cocotb.test()
async def ecc_inject_bit_sweep(dut):
    """Every BIT from 0 to 127, single and double, on the first word of a CCE."""
    env = Env(dut, 14, pause=0.2)
    regions = default_regions()
    await env.start(regions)
    base, count = regions[0]
    done = []
    cocotb.start_soon(count_rises(dut, dut.ecc_inject_done_o, done))
    cases = [(kind, bit) for kind in ("single", "double") for bit in range(128)]
    occasion = 0
    for start in range(0, len(cases), count):
        for cce, (kind, bit) in enumerate(cases[start:start + count]):
            label = f"{kind} BIT {bit}"
            llrs = random_llrs(env.rng)
            dut.ecc_inject_bit_i.value = bit
            await env.pulse(getattr(dut, f"ecc_inject_{kind}_i"))
            corrected = int(dut.corrected_count_o.value)
            uncorrectable = int(dut.uncorrectable_count_o.value)
            requests = len(done)
            await env.source.send(make_frame(llrs, 0, cce, occasion))
            await env.drain(extra=5)
            assert len(done) == requests + 1, f"{label}: {len(done) - requests} done pulses"

            # Bits 104 and up name no bit of the word, so nothing is flipped.
            flipped = bit <= 103
            got = await env.read_slot(base + cce)
            want = expected_words(llrs)
            flagged = [unc for _, unc in got]
            if kind == "double" and flipped:
                assert flagged == [1] + [0] * 6, f"{label}: uncorrectable flags {flagged}"
                assert [d for d, _ in got[1:]] == want[1:], f"{label}: clean words changed"
            else:
                assert flagged == [0] * 7, f"{label}: uncorrectable flags {flagged}"
                assert [d for d, _ in got] == want, f"{label}: data not restored"
            corrected = int(dut.corrected_count_o.value) - corrected
            uncorrectable = int(dut.uncorrectable_count_o.value) - uncorrectable
            single = int(kind == "single" and flipped)
            double = int(kind == "double" and flipped)
            assert (corrected, uncorrectable) == (single, double), \
                f"{label}: corrected {corrected}, uncorrectable {uncorrectable}"
        await env.pulse(dut.release_i, 0)
        occasion += 1


@cocotb.test()
async def overlap_cces_malformed(dut):
    """A current CCE of a region flagged as illegal (here by an overlap) is malformed, other
    regions are not affected, and the region takes CCEs again once the flag is set."""
    env = Env(dut, 15, pause=0.2)
    regions = default_regions()
    await env.start(regions)
    dut.region_legal_i.value = legal_mask(regions) & ~(1 << 2)
    await ClockCycles(dut.clk_i, 2)
    refused = random_llrs(env.rng)
    good = random_llrs(env.rng)
    await env.source.send(make_frame(refused, 2, 3, 0))
    await env.source.send(make_frame(good, 0, 3, 0))
    await env.drain()
    assert env.events["malformed"] == [(2, 3, REASON_RANGE)], env.events["malformed"]
    assert env.valid_slots() == {regions[0][0] + 3}
    assert int(dut.malformed_count_o.value) == 1 and not env.events["stale"]

    dut.region_legal_i.value = legal_mask(regions)
    await ClockCycles(dut.clk_i, 2)
    await env.source.send(make_frame(refused, 2, 3, 0))
    await env.drain()
    assert env.valid_slots() == {regions[0][0] + 3, regions[2][0] + 3}
    assert len(env.events["malformed"]) == 1
    await check_slot(env, regions[2][0] + 3, refused)
    await check_slot(env, regions[0][0] + 3, good)


@cocotb.test()
async def engine_reset_advances(dut):
    """The engine reset keeps the counters and the advance moves every region on by one, so a
    late CCE of the lost occasion is stale and the next occasion is taken."""
    env = Env(dut, 16)
    regions = default_regions()
    await env.start(regions)
    for _ in range(19):
        await env.pulse(dut.release_i, 0)
        await RisingEdge(dut.clk_i)
    await env.pulse(dut.release_i, 1)
    await ClockCycles(dut.clk_i, 2)
    before = [env.occasion(r) for r in range(4)]
    assert before == [19, 1, 0, 0], before
    lost = random_llrs(env.rng)
    await env.source.send(make_frame(lost, 0, 5, before[0]))
    await env.drain()
    assert env.valid_slots() == {regions[0][0] + 5}

    # The advance comes in the cycle before the clamp, and the reset two cycles later.
    await env.pulse(dut.occasion_advance_i)
    await ClockCycles(dut.clk_i, 2)
    dut.engine_rst_ni.value = 0
    await ClockCycles(dut.clk_i, 6)
    await ReadOnly()
    assert int(dut.s_axis_llr_tready.value) == 0 and int(dut.slot_valid_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.engine_rst_ni.value = 1
    await env.wait_ready()
    after = [env.occasion(r) for r in range(4)]
    assert after == [(o + 1) & 0xFF for o in before], (before, after)

    fresh = random_llrs(env.rng)
    await env.source.send(make_frame(lost, 0, 5, before[0]))
    await env.source.send(make_frame(fresh, 0, 5, after[0]))
    await env.drain()
    assert env.events["stale"] == [0], env.events["stale"]
    assert env.valid_slots() == {regions[0][0] + 5}
    await check_slot(env, regions[0][0] + 5, fresh)



class BeatLog:
    """Cycle, tuser and tlast of every beat the port takes, and the cycles a beat waits."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.taken = []
        self.waits = []  # (cycle, tuser) of a valid beat with tready low
        self.release_cycles = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_ni.value) and int(dut.s_axis_llr_tvalid.value):
                user = int(dut.s_axis_llr_tuser.value)
                if int(dut.s_axis_llr_tready.value):
                    self.taken.append((self.cycle, user, int(dut.s_axis_llr_tlast.value)))
                else:
                    self.waits.append((self.cycle, user))
            if int(dut.release_i.value) or int(dut.force_release_i.value):
                self.release_cycles.append(self.cycle)
            await RisingEdge(dut.clk_i)

    def cycles_of(self, user, since=0):
        return [cycle for cycle, value, _ in self.taken if value == user and cycle > since]

    def stalls_inside_cces(self):
        """(tuser, beats taken before the gap, last cycle before it, cycle after it) for every
        gap between the first beat and the tlast of a CCE."""
        gaps = []
        index = 0
        previous = None
        for cycle, user, last in self.taken:
            if index and cycle != previous + 1:
                gaps.append((user, index, previous, cycle))
            index = 0 if last else index + 1
            previous = cycle
        return gaps


HOLD_NONE, HOLD_NEWER, HOLD_VALID_SLOT, HOLD_RESET, HOLD_BUFFER = range(5)
SLICE_BEATS = 2  # beats of a held CCE that the port's slice takes


def require_held(env, log, user, reason, since=0):
    """A CCE held at the head of the slice: its first two beats transferred, its third waiting
    at the port, and the hold status naming it."""
    dut = env.dut
    taken = log.cycles_of(user, since)
    assert len(taken) == SLICE_BEATS, f"{len(taken)} beats of {user:#x} taken while held"
    assert log.waits and log.waits[-1][1] == user, f"{user:#x} is not waiting at the port"
    assert int(dut.hold_reason_o.value) == reason, \
        f"hold reason {int(dut.hold_reason_o.value)}, expected {reason}"
    assert int(dut.hold_user_o.value) == user & 0x3FFF, \
        f"hold tuser {int(dut.hold_user_o.value):#x}, expected {user:#x}"


def require_released(log, user, release, since=0):
    """The third beat of a held CCE is transferred two cycles after the step cycle, the first in
    which the counter has its new value being the cycle in which the first beat enters."""
    taken = log.cycles_of(user, since)
    assert len(taken) == BEATS, f"{len(taken)} beats of {user:#x} taken"
    assert max(taken[:SLICE_BEATS]) < release, f"{user:#x} slice beats at {taken}"
    assert taken[SLICE_BEATS] == release + 2, \
        f"third beat of {user:#x} at {taken[SLICE_BEATS]}, release at {release}"


@cocotb.test()
async def hold_off_from_first_beat(dut):
    """A newer CCE, or a current one whose slot is valid, right behind a CCE's last beat: its
    first two beats wait in the port's slice, no later beat is taken before the release, and
    the rest follows two cycles after it."""
    env = Env(dut, 17)
    regions = default_regions()
    await env.start(regions)
    log = BeatLog(dut)
    base = regions[0][0]

    # Occasion 1 of region 0 follows the last CCE of occasion 0 with no gap.
    current = {cce: random_llrs(env.rng) for cce in range(4)}
    newer = {cce: random_llrs(env.rng) for cce in range(2)}
    for cce, llrs in current.items():
        env.source.send_nowait(make_frame(llrs, 0, cce, 0))
    for cce, llrs in newer.items():
        env.source.send_nowait(make_frame(llrs, 0, cce, 1))
    await ClockCycles(dut.clk_i, 120)
    await ReadOnly()
    require_held(env, log, tuser(0, 0, 1), HOLD_NEWER)
    assert log.cycles_of(tuser(0, 1, 1)) == [], "a CCE behind the held one crossed the port"
    assert env.valid_slots() == {base + cce for cce in current}
    await RisingEdge(dut.clk_i)
    await env.pulse(dut.release_i, 0)
    await env.drain()
    release = log.release_cycles[-1]
    require_released(log, tuser(0, 0, 1), release)
    assert min(log.cycles_of(tuser(0, 1, 1))) > release
    assert env.occasion(0) == 1
    assert env.valid_slots() == {base + cce for cce in newer}
    for cce, llrs in newer.items():
        await check_slot(env, base + cce, llrs)
    assert int(dut.hold_reason_o.value) == HOLD_NONE

    # A current CCE whose slot is valid, right behind the CCE that filled another slot, waits
    # with the traffic of another region behind it, and is stale once the region is released.
    fresh = random_llrs(env.rng)
    behind = random_llrs(env.rng)
    mark = log.cycle
    env.source.send_nowait(make_frame(fresh, 0, 2, 1))
    env.source.send_nowait(make_frame(random_llrs(env.rng), 0, 1, 1))
    env.source.send_nowait(make_frame(behind, 2, 5, 0))
    await ClockCycles(dut.clk_i, 120)
    await ReadOnly()
    require_held(env, log, tuser(0, 1, 1), HOLD_VALID_SLOT, mark)
    assert log.cycles_of(tuser(2, 5, 0)) == []
    assert env.valid_slots() == {base, base + 1, base + 2}
    assert not env.events["stale"]
    await RisingEdge(dut.clk_i)
    await env.pulse(dut.release_i, 0)
    await env.drain()
    require_released(log, tuser(0, 1, 1), log.release_cycles[-1], mark)
    assert env.event_info["stale"] == [tuser(0, 1, 1)]
    assert int(dut.stale_count_o.value) == 1
    assert env.valid_slots() == {regions[2][0] + 5}
    await check_slot(env, regions[2][0] + 5, behind)

    # A newer CCE of one region behind a current CCE of another, released by FORCE.
    first = random_llrs(env.rng)
    second = random_llrs(env.rng)
    env.source.send_nowait(make_frame(first, 3, 0, 0))
    env.source.send_nowait(make_frame(second, 1, 4, 1))
    await ClockCycles(dut.clk_i, 60)
    await ReadOnly()
    require_held(env, log, tuser(1, 4, 1), HOLD_NEWER)
    assert env.slot_valid(regions[3][0])
    await RisingEdge(dut.clk_i)
    await env.pulse(dut.force_release_i, 1)
    await env.drain()
    require_released(log, tuser(1, 4, 1), log.release_cycles[-1])
    assert env.valid_slots() == {regions[2][0] + 5, regions[3][0], regions[1][0] + 4}
    await check_slot(env, regions[1][0] + 4, second)
    await check_slot(env, regions[3][0], first)

    # Nothing competes for the array here, so a CCE once started is taken beat after beat,
    # except behind the second beat of a held CCE.
    held = {tuser(0, 0, 1), tuser(0, 1, 1), tuser(1, 4, 1)}
    gaps = [gap for gap in log.stalls_inside_cces()
            if not (gap[0] in held and gap[1] == SLICE_BEATS)]
    assert not gaps, gaps
    assert not env.events["malformed"]


@cocotb.test()
async def cut_cce_after_engine_reset(dut):
    """Beats waiting in the port's slice at the engine soft reset enter the ingest after it. The
    rest of a CCE cut by the reset is one malformed CCE, never held, and a held CCE keeps its
    first beats and is decided against the advanced counter."""
    env = Env(dut, 23)
    regions = default_regions()
    await env.start(regions)
    base = regions[0][0]

    async def engine_reset():
        # Advance, clamp from the next edge, the engine reset two edges later, as the host's
        # sequencer gives them.
        await env.pulse(dut.occasion_advance_i)
        dut.clamp_i.value = 1
        await ClockCycles(dut.clk_i, 2)
        dut.engine_rst_ni.value = 0
        await ClockCycles(dut.clk_i, 16)
        await ReadOnly()
        assert int(dut.s_axis_llr_tready.value) == 0
        assert int(dut.hold_reason_o.value) == HOLD_RESET
        await RisingEdge(dut.clk_i)
        dut.engine_rst_ni.value = 1
        await ClockCycles(dut.clk_i, 4)
        dut.clamp_i.value = 0
        await env.wait_ready()

    # An older CCE (difference 8 from the counter 8) is cut after its fifth beat. Its rest has a
    # newer tag once the counter advances, but it must not be held.
    for _ in range(8):
        await env.pulse(dut.release_i, 0)
        await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 2)
    assert env.occasion(0) == 8
    cut = frame_beats(random_llrs(env.rng), 0, 2, 0)
    log = BeatLog(dut)
    driven = await drive_beats(dut, cut[:5], lambda: False)
    assert driven == 5
    await engine_reset()
    assert env.occasion(0) == 9
    after = random_llrs(env.rng)
    driver = cocotb.start_soon(drive_beats(dut, cut[driven:], lambda: False))
    await driver
    await env.source.send(make_frame(after, 0, 3, 9))
    await env.drain()
    assert env.event_info["malformed"] == [(tuser(0, 2, 0), BEATS - driven)], \
        env.event_info["malformed"]
    assert env.events["malformed"][0][2] & REASON_COUNT
    assert not env.events["stale"]
    assert env.valid_slots() == {base + 3}
    await check_slot(env, base + 3, after)
    await require_unwritten(env, base + 2)

    # A CCE held with its first two beats in the slice is decided after the reset against the
    # advanced counter, and is then current and written whole.
    assert env.occasion(1) == 1
    held = random_llrs(env.rng)
    env.source.send_nowait(make_frame(held, 1, 6, 2))
    await ClockCycles(dut.clk_i, 40)
    await ReadOnly()
    assert len(log.cycles_of(tuser(1, 6, 2))) == SLICE_BEATS
    assert int(dut.hold_reason_o.value) == HOLD_NEWER
    await RisingEdge(dut.clk_i)
    await engine_reset()
    await env.drain()
    assert env.occasion(1) == 2
    assert len(log.cycles_of(tuser(1, 6, 2))) == BEATS
    assert env.valid_slots() == {regions[1][0] + 6}
    await check_slot(env, regions[1][0] + 6, held)
    assert len(env.event_info["malformed"]) == 1 and not env.events["stale"]


@cocotb.test()
async def range_malformed_any_tag(dut):
    """CCEs at or above CCE_COUNT, of a region with CCE_COUNT 0 or of one flagged as overlapping
    are malformed whatever their tag: taken to tlast with no hold-off, counted and logged as
    malformed, never as stale."""
    env = Env(dut, 18)
    quarter = SLOTS // 4
    regions = [(0, quarter), (quarter, 0), (2 * quarter, quarter), (3 * quarter, quarter)]
    await env.start(regions)
    dut.region_legal_i.value = legal_mask(regions) & ~(1 << 3)
    log = BeatLog(dut)
    for _ in range(3):
        for region in (1, 3):
            await env.pulse(dut.release_i, region)
            await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 2)
    assert [env.occasion(r) for r in range(4)] == [0, 3, 0, 3]

    # Current, newer by 1 and 7, older by 1 and 8, back to back.
    cases = []
    for region, cces in ((1, range(5)), (3, range(5)), (0, range(quarter, quarter + 5))):
        current = env.occasion(region)
        for cce, step in zip(cces, (0, 1, 7, -1, -8)):
            cases.append((region, cce, (current + step) & 0xF))
    for region, cce, tag in cases:
        env.source.send_nowait(make_frame(random_llrs(env.rng), region, cce, tag))
    good = random_llrs(env.rng)
    env.source.send_nowait(make_frame(good, 0, 6, 0))
    # A CCE held off here would stop the stream, so the wait is bounded.
    count = await with_timeout(counts_after_stream(env, "malformed_count_o"), 20000, "ns")
    assert count == len(cases), f"malformed count {count} one clock after the stream"
    await env.drain()
    assert env.event_info["malformed"] == [(tuser(r, c, t), BEATS) for r, c, t in cases]
    assert [(r, c) for r, c, _ in env.events["malformed"]] == [(r, c) for r, c, _ in cases]
    assert not env.events["stale"] and int(dut.stale_count_o.value) == 0
    assert env.valid_slots() == {6}
    await check_slot(env, 6, good)
    assert all(len(log.cycles_of(tuser(r, c, t))) == BEATS for r, c, t in cases)
    assert [env.occasion(r) for r in range(4)] == [0, 3, 0, 3]


@cocotb.test()
async def current_cces_full_rate(dut):
    """CCEs of the current occasions, each above the indices already taken in its region and
    occasion, are taken at one beat a cycle across regions and across a release."""
    env = Env(dut, 19)
    regions = default_regions()
    await env.start(regions)
    log = BeatLog(dut)
    counts = [count for _, count in regions]
    sent = {}
    # Regions interleave, each in increasing CCE order with gaps.
    order = []
    for step in range(max(counts) // 2):
        for region in range(4):
            cce = 2 * step + (region & 1)
            if cce < counts[region]:
                order.append((region, cce))
    for region, cce in order:
        llrs = random_llrs(env.rng)
        sent[regions[region][0] + cce] = llrs
        env.source.send_nowait(make_frame(llrs, region, cce, 0))
    await with_timeout(env.source.wait(), 20000, "ns")
    assert not log.waits, f"{len(log.waits)} cycles with tready low, first {log.waits[:3]}"
    await env.drain()
    assert env.valid_slots() == set(sent)
    for slot in env.rng.sample(sorted(sent), 6):
        await check_slot(env, slot, sent[slot])

    # The next occasion of a released region starts again from any index.
    await env.pulse(dut.release_i, 2)
    await ClockCycles(dut.clk_i, 2)
    waits = len(log.waits)
    again = {}
    for cce in (1, 3, 4, 9):
        llrs = random_llrs(env.rng)
        again[regions[2][0] + cce] = llrs
        env.source.send_nowait(make_frame(llrs, 2, cce, 1))
    await with_timeout(env.source.wait(), 2000, "ns")
    assert len(log.waits) == waits, f"tready low after the release: {log.waits[waits:]}"
    await env.drain()
    assert env.valid_slots() == (set(sent) - {regions[2][0] + c for c in range(counts[2])}) | \
        set(again)

    # Out of order and after other indices, a CCE may wait for the lookup but is never held.
    late = {}
    for cce in (0, 2, 8, 5):
        llrs = random_llrs(env.rng)
        late[regions[2][0] + cce] = llrs
        env.source.send_nowait(make_frame(llrs, 2, cce, 1))
    await env.drain(limit=400)
    for slot, llrs in {**again, **late}.items():
        await check_slot(env, slot, llrs)
    assert not env.events["malformed"] and not env.events["stale"]


async def send_around(env, cases, good_region, good):
    """Sends the CCEs of cases, each behind a good CCE of another region, with no gap."""
    items = []
    for index, case in enumerate(cases):
        items.append((good_region, index, 0))
        items.append(case)
    items.append((good_region, len(cases), 0))
    for region, cce, tag in items:
        llrs = good[cce] if region == good_region else random_llrs(env.rng)
        env.source.send_nowait(make_frame(llrs, region, cce, tag))
    # A CCE held off here would stop the stream, so the wait is bounded.
    return await with_timeout(counts_after_stream(env, "malformed_count_o"), 20000, "ns")


async def require_unwritten(env, slot, words=None):
    got = await env.read_slot(slot)
    want = [(w, 0) for w in words] if words else [(0, 0)] * BEATS
    assert got == want, f"slot {slot} written: {got}"


@cocotb.test()
async def illegal_region_any_tag(dut):
    """Every CCE of a region inside the buffer whose legal flag is clear (as for an illegal
    DURATION, SHIFT_INDEX or interleaver field) is malformed whatever its tag: taken to tlast
    with no hold-off, counted and logged as malformed, never as stale, and no word is written."""
    env = Env(dut, 20)
    regions = default_regions()
    await env.start(regions)
    log = BeatLog(dut)
    base = regions[1][0]
    good_base = regions[0][0]

    # A FORCE leaves the CCE of occasion 0 in the array but not valid.
    kept = random_llrs(env.rng)
    await env.source.send(make_frame(kept, 1, 2, 0))
    await env.drain()
    assert env.valid_slots() == {base + 2}
    await env.pulse(dut.force_release_i, 1)
    await ClockCycles(dut.clk_i, 2)
    assert not env.valid_slots() and env.occasion(1) == 1

    dut.region_legal_i.value = legal_mask(regions) & ~(1 << 1)
    await ClockCycles(dut.clk_i, 2)
    # Current on the kept slot, newer by 1 and 7, older by 1 and 8, and current again.
    cases = [(1, cce, (1 + step) & 0xF)
             for cce, step in ((2, 0), (3, 1), (4, 7), (5, -1), (6, -8), (7, 0))]
    good = {cce: random_llrs(env.rng) for cce in range(len(cases) + 1)}
    count = await send_around(env, cases, 0, good)
    assert count == len(cases), f"malformed count {count} one clock after the stream"
    await env.drain()
    assert env.event_info["malformed"] == [(tuser(r, c, t), BEATS) for r, c, t in cases]
    assert [(r, c) for r, c, _ in env.events["malformed"]] == [(r, c) for r, c, _ in cases]
    assert not env.events["stale"] and int(dut.stale_count_o.value) == 0
    assert all(len(log.cycles_of(tuser(r, c, t))) == BEATS for r, c, t in cases)
    assert env.valid_slots() == {good_base + cce for cce in good}
    assert env.occasion(1) == 1
    await require_unwritten(env, base + 2, expected_words(kept))
    for cce in range(3, 8):
        await require_unwritten(env, base + cce)
    for cce in (0, len(cases)):
        await check_slot(env, good_base + cce, good[cce])

    # With the flag set again the region takes its current CCEs.
    dut.region_legal_i.value = legal_mask(regions)
    await ClockCycles(dut.clk_i, 2)
    again = random_llrs(env.rng)
    await env.source.send(make_frame(again, 1, 2, 1))
    await env.drain()
    assert base + 2 in env.valid_slots()
    assert len(env.events["malformed"]) == len(cases)
    await check_slot(env, base + 2, again)


@cocotb.test()
async def past_end_region_malformed(dut):
    """A region whose slot range runs past the end of the buffer is illegal, so its CCEs on
    slots inside the buffer are malformed whatever their tag, like those beyond the end, and
    none of them writes a word."""
    env = Env(dut, 21)
    quarter = SLOTS // 4
    regions = [(0, quarter), (SLOTS - 4, 8), (quarter, quarter), (2 * quarter, quarter)]
    assert legal_mask(regions) == 0b1101
    await env.start(regions)
    log = BeatLog(dut)
    cases = [(1, 0, 0), (1, 1, 1), (1, 3, 0), (1, 2, 15), (1, 5, 0), (1, 6, 3), (1, 1, 0)]
    good = {cce: random_llrs(env.rng) for cce in range(len(cases) + 1)}
    count = await send_around(env, cases, 2, good)
    assert count == len(cases), f"malformed count {count} one clock after the stream"
    await env.drain()
    assert env.event_info["malformed"] == [(tuser(r, c, t), BEATS) for r, c, t in cases]
    assert not env.events["stale"] and int(dut.stale_count_o.value) == 0
    assert len(log.taken) == 2 * BEATS * len(cases) + BEATS
    assert env.valid_slots() == {quarter + cce for cce in good}
    for slot in range(SLOTS - 4, SLOTS):
        await require_unwritten(env, slot)
    assert [env.occasion(r) for r in range(4)] == [0, 0, 0, 0]


async def drive_cce(dut, beats, on_beat):
    """Drives one CCE beat by beat. on_beat(index) runs as beat index is first offered, and the
    number of cycles each beat waited is returned."""
    waits = []
    for index, (data, keep, last, user) in enumerate(beats):
        on_beat(index)
        waited = 0
        while True:
            dut.s_axis_llr_tvalid.value = 1
            dut.s_axis_llr_tdata.value = data
            dut.s_axis_llr_tkeep.value = keep
            dut.s_axis_llr_tlast.value = last
            dut.s_axis_llr_tuser.value = user
            await ReadOnly()
            taken = int(dut.s_axis_llr_tready.value)
            await RisingEdge(dut.clk_i)
            if taken:
                break
            waited += 1
        waits.append(waited)
    dut.s_axis_llr_tvalid.value = 0
    return waits


@cocotb.test()
async def legal_flag_from_its_cycle(dut):
    """The legal flag decides for a CCE whose first beat is transferred in the cycle the flag
    changes or later. A CCE whose first beat was transferred the cycle before is written."""
    env = Env(dut, 22)
    regions = default_regions()
    await env.start(regions)
    legal = legal_mask(regions)
    base = regions[3][0]

    def clear_at(beat):
        def action(index):
            if index == beat:
                dut.region_legal_i.value = legal & ~(1 << 3)
        return action

    # The flag clears in the cycle after the first beat.
    first = random_llrs(env.rng)
    waits = await drive_cce(dut, frame_beats(first, 3, 4, 0), clear_at(1))
    assert waits[0] == 0, f"first beat waited {waits[0]} cycles"
    await ClockCycles(dut.clk_i, 10)
    assert env.valid_slots() == {base + 4} and not env.events["malformed"]
    await check_slot(env, base + 4, first)

    # A FORCE clears the slot, so the flag change leaves no valid slot behind.
    dut.region_legal_i.value = legal
    await env.pulse(dut.force_release_i, 3)
    await ClockCycles(dut.clk_i, 4)
    assert not env.valid_slots()

    # The flag clears in the cycle of the first beat.
    second = random_llrs(env.rng)
    waits = await drive_cce(dut, frame_beats(second, 3, 5, 1), clear_at(0))
    assert waits[0] == 0, f"first beat waited {waits[0]} cycles"
    await ClockCycles(dut.clk_i, 10)
    assert not env.valid_slots()
    assert env.event_info["malformed"] == [(tuser(3, 5, 1), BEATS)]
    assert not env.events["stale"]
    await require_unwritten(env, base + 5)
