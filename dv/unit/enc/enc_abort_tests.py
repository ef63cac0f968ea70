from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from enc_tests import EncBench

from gsk_model import encoder

# Abort start relative to the cycle of the job handshake, and the cycles it is held
OFFSETS = range(-6, 5)
LENGTHS = (1, 6)

# (A, E, mode, coded-bit interleaving) of the job at the hand-over
KINDS = {
    "crc6": (16, 100, encoder.UPLINK, 1),
    "crc11": (40, 300, encoder.UPLINK, 0),
    "crc24c": (40, 432, encoder.LOOPBACK, 0),
}

# Busy job of one payload beat, so that its read is one burst
BUSY_JOB = (100, 400, encoder.UPLINK, 0)

# Job held open on the stream, 32 beats
STREAM_JOB = (40, 2000, encoder.UPLINK, 0)

SECTION_ABORT = "interface specification, Abort and re-enable and Where requests meet"
SECTION_STREAM = "interface specification, Codeword stream"


@dataclass
class Case:
    scenario: str
    kind: str
    ring: int
    offset: int
    length: int
    target: object
    start: int
    end: int

    def label(self):
        return (f"{self.scenario} {self.kind} ring {self.ring}: abort for {self.length} "
                f"cycle(s) from {self.offset:+d} around the handshake of tag "
                f"{self.target.tag:#x}")


class AbortBench(EncBench):
    """Encoder bench with ring-abort windows and job offers placed on bench cycles."""

    def __init__(self, dut, seed, busy):
        super().__init__(dut, seed, busy)
        self.windows = []  # (ring, first cycle, last cycle)
        self.offer_at = None
        self.cases = []

    def _drive(self):
        upcoming = self.cycle + 1
        if self.offer_at is not None:
            self.hold_jobs = upcoming < self.offer_at
        level = 0
        for ring, first, last in self.windows:
            if first <= upcoming <= last:
                level |= 1 << ring
        self.dut.ring_abort_i.value = level
        super()._drive()

    def make(self, shape, ring):
        a, e, mode, interleave = shape
        rnti = int(self.rng.integers(0, 1 << 16)) if mode == encoder.LOOPBACK else 0
        return self.job(a, e, mode, interleave, rnti, ring=ring)

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk_i)

    async def accepted(self, job, limit):
        for _ in range(limit):
            if job.accepted is not None:
                return True
            await RisingEdge(self.dut.clk_i)
        self.failures.append((f"handshake of tag {job.tag:#x}", f"within {limit} cycles",
                              "never"))
        return False

    async def settle(self, limit):
        """Every job completed, every good job's packet closed and no packet open."""
        for _ in range(limit):
            closed, current = self.packets()
            tags = {packet[0][3] & 0xFFFF for packet in closed}
            good = all(job.tag in tags for job in self.jobs if job.expect == "OK")
            if not self.queue and len(self.done) >= len(self.jobs) and not current and good:
                await ClockCycles(self.dut.clk_i, 4)
                return True
            await RisingEdge(self.dut.clk_i)
        self.failures.append(("encoder after the case", f"quiet within {limit} cycles",
                              f"{len(self.done)} of {len(self.jobs) + len(self.queue)} "
                              "completions"))
        return False

    def offer_case(self, state, kind, ring, offset, length):
        """A job offered 10 cycles from now, with its ring's abort planned at offset for length
        cycles from the planned handshake."""
        offer = self.cycle + 10 - min(OFFSETS)
        target = self.make(KINDS[kind], ring)
        case = Case(state, kind, ring, offset, length, target, offer + offset,
                    offer + offset + length - 1)
        self.windows.append((ring, case.start, case.end))
        self.offer_at = offer
        self.submit([target])
        return case

    def decide(self, case):
        """The job is aborted when its ring's abort is seen at or after its handshake."""
        target = case.target
        achieved = case.start - target.accepted
        if achieved != case.offset:
            self.failures.append((case.label(), f"abort start at offset {case.offset:+d}",
                                  f"offset {achieved:+d}"))
        target.expect = "JOB_ABORTED" if case.end >= target.accepted else "OK"
        self.cases.append(case)

    def check_cases(self):
        """An aborted job at the hand-over or just after it never sends a beat."""
        for case in self.cases:
            target = case.target
            if target.expect != "JOB_ABORTED":
                continue
            beats = [beat for beat in self.beats if beat[4] & 0xFFFF == target.tag]
            if beats:
                self.failures.append((case.label(),
                                      f"no beat, first beat never valid ({SECTION_ABORT})",
                                      f"{len(beats)} beats from cycle {beats[0][0]}"))
        if self.logs:
            self.failures.append(("error-log events", "none", self.logs))
        hits = {(case.kind, case.length, case.ring) for case in self.cases
                if case.start <= case.target.accepted <= case.end}
        want = {(kind, length, ring) for kind in KINDS for length in LENGTHS for ring in (0, 1)}
        if hits != want:
            self.failures.append(("cover: abort high in the handshake cycle",
                                  sorted(want), sorted(hits)))
        self.figures["cases"] = len(self.cases)
        self.figures["aborted"] = sum(case.target.expect == "JOB_ABORTED"
                                      for case in self.cases)
        self.figures["at_handshake"] = sum(case.start <= case.target.accepted <= case.end
                                           for case in self.cases)


async def abort_bench(dut, seed, busy):
    bench = AbortBench(dut, seed, busy)
    bench.axi_backpressure(seed, busy)
    await bench.start()
    await ClockCycles(dut.clk_i, 4)
    return bench


def sweep():
    for kind in KINDS:
        for length in LENGTHS:
            for offset in OFFSETS:
                for ring in (0, 1):
                    yield kind, length, offset, ring


async def next_job(bench, case, limit):
    """After the abort ends, the next job of the ring runs and is checked against the model."""
    await bench.until(case.end + 1)
    bench.offer_at = None
    bench.submit([bench.make(KINDS[case.kind], case.ring)])
    return await bench.settle(limit)


# IDLE ENCODER
@cocotb.test()
async def abort_at_handover_idle(dut):
    """Ring abort around the hand-over of a job to an idle encoder, then the next job."""
    bench = await abort_bench(dut, 21, busy=0.3)
    limit = 20_000
    for kind, length, offset, ring in sweep():
        case = bench.offer_case("idle", kind, ring, offset, length)
        if not await bench.accepted(case.target, limit):
            break
        bench.decide(case)
        if not await next_job(bench, case, limit):
            break
    bench.check_cases()
    bench.finish()


# BUSY ENCODER
@cocotb.test()
async def abort_at_handover_busy(dut):
    """The job waits at the port while the other ring's job holds the front end.

    Stalls are off, so the wait is the same in every case. A first run without an abort
    measures it, and every case checks that its abort landed on the planned offset.
    """
    bench = await abort_bench(dut, 22, busy=0.0)
    limit = 20_000
    busy = bench.make(BUSY_JOB, 1)
    probe = bench.make(KINDS["crc11"], 0)
    bench.submit([busy, probe])
    if not await bench.settle(limit):
        bench.finish()
        return
    wait = probe.accepted - busy.accepted
    bench.figures["handshake_wait"] = wait
    if wait <= 10 - min(OFFSETS):
        bench.failures.append(("wait of a job behind the busy job", "over 16 cycles", wait))
        bench.finish()
        return
    for kind, length, offset, ring in sweep():
        offer = bench.cycle + 4
        handshake = offer + wait
        ahead = bench.make(BUSY_JOB, 1 - ring)
        target = bench.make(KINDS[kind], ring)
        case = Case("busy", kind, ring, offset, length, target, handshake + offset,
                    handshake + offset + length - 1)
        bench.windows.append((ring, case.start, case.end))
        bench.offer_at = offer
        bench.submit([ahead, target])
        if not await bench.accepted(target, limit):
            break
        if ahead.accepted != offer:
            bench.failures.append((case.label(), f"busy job taken at cycle {offer}",
                                   ahead.accepted))
        bench.decide(case)
        if not await next_job(bench, case, limit):
            break
    bench.check_cases()
    bench.finish()


# STREAMING ENCODER
@cocotb.test()
async def abort_at_handover_streaming(dut):
    """A job of the same ring streams with tready low while the next one is handed over."""
    bench = await abort_bench(dut, 23, busy=0.3)
    limit = 20_000
    for kind, length, offset, ring in sweep():
        ahead = bench.make(STREAM_JOB, ring)
        ahead.expect = "JOB_ABORTED"
        bench.submit([ahead])
        for _ in range(limit):
            if sum(beat[4] & 0xFFFF == ahead.tag for beat in bench.beats) >= 2:
                break
            await RisingEdge(dut.clk_i)
        else:
            bench.failures.append(("streaming job", "two beats sent", "fewer"))
            break
        bench.hold_tready = True
        await ClockCycles(dut.clk_i, 4)
        case = bench.offer_case("streaming", kind, ring, offset, length)
        if not await bench.accepted(case.target, limit):
            break
        bench.decide(case)
        await bench.until(case.end + 4)
        valid_beat = sum(beat[4] & 0xFFFF == ahead.tag and beat[0] < case.start
                         for beat in bench.beats)
        bench.hold_tready = False
        if not await next_job(bench, case, limit):
            break
        want = encoder.aborted_packet(ahead.bits, ahead.tag, valid_beat)
        seen = [beat[1:] for beat in bench.beats if beat[4] & 0xFFFF == ahead.tag]
        if seen != want:
            bench.failures.append((
                f"{case.label()}, streaming tag {ahead.tag:#x} with beat {valid_beat} valid",
                f"{valid_beat + 1} beats and the abort beat ({SECTION_STREAM})",
                f"{len(seen)} beats, last {seen[-1] if seen else None}"))
    bench.check_cases()
    bench.finish()
