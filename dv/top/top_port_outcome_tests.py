import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from gsk_tb import model
from gsk_tb.stream_port import BEATS_PER_CCE, cce_beats, stream_user
from gsk_tb.top_env import NORMAL, URGENT, ring_mask
from top_ingest_tests import BUFFER, NEWER, NONE, RESET, VALID_SLOT, IngestTest
from top_stream_tests import LOG_MALFORMED_CCE, LOG_STALE_CCE, SOURCE_INGEST

Candidate = model.blind.Candidate
Region = model.coreset.Region

RACE_CCE = 3  # CCE whose last beat meets the release
SPARE_CCE = 6  # CCE of the waiting job, never sent
TAKE_LIMIT = 2_000  # cycles a beat that must not be held may wait
SETTLE = 300  # cycles for a posted job to reach its scheduler slot
DRAIN_CYCLES = 8  # cycles after the last transfer by which the slice is empty
LOG_ECC_UNCORRECTABLE = 0x42
LAST_CODE_BIT = 103  # ECC_INJECT.BIT of the overall parity bit
WORDS_PER_SLOT = 8
STREAM_REGION = 0  # 16 CCEs from slot 0
SCRUB_REGION = 1  # 8 CCEs from the middle slot of the buffer
SETTLE_BEATS = 20  # cycles for taken beats to reach the buffer


def clock():
    return cocotb.top.clk_i


class PortOutcomeTest(IngestTest):
    """Ingest test without random backpressure, so that the latencies the tests calibrate
    stay the same from one round to the next."""

    backpressure = False

    def check_phase(self):
        self.figures["cycles"] = self.bench.cycle
        super().check_phase()

    async def timed_start(self):
        """Waits for a rising edge and returns the cycle, the reference of every latency."""
        await RisingEdge(clock())
        return self.bench.cycle

    async def write_latency(self):
        """Cycles from a write called at timed_start to the edge that takes it."""
        value = await self.bench.regs.read("SCRUB_INTERVAL")
        called = await self.timed_start()
        taken, _ = await self.trace.write("SCRUB_INTERVAL", value)
        return taken - called

    async def counts(self):
        regs = self.bench.regs
        return dict(malformed=await regs.read("CNT_MALFORMED_CCE"),
                    stale=await regs.read("CNT_STALE_CCE"))


# CCE MEETS A RELEASE
class ReleaseRaceTest(PortOutcomeTest):
    """Region 0 on the urgent ring. In every round CCE 3 of the current occasion n is sent
    at one beat a cycle up to its sixth beat, and its last beat is offered so that it
    enters the ingest a set number of cycles before or after the release of n. The CCE
    must be discarded as stale exactly when its last beat enters after c, the last cycle
    before REGION_OCCASION holds n + 1, with one STALE_CCE entry, and must leave no valid
    bit. A fresh CCE 3 of occasion n + 1 must therefore pass at one beat a cycle, and the
    job of n + 1 on it must decode as the model says."""

    targets = range(-3, 4)
    required = (-1, 0, 1)

    async def body(self):
        self.setup = (await self.program({0: Region(8)}, ring_mask(URGENT)))[0]
        self.latency = await self.write_latency()
        self.outcomes = []
        await self.calibrate()
        for target in self.targets:
            if not await self.round(target):
                return
        self.require_coverage()
        self.figures.update(write_latency=self.latency, rounds=self.outcomes)

    async def calibrate(self):
        pass

    async def first_beats(self, beats):
        """Sends all but the last beat; returns the driver's latency to the first transfer."""
        start = len(self.bench.llr_beats)
        called = await self.timed_start()
        taken = await self.driver.send(beats[:-1], TAKE_LIMIT)
        cycles = self.transfer_cycles(start)
        if taken != len(beats) - 1:
            raise TimeoutError(f"CCE {RACE_CCE} held at its first beats: {cycles}")
        self.require_full_rate(f"CCE {RACE_CCE} up to its last beat", cycles)
        return cycles[0] - called

    async def round(self, target):
        bench = self.bench
        self.block.settle()
        occasion = self.block.regions[0].counter
        aim = "well after" if target is None else f"{target} cycles from"
        label = f"CCE {RACE_CCE} of occasion {occasion} aimed {aim} the release"
        beats = cce_beats(0, RACE_CCE, occasion, self.random_llrs())
        before = await self.counts()
        await self.prepare(occasion)
        driver_latency = await self.first_beats(beats)

        start = len(bench.llr_beats)
        release = await self.meet(occasion, beats[-1], target, driver_latency)
        cycles = self.transfer_cycles(start)
        if len(cycles) != 1:
            self.failures.append((label, "the last beat taken", cycles))
            return False
        entered = cycles[0] + 1
        stale = self.stale_rule(entered, release)

        after = await self.counts()
        seen = {key: after[key] - before[key] for key in after}
        log = await self.pop_log()
        user = stream_user(0, RACE_CCE, occasion)
        if stale is not None:
            want = dict(malformed=0, stale=int(stale))
            want_log = [(LOG_STALE_CCE, SOURCE_INGEST, user)] if stale else []
            if seen != want or log != want_log:
                self.failures.append((f"{label}: last beat enters in cycle {entered}, "
                                      f"release {release}", (want, want_log), (seen, log)))
        elif (seen, log) not in ((dict(malformed=0, stale=0), []),
                                 (dict(malformed=0, stale=1),
                                  [(LOG_STALE_CCE, SOURCE_INGEST, user)])):
            self.failures.append((f"{label}: last beat enters in cycle {entered}, release "
                                  f"{release}", "stale with its log entry, or nothing",
                                  (seen, log)))
        self.outcomes.append(dict(target=target, entered=entered, release=release,
                                  stale=seen["stale"]))
        return await self.next_occasion(label, occasion + 1)

    async def next_occasion(self, label, occasion):
        """A fresh CCE 3 of the next occasion must not find its slot valid, and the job of
        the next occasion decodes its LLRs."""
        bench = self.bench
        self.transmit(self.setup, occasion, [Candidate(RACE_CCE, 1)])
        fresh = self.beats(self.items(0, occasion, [RACE_CCE]))
        start = len(bench.llr_beats)
        taken = await self.driver.send(fresh, TAKE_LIMIT)
        cycles = self.transfer_cycles(start)
        if taken != len(fresh):
            self.failures.append((f"{label}: CCE {RACE_CCE} of occasion {occasion}",
                                  "taken without a hold", f"{taken} beats, STATUS "
                                  f"{self.hold_of(await self.status())}"))
            return False
        self.require_full_rate(f"{label}: CCE {RACE_CCE} of occasion {occasion}", cycles)
        await self.post_all([(URGENT, self.spec(self.setup, occasion,
                                                [Candidate(RACE_CCE, 1)]))])
        if not await self.require_done(f"{label}: job of occasion {occasion}"):
            return False
        self.check()
        await self.require_counters(label)
        return True


class ForceRaceTest(ReleaseRaceTest):
    """The release is a FORCE of occasion n, written while a job of n waits for CCE 6,
    which is never sent. The write is taken on edge w and the FORCE releases on edge w + 1,
    so c, the cycle of the release, is the cycle that ends with edge w + 1. The CCE is
    stale exactly when its last beat enters after c, and one that enters in c sets no valid
    bit. The last beat enters 3 cycles before c to 3 cycles after it, and c - 1, c and
    c + 1 must be hit. The waiting job's candidate reads WITHDRAWN.

    REGION_OCCASION is read once a round, concurrently with the FORCE write, with its AR
    handshake on an edge from w to w + 2 in turn. A read on w or on w + 1, the edge of the
    release, must return n, and a read on w + 2 must return n + 1. Each of the three edges
    must be hit."""

    targets = range(-2, 5)  # last beat entering this many cycles after edge w
    read_offsets = (0, 1, 2)  # AR edges of REGION_OCCASION reads from edge w

    async def calibrate(self):
        called = await self.timed_start()
        cycle, _ = await self.trace.read("OCCASION", region=0)
        self.read_latency = cycle - called
        self.occasion_reads = []

    async def prepare(self, occasion):
        await self.post_all([(URGENT, self.spec(self.setup, occasion,
                                                [Candidate(SPARE_CCE, 1)]))])
        await ClockCycles(clock(), SETTLE)

    async def meet(self, occasion, beat, target, driver_latency):
        """The last beat enters target cycles after the FORCE write is taken (negative:
        before). Returns c."""
        idle = target - 1 - driver_latency + self.latency
        delay = max(0, -idle)
        beat = dict(beat, idle=max(0, idle))
        offset = self.read_offsets[len(self.occasion_reads) % len(self.read_offsets)]
        self.block.settle()
        start = await self.timed_start()
        aim = start + delay + self.latency + offset
        reading = cocotb.start_soon(self.read_occasion(aim - self.read_latency - start))
        driven = self.drive([beat])
        if delay:
            await ClockCycles(clock(), delay)
        taken, _ = await self.trace.write("RELEASE", self.bench.map.encode(
            "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=0)
        self.block.force(0, occasion)
        await driven
        cycle, value = await reading
        self.check_occasion_read(occasion, taken, cycle, value)
        return taken + 1

    async def read_occasion(self, wait):
        if wait > 0:
            await ClockCycles(clock(), wait)
        return await self.trace.read("OCCASION", region=0)

    def check_occasion_read(self, occasion, taken, cycle, value):
        """Edge w + 1 is the edge of the release, so a read on it or earlier returns n and
        a read on a later edge n + 1."""
        want = (occasion + int(cycle > taken + 1)) & 0xFF
        self.occasion_reads.append(dict(offset=cycle - taken, value=value, want=want))
        if value != want:
            self.failures.append((f"REGION_OCCASION with AR on edge {cycle}, FORCE of "
                                  f"occasion {occasion} taken on edge {taken}", want, value))

    def stale_rule(self, entered, release):
        return entered > release

    def require_coverage(self):
        seen = {entry["entered"] - entry["release"] for entry in self.outcomes}
        missing = [offset for offset in self.required if offset not in seen]
        if missing:
            self.failures.append(("FORCE sweep", f"last beats entering at offsets "
                                  f"{list(self.required)} from the cycle of the release",
                                  sorted(seen)))
        reads = {entry["offset"] for entry in self.occasion_reads}
        missing = [offset for offset in self.read_offsets if offset not in reads]
        if missing:
            self.failures.append(("FORCE sweep", "REGION_OCCASION reads with AR on edges "
                                  f"{list(self.read_offsets)} from the write edge",
                                  sorted(reads)))
        self.figures.update(occasion_reads=self.occasion_reads)


class ClosingRaceTest(ReleaseRaceTest):
    """The release follows the doorbell of an empty closing job of n. The ports show its
    edge only through REGION_OCCASION, which is read back to back across it. A read on the
    edge of the release still returns n and a read on a later edge n + 1, so c, the cycle
    that ends with that edge, lies from the last read of n to one cycle before the first
    read of n + 1. The CCE
    must be counted stale when its last beat enters after that range, must not be when it
    enters before it, and may be either way inside it. A first round with the last beat
    well after the release finds the doorbell's latency, and the sweep then runs around
    it. Both required outcomes must occur."""

    targets = range(-7, 8)

    async def calibrate(self):
        self.release_latency = None
        await self.round(None)

    async def prepare(self, occasion):
        self.closing_job = self.closing(self.setup, occasion)
        self.post(URGENT, self.closing_job)

    async def meet(self, occasion, beat, target, driver_latency):
        if target is None:
            idle = 400
        else:
            idle = target + self.release_latency - 1 - driver_latency + self.latency
        delay = max(0, -idle)
        beat = dict(beat, idle=max(0, idle))
        self.block.settle()
        self.counter_reads = []
        watching = cocotb.start_soon(self.watch_counter(occasion))
        await ClockCycles(clock(), 4)
        await self.timed_start()
        driven = self.drive([beat])
        if delay:
            await ClockCycles(clock(), delay)
        doorbell, _ = await self.trace.write("DESC_PROD", self.bench.rings[URGENT].prod,
                                             ring=URGENT)
        await watching
        await driven
        low, high = self.release_range(occasion)
        if target is None:
            self.release_latency = (low + high) // 2 - doorbell
            self.figures.update(release_after_doorbell=(low - doorbell, high - doorbell))
        return low, high

    async def watch_counter(self, occasion, limit=4_000):
        end = self.bench.cycle + limit
        while self.bench.cycle < end:
            cycle, value = await self.trace.read("OCCASION", region=0)
            self.counter_reads.append((cycle, value))
            if value != occasion & 0xFF:
                return
        raise TimeoutError(f"occasion {occasion} not released within {limit} cycles")

    def release_range(self, occasion):
        old = [cycle for cycle, value in self.counter_reads if value == occasion & 0xFF]
        new = [cycle for cycle, value in self.counter_reads if value != occasion & 0xFF]
        if not old or not new:
            raise ValueError(f"REGION_OCCASION not read on both sides of the release: "
                             f"{self.counter_reads[-4:]}")
        return old[-1], new[0] - 1

    def stale_rule(self, entered, release):
        low, high = release
        if entered < low:
            return False
        if entered > high:
            return True
        return None

    def require_coverage(self):
        before = [entry for entry in self.outcomes if entry["entered"] < entry["release"][0]]
        after = [entry for entry in self.outcomes if entry["entered"] > entry["release"][1]]
        if not before or not after:
            self.failures.append(("closing-job sweep", "last beats entering both before and "
                                  "after the release range",
                                  [(e["entered"], e["release"]) for e in self.outcomes]))


@pyuvm.test()
class test_top_port_cce_meets_force(ForceRaceTest):
    pass


@pyuvm.test()
class test_top_port_cce_meets_closing_job(ClosingRaceTest):
    pass


# STREAM UNDER RATE-RECOVERY READS
class RecoveryLoadTest(PortOutcomeTest):
    """Region 0 (16 CCEs, urgent ring) is written with no job running. Its job of seven
    candidates, AL16 down to AL4, is then posted while regions 1 and 2 (16 CCEs each,
    normal ring) are offered at one beat a cycle, so rate recovery reads the buffer while
    the stream writes it. Each round is run at the reset SCRUB_INTERVAL and at 0. Every
    job of the three regions must decode as the model says, and no CCE may be held off,
    malformed or stale."""

    intervals = (0x1000, 0)
    watch_status = False

    async def body(self):
        regions = {0: Region(16), 1: Region(16, base_slot=16), 2: Region(16, base_slot=32)}
        masks = {0: ring_mask(URGENT), 1: ring_mask(NORMAL), 2: ring_mask(NORMAL)}
        self.setups = await self.program(regions, masks)
        self.rounds = []
        for interval in self.intervals:
            await self.round(interval)
        self.figures.update(rounds=self.rounds)

    async def round(self, interval):
        bench = self.bench
        setups = self.setups
        self.block.settle()
        occasion = {index: self.block.regions[index].counter for index in setups}
        label = f"regions 1 and 2 under rate recovery, SCRUB_INTERVAL {interval:#x}"
        heavy = [Candidate(0, 16), Candidate(0, 8), Candidate(8, 8), Candidate(0, 4),
                 Candidate(4, 4), Candidate(8, 4), Candidate(12, 4)]
        self.transmit(setups[0], occasion[0], [Candidate(0, 8), Candidate(12, 4)])
        self.transmit(setups[1], occasion[1], [Candidate(0, 4), Candidate(8, 8)])
        self.transmit(setups[2], occasion[2], [Candidate(4, 4)])
        await bench.regs.write("SCRUB_INTERVAL", interval)
        before = await self.counts()

        written = await self.driver.send(self.beats(self.items(0, occasion[0])), TAKE_LIMIT)
        if written != 16 * BEATS_PER_CCE:
            raise TimeoutError(f"region 0 took {written} beats")
        self.post(URGENT, self.spec(setups[0], occasion[0], heavy))
        load = self.beats(self.items(1, occasion[1]) + self.items(2, occasion[2]))
        await ClockCycles(clock(), 20)
        start = len(bench.llr_beats)
        first_read = len(self.status_reads)
        driven = self.drive(load)
        await bench.doorbell(URGENT)
        if self.watch_status:
            while not driven.done():
                await self.status()
            for _ in range(6):
                await self.status()
        taken = await driven
        if taken != len(load):
            self.failures.append((label, "every beat taken", taken))
            return
        cycles = self.transfer_cycles(start)
        stalls = cycles[-1] - cycles[0] + 1 - len(cycles)
        result = dict(interval=interval, beats=len(cycles), span=cycles[-1] - cycles[0] + 1,
                      stalls=stalls)
        if stalls == 0:
            self.failures.append((f"{label}: stimulus", "the stream slowed by rate "
                                  "recovery at least once", "one beat a cycle throughout"))
        self.check_stream(label, cycles, result)
        if self.watch_status:
            self.check_status(label, cycles, self.status_reads[first_read:], result)
        self.rounds.append(result)

        await self.post_all([(NORMAL, self.spec(setups[1], occasion[1],
                                                [Candidate(0, 4), Candidate(8, 8)])),
                             (NORMAL, self.spec(setups[2], occasion[2],
                                                [Candidate(4, 4), Candidate(8, 8)]))])
        await self.require_done(label)
        self.check()
        await self.require_counters(label)
        after = await self.counts()
        seen = {key: after[key] - before[key] for key in after}
        if seen != dict(malformed=0, stale=0):
            self.failures.append((f"{label}: CNT_MALFORMED_CCE and CNT_STALE_CCE",
                                  "unchanged", seen))
        errors = [await bench.regs.read("CNT_ECC_CORRECTED"),
                  await bench.regs.read("CNT_ECC_UNCORRECTABLE")]
        if errors != [0, 0]:
            self.failures.append((f"{label}: ECC counters", [0, 0], errors))

    def check_stream(self, label, cycles, result):
        pass

    def check_status(self, label, cycles, reads, result):
        pass


@pyuvm.test()
class test_top_port_stream_rate_recovery(RecoveryLoadTest):
    """A write that waits for a rate-recovery read waits at most one cycle, so the stream
    keeps at least half its rate. Any k consecutive beats must be transferred within
    2 k - 1 cycles, one cycle more than exactly every second cycle, which the slice's
    registered tready can add."""

    def check_stream(self, label, cycles, result):
        worst = None
        lowest = None
        for index, cycle in enumerate(cycles):
            shifted = cycle - 2 * index
            if lowest is not None:
                excess = shifted - lowest[0]
                if worst is None or excess > worst[0]:
                    worst = (excess, lowest[1], index)
            if lowest is None or shifted < lowest[0]:
                lowest = (shifted, index)
        result["worst_excess"] = worst[0]
        if worst[0] > 1:
            first, last = worst[1], worst[2]
            self.failures.append((f"{label}: beats {first} to {last}",
                                  f"transferred within {2 * (last - first) + 1} cycles",
                                  f"{cycles[last] - cycles[first]} cycles"))


@pyuvm.test()
class test_top_port_stream_hold_buffer(RecoveryLoadTest):
    """STATUS is read back to back while the stream meets rate recovery. tready low in
    cycle a means that the slice is full in a. It can only have filled, or stayed full,
    if its head did not enter the ingest in cycle a - 1, so a read with its AR handshake
    in cycle a must return BUFFER. Every read during the stream returns NONE or BUFFER
    with the held tuser fields at 0, and every read up to the first transfer or from eight
    cycles after the last one returns NONE."""

    watch_status = True

    def check_status(self, label, cycles, reads, result):
        ready = self.trace.ready
        required = 0
        shown = 0
        for entry in reads:
            cycle = entry["cycle"]
            fields = (entry["region"], entry["cce"], entry["occasion"])
            shown += entry["hold"] == BUFFER
            if entry["hold"] not in (NONE, BUFFER) or fields != (0, 0, 0):
                self.failures.append((f"{label}: STATUS with AR in cycle {cycle}",
                                      "NONE or BUFFER with the tuser fields 0",
                                      self.hold_of(entry)))
            elif ready.get(cycle) == 0 and cycles[0] < cycle <= cycles[-1]:
                required += 1
                if entry["hold"] != BUFFER:
                    self.failures.append((f"{label}: STATUS with AR in cycle {cycle}, "
                                          "tready low in that cycle", "BUFFER",
                                          self.hold_of(entry)))
            elif (cycle <= cycles[0] or cycle >= cycles[-1] + DRAIN_CYCLES) \
                    and entry["hold"] != NONE:
                self.failures.append((f"{label}: STATUS with AR in cycle {cycle}, beats "
                                      f"in cycles {cycles[0]} to {cycles[-1]}", "NONE",
                                      self.hold_of(entry)))
        result.update(status_reads=len(reads), buffer_required=required, buffer_shown=shown)
        if not required:
            self.failures.append((f"{label}: stimulus", "a STATUS read in a cycle with "
                                  "tready low", "none"))


# HOLD REASONS ACROSS THE ENGINE SOFT RESET
@pyuvm.test()
class test_top_port_stream_hold_reset_edges(PortOutcomeTest):
    """A held first beat of region 1 (occasion n + 1's CCE 0, or a copy of occasion n's
    CCE 5) waits in the slice when ENGINE_RESET.START is taken on edge w, while STATUS is
    read back to back. The ingest takes no beat after edge 1, so reads with AR up to
    w + 2 return the hold with the beat's tuser fields and reads from w + 3 return RESET.
    The ingest takes beats again from cycle z, the first with BUFFER_INIT_BUSY clear,
    and tready rises in z + 1, so reads with AR up to z return RESET and reads from
    z + 1 return NONE, as the held beat enters in z and its CCE follows at one beat a
    cycle. The write is moved by one cycle a round until reads have fallen on w + 2,
    w + 3, z and z + 1 for both kinds. The newer CCE is written after the reset, and the
    copy is stale."""

    max_rounds = 6
    after_rise = 24

    async def body(self):
        self.setup = (await self.program({1: Region(8, base_slot=8)}))[1]
        self.rounds = []
        for kind in ("newer", "valid_slot"):
            covered = set()
            for phase in range(self.max_rounds):
                covered |= await self.round(kind, phase)
                if covered >= {"w+2", "w+3", "z", "z+1"}:
                    break
            else:
                self.failures.append((f"{kind} rounds", "reads with AR at w + 2, w + 3, z "
                                      "and z + 1", sorted(covered)))
        self.figures.update(rounds=self.rounds)

    async def round(self, kind, phase):
        bench = self.bench
        self.block.settle()
        await self.force(1, self.block.regions[1].counter)
        self.block.settle()
        occasion = self.block.regions[1].counter
        if kind == "newer":
            items = [(1, 0, occasion + 1, self.random_llrs())]
            want = (NEWER, 1, 0, (occasion + 1) % 16)
        else:
            items = [(1, 5, occasion, self.random_llrs()), (1, 5, occasion, self.random_llrs())]
            want = (VALID_SLOT, 1, 5, occasion % 16)
        label = f"engine soft reset with a held {kind} CCE, phase {phase}"
        before = await self.counts()
        driven = self.drive(self.beats(items, to_model=False))
        if not await self.wait_hold(want):
            raise TimeoutError(f"{label}: no hold shown")

        reads = []
        stop = []
        reader = cocotb.start_soon(self.read_until(reads, stop))
        await ClockCycles(clock(), 6 + phase)
        edge0, _ = await self.trace.write("ENGINE_RESET", bench.map.encode("ENGINE_RESET",
                                                                           START=1))
        self.block.engine_reset()
        rise = None
        for _ in range(bench.build.buf_words + 200):
            await RisingEdge(clock())
            rise = self.trace.first_ready(edge0 + 2)
            if rise is not None and bench.cycle > rise + self.after_rise:
                break
        stop.append(True)
        await reader
        await driven
        if rise is None:
            self.failures.append((label, "tready high again after the zero fill", "never"))
            return set()
        fill_end = rise - 1
        self.require_ready(f"{label}: from edge 1", edge0 + 2, fill_end, 0)

        covered = set()
        marks = {edge0 + 2: "w+2", edge0 + 3: "w+3", fill_end: "z", fill_end + 1: "z+1"}
        for entry in reads:
            cycle = entry["cycle"]
            if cycle in marks:
                covered.add(marks[cycle])
            if cycle < edge0 - 4:
                continue
            if cycle <= edge0 + 2:
                expected = want
            elif cycle <= fill_end:
                expected = (RESET, 0, 0, 0)
            else:
                expected = (NONE, 0, 0, 0)
            if self.hold_of(entry) != expected:
                self.failures.append((f"{label}: STATUS with AR in cycle {cycle}, edge 0 in "
                                      f"{edge0}, tready high from {rise}", expected,
                                      self.hold_of(entry)))

        after = await self.counts()
        seen = {key: after[key] - before[key] for key in after}
        log = await self.pop_log()
        if kind == "newer":
            want_counts, want_log = dict(malformed=0, stale=0), []
        else:
            want_counts = dict(malformed=0, stale=1)
            want_log = [(LOG_STALE_CCE, SOURCE_INGEST, stream_user(1, 5, occasion))]
        if (seen, log) != (want_counts, want_log):
            self.failures.append((f"{label}: counters and log", (want_counts, want_log),
                                  (seen, log)))
        self.rounds.append(dict(kind=kind, phase=phase, edge0=edge0, rise=rise,
                                reads=len(reads), covered=sorted(covered)))
        return covered

    async def read_until(self, reads, stop):
        while not stop:
            reads.append(await self.status())



# SCRUB PACING MODEL
class ScrubWalk:
    """Scrub reads and write-backs by the conditions of the Scrubbing subsection, cycle by
    cycle, from a write taken on edge enabled that sets SCRUB_ENABLE with the walk at word 0
    and nothing to write back. Cycles are numbered as in the port trace. A SCRUB_INTERVAL
    written on edge w is used from cycle w + 2 and a SCRUB_ENABLE from cycle w + 1."""

    def __init__(self, words, interval, enabled):
        self.words = words
        self.start = enabled
        self.interval_writes = [(enabled - 2, interval)]  # (edge, value)
        self.enable_writes = {enabled: True}
        self.errors = {}  # word -> first cycle that finds its single-bit error stored
        self.busy = set()

    def set_interval(self, edge, value):
        self.interval_writes.append((edge, value))

    def set_enable(self, edge, value):
        self.enable_writes[edge] = bool(value)

    def add_error(self, word, cycle=None):
        self.errors[word] = self.start if cycle is None else cycle

    def add_busy(self, cycles):
        self.busy.update(cycles)

    def interval_at(self, cycle):
        value = None
        for edge, new in self.interval_writes:
            if cycle >= edge + 2:
                value = new
        return value

    def run(self, passes=None, until=None):
        """(word, cycle) of the reads and of the write-backs, up to the read of word W - 1
        that ends pass number passes, or up to cycle until."""
        errors = dict(self.errors)
        reads, writebacks = [], []
        word, last, count, pending, enabled = 0, None, 0, None, False
        ended = 0
        slowest = max(value for _, value in self.interval_writes) + 4
        limit = self.start + (2 * (passes or 1) + 2) * self.words * slowest + \
            len(self.busy) + max(self.enable_writes) - self.start + 1_000
        cycle = self.start
        while True:
            cycle += 1
            if until is not None and cycle > until:
                break
            if cycle > limit:
                raise RuntimeError(f"scrub model: {ended} of {passes} passes by cycle {limit}")
            if cycle - 1 in self.enable_writes:
                value = self.enable_writes[cycle - 1]
                if value and not enabled:
                    count = 0
                enabled = value
            interval = self.interval_at(cycle)
            idle = cycle not in self.busy
            if pending is not None and idle and cycle >= pending[1] + 3:
                writebacks.append((pending[0], cycle))
                errors.pop(pending[0], None)
                pending = None
            elif (enabled and idle and pending is None and count >= interval
                  and (last is None or cycle - last >= 3)):
                reads.append((word, cycle))
                if errors.get(word, cycle) < cycle:
                    pending = (word, cycle)
                last, count = cycle, 0
                if word == self.words - 1:
                    ended += 1
                    if passes is not None and ended >= passes:
                        break
                word = (word + 1) % self.words
                continue
            if idle and count < interval:
                count += 1
        return reads, writebacks

    def bounds(self, passes):
        """AR cycles from which CNT_SCRUB_PASSES reads 1 to passes more than at the start."""
        reads, _ = self.run(passes=passes)
        return [cycle + 2 for word, cycle in reads if word == self.words - 1]

    def read_cycle(self, word, occurrence=0):
        """Cycle of the given read of a word."""
        passes = occurrence + 1
        reads, _ = self.run(passes=passes)
        cycles = [cycle for seen, cycle in reads if seen == word]
        if len(cycles) <= occurrence:
            raise ValueError(f"scrub model: word {word} read {len(cycles)} times")
        return cycles[occurrence]


class ScrubTimingTest(PortOutcomeTest):
    """Register reads and writes aimed at a cycle. The read latency (call to AR handshake)
    and the write latency (call to the edge that takes the write) are calibrated first."""

    async def calibrate_read(self):
        called = await self.timed_start()
        cycle, _ = await self.trace.read("CNT_SCRUB_PASSES")
        return cycle - called

    async def wait_for(self, target, latency):
        now = await self.timed_start()
        wait = target - latency - now
        if wait < 0:
            raise ValueError(f"access for cycle {target} placed too late ({now})")
        if wait:
            await ClockCycles(clock(), wait)

    async def read_at(self, name, target):
        """A read aimed to have its AR handshake in cycle target; returns (cycle, value)."""
        await self.wait_for(target, self.read_latency)
        return await self.trace.read(name)

    async def write_at(self, name, value, target):
        """A write aimed to be taken on edge target; returns the edge that took it."""
        await self.wait_for(target, self.latency)
        taken, _ = await self.trace.write(name, value)
        return taken


# SCRUB PACING
@pyuvm.test()
class test_top_port_scrub_pacing(ScrubTimingTest):
    """Three scrub passes on an idle block at SCRUB_INTERVAL 0, 1 and 4. Each setting starts
    with scrubbing off and an engine soft reset, which puts the walk at word 0 with no word
    to write back, and SCRUB_ENABLE is then set on edge e. Word 0 is read in cycle
    e + n + 1 and every later word max(n + 1, 3) cycles after the one before, across the
    wrap as well. Pass k thus ends with the read of word k W - 1 (W from BUILD1), and a
    CNT_SCRUB_PASSES read sees it from AR cycle e + n + 3 + (k W - 1) max(n + 1, 3) on.
    Reads fall in the cycle before the first and third boundaries and on the second, each
    with a read a few cycles to its other side, and every read must return the count
    that its AR cycle gives. A pass that ends a cycle early or late, or a walk that skips
    or repeats a word, moves a boundary across one of the exact reads."""

    intervals = (0, 1, 4)
    aims = ((0, -1), (0, 5), (1, -5), (1, 0), (2, -1), (2, 5))  # (boundary, offset)

    async def body(self):
        self.words = await self.bench.regs.read_field("BUILD1", "BUFFER_WORDS")
        self.read_latency = await self.calibrate_read()
        self.results = []
        for interval, aims in self.rounds():
            await self.passes(interval, aims)
        self.figures.update(words=self.words, read_latency=self.read_latency,
                            results=self.results)

    def rounds(self):
        return [(interval, self.aims) for interval in self.intervals]

    async def set_interval(self, label, interval):
        await self.bench.regs.write("SCRUB_INTERVAL", interval)
        return True

    async def passes(self, interval, aims):
        regs = self.bench.regs
        regmap = self.bench.map
        label = f"scrub passes at SCRUB_INTERVAL {interval}"
        await regs.write_fields("CTRL", SCRUB_ENABLE=0)
        await self.engine_reset()
        await self.wait_idle()
        if not await self.set_interval(label, interval):
            return
        start = await regs.read("CNT_SCRUB_PASSES")
        await ClockCycles(clock(), 200)
        if await regs.read("CNT_SCRUB_PASSES") != start:
            self.failures.append((f"{label}: scrubbing off", "no pass counted", "counted"))
            return

        enabled, _ = await self.trace.write("CTRL", regmap.encode("CTRL", SCRUB_ENABLE=1))
        step = max(interval + 1, 3)
        bounds = [enabled + interval + 3 + (k * self.words - 1) * step for k in (1, 2, 3)]
        reads = []
        for boundary, offset in aims:
            reads.append(await self.read_at("CNT_SCRUB_PASSES", bounds[boundary] + offset))
        await regs.write_fields("CTRL", SCRUB_ENABLE=0)

        placed = [cycle - bounds[boundary] for (cycle, _), (boundary, _) in zip(reads, aims)]
        if placed != [offset for _, offset in aims]:
            self.failures.append((f"{label}: stimulus", "reads at offsets "
                                  f"{[offset for _, offset in aims]} from their boundaries",
                                  placed))
        for cycle, value in reads:
            want = start + sum(cycle >= bound for bound in bounds)
            if value != want:
                self.failures.append((f"{label}: CNT_SCRUB_PASSES with AR in cycle {cycle}, "
                                      f"SCRUB_ENABLE set on edge {enabled}, passes end "
                                      f"from AR {bounds}", want, value))
        self.results.append(dict(interval=interval, enabled=enabled,
                                 bounds=[bound - enabled for bound in bounds],
                                 reads=[(cycle - enabled, value - start)
                                        for cycle, value in reads]))


@pyuvm.test()
class test_top_port_scrub_reset_interval(test_top_port_scrub_pacing):
    """One pass at the reset value of SCRUB_INTERVAL, which the test never writes. The
    engine soft reset leaves the host registers alone, so SCRUB_INTERVAL read after it must
    still hold GSK_SCRUB_INTERVAL_RESET from the register header, and the round stops when
    it does not. The pass is timed from word 0 with a read in the cycle before its end and
    one 5 cycles after it. A read on the end itself would need a second pass of 2,097,664
    cycles on the small build, which is left out to keep the run time down."""

    def rounds(self):
        return [(self.bench.map.value("SCRUB_INTERVAL_RESET"), ((0, -1), (0, 5)))]

    async def set_interval(self, label, interval):
        seen = await self.bench.regs.read("SCRUB_INTERVAL")
        if seen != interval:
            self.failures.append((f"{label}: SCRUB_INTERVAL after the engine soft reset",
                                  hex(interval), hex(seen)))
            return False
        return True


# SCRUB ERRORS AND CHANGES DURING A PASS
class ScrubRoundTest(ScrubTimingTest):
    """Rounds of scrub passes, each from word 0 after an engine soft reset with scrubbing
    off. Region 0 (16 CCEs from slot 0) and region 1 (8 CCEs from the slot in the middle of
    the buffer) are programmed once. Errors are injected with ECC_INJECT before a chosen
    beat of a CCE, which must find the request pending and leave it cleared.

    The specification places a CCE in the 8 words of its slot but does not say which beat
    goes to which word. Where a check needs the exact word, it is found from the
    ECC_UNCORRECTABLE entry of a DOUBLE flip at that beat (locate). Elsewhere the word is
    taken as 8 slot + beat, which moves no pass end, because an error word adds its cycle
    to the pass that reads it wherever it lies in the slot.

    Pass ends are checked with CNT_SCRUB_PASSES reads one cycle before the first end and
    five after it, five before the second end and on it, and so on, so that a pass time
    off by one cycle moves an end across an exact read."""

    aims = ((-1, 5), (-5, 0))  # offsets of the reads at odd and even pass ends

    async def body(self):
        regs = self.bench.regs
        self.words = await regs.read_field("BUILD1", "BUFFER_WORDS")
        if self.words != self.build.buf_words:
            self.failures.append(("BUILD1.BUFFER_WORDS", self.build.buf_words, self.words))
            return
        if self.bench.map.code("ECC_UNCORRECTABLE") != LOG_ECC_UNCORRECTABLE:
            self.failures.append(("GSK_ECC_UNCORRECTABLE", hex(LOG_ECC_UNCORRECTABLE),
                                  hex(self.bench.map.code("ECC_UNCORRECTABLE"))))
        self.read_latency = await self.calibrate_read()
        self.latency = await self.write_latency()
        self.middle = self.words // 16
        regions = {STREAM_REGION: Region(16), SCRUB_REGION: Region(8, base_slot=self.middle)}
        self.setups = await self.program(regions, ring_mask(URGENT))
        self.located = {}
        self.results = []
        await self.rounds()
        self.figures.update(words=self.words, read_latency=self.read_latency,
                            write_latency=self.latency,
                            located={f"region {region} CCE {cce} beat {beat}": word
                                     for (region, cce, beat), word in self.located.items()},
                            results=self.results)

    async def rounds(self):
        raise NotImplementedError

    # PLACES
    def slot_of(self, region, cce):
        return self.setups[region].region.base_slot + cce

    def word_of(self, region, cce, beat):
        return self.located.get((region, cce, beat), WORDS_PER_SLOT * self.slot_of(region, cce)
                                + beat)

    def slot_words(self, region, cce):
        first = WORDS_PER_SLOT * self.slot_of(region, cce)
        return range(first, first + WORDS_PER_SLOT)

    # STIMULUS
    async def fresh_walk(self):
        """Scrubbing off, then the engine soft reset, which zero-fills the buffer and puts
        the walk at word 0."""
        await self.bench.regs.write_fields("CTRL", SCRUB_ENABLE=0)
        await self.engine_reset()
        await self.wait_idle()
        self.block.settle()

    async def send_cce(self, region, cce, faults=None, tag=None):
        """One CCE at one beat a cycle, with an ECC_INJECT request ({beat: (kind, BIT)})
        written before each chosen beat. Returns the transfer cycles."""
        regs = self.bench.regs
        regmap = self.bench.map
        self.block.settle()
        tag = self.block.regions[region].counter if tag is None else tag
        beats = self.beats([(region, cce, tag, self.random_llrs())])
        faults = faults or {}
        start = len(self.bench.llr_beats)
        position, requested = 0, None
        for beat in sorted(faults) + [len(beats)]:
            if beat > position:
                taken = await self.driver.send(beats[position:beat], TAKE_LIMIT)
                if taken != beat - position:
                    raise TimeoutError(f"CCE {cce} of region {region}: beat {position + taken}"
                                       " not taken")
                position = beat
                await ClockCycles(clock(), SETTLE_BEATS)
                if requested is not None:
                    left = await regs.read("ECC_INJECT")
                    if left != regmap.encode("ECC_INJECT", BIT=requested):
                        self.failures.append((f"CCE {cce} of region {region}: ECC_INJECT "
                                              "after the flipped beat", "request cleared",
                                              hex(left)))
                    requested = None
            if beat in faults:
                kind, bit = faults[beat]
                request = regmap.encode("ECC_INJECT", BIT=bit, **{kind: 1})
                await regs.write("ECC_INJECT", request)
                pending = await regs.read("ECC_INJECT")
                if pending != request:
                    self.failures.append((f"CCE {cce} of region {region}: ECC_INJECT before "
                                          f"beat {beat}", hex(request), hex(pending)))
                requested = bit
        return self.transfer_cycles(start)

    async def write_faults(self, faults):
        """Writes the CCEs of faults ((region, cce, beat, kind, BIT) each). Returns the
        words with a single-bit error and those with a double-bit error."""
        by_cce = {}
        for region, cce, beat, kind, bit in faults:
            by_cce.setdefault((region, cce), {})[beat] = (kind, bit)
        for (region, cce), chosen in by_cce.items():
            await self.send_cce(region, cce, chosen)
        singles = [self.word_of(r, c, b) for r, c, b, kind, bit in faults
                   if kind == "SINGLE" and bit <= LAST_CODE_BIT]
        doubles = [self.word_of(r, c, b) for r, c, b, kind, _ in faults if kind == "DOUBLE"]
        return singles, doubles

    async def enable(self, interval):
        """SCRUB_INTERVAL, the counters at the start, then SCRUB_ENABLE. Returns the model."""
        regs = self.bench.regs
        await regs.write("SCRUB_INTERVAL", interval)
        self.base = await self.scrub_counts()
        enabled, _ = await self.trace.write("CTRL", self.bench.map.encode("CTRL",
                                                                           SCRUB_ENABLE=1))
        return ScrubWalk(self.words, interval, enabled)

    async def set_enable(self, walk, value, target=None):
        encoded = self.bench.map.encode("CTRL", SCRUB_ENABLE=value)
        if target is None:
            taken, _ = await self.trace.write("CTRL", encoded)
        else:
            taken = await self.write_at("CTRL", encoded, target)
        walk.set_enable(taken, value)
        return taken

    # OBSERVATION
    async def scrub_counts(self):
        regs = self.bench.regs
        return dict(passes=await regs.read("CNT_SCRUB_PASSES"),
                    corrected=await regs.read("CNT_ECC_CORRECTED"),
                    uncorrectable=await regs.read("CNT_ECC_UNCORRECTABLE"))

    async def read_log(self):
        regs = self.bench.regs
        regmap = self.bench.map
        entries = []
        for _ in range(await regs.read_field("ERRLOG_STATUS", "COUNT")):
            word = await regs.read("ERRLOG_CODE")
            entries.append(dict(code=regmap.decode("ERRLOG_CODE", word, "CODE"),
                                source=regmap.decode("ERRLOG_CODE", word, "SOURCE"),
                                seq_valid=regmap.decode("ERRLOG_CODE", word, "SEQ_VALID"),
                                info=await regs.read("ERRLOG_INFO")))
            await regs.write("ERRLOG_POP", 1)
        if await regs.read_field("ERRLOG_STATUS", "OVERFLOW"):
            self.failures.append(("error log", "no overflow", "OVERFLOW set"))
        return entries

    async def check_bounds(self, label, walk, numbers, after_pass=None):
        """CNT_SCRUB_PASSES around the end of each numbered pass (from 1), each followed by
        after_pass(number). Returns the pass ends."""
        numbers = range(1, numbers + 1) if isinstance(numbers, int) else numbers
        bounds = walk.bounds(max(numbers))
        for number in numbers:
            bound = bounds[number - 1]
            for offset in self.aims[(number - 1) % 2]:
                cycle, value = await self.read_at("CNT_SCRUB_PASSES", bound + offset)
                want = self.base["passes"] + sum(cycle >= end for end in bounds)
                if cycle != bound + offset:
                    self.failures.append((f"{label}: stimulus", f"CNT_SCRUB_PASSES read with "
                                          f"AR in cycle {bound + offset}", f"cycle {cycle}"))
                if value != want:
                    self.failures.append((f"{label}: CNT_SCRUB_PASSES with AR in cycle "
                                          f"{cycle}, walk enabled on edge {walk.start}, "
                                          f"passes end from AR {bounds}", want, value))
            if after_pass is not None:
                await after_pass(number)
        return bounds

    async def require_counts(self, label, want):
        """CNT_ECC_CORRECTED and CNT_ECC_UNCORRECTABLE up by want from the round's start."""
        counts = await self.scrub_counts()
        seen = {key: counts[key] - self.base[key] for key in want}
        if seen != want:
            self.failures.append((f"{label}: ECC counters from the round's start", want, seen))
        return seen

    async def require_log(self, label, want):
        seen = await self.read_log()
        if seen != want:
            self.failures.append((f"{label}: error log", want, seen))
        return seen

    def uncorrectable_entry(self, word):
        return dict(code=LOG_ECC_UNCORRECTABLE, source=SOURCE_INGEST, seq_valid=0, info=word)

    # CALIBRATION
    async def locate(self, places):
        """Buffer word of each (region, cce, beat), at most one a slot, from the
        ECC_UNCORRECTABLE entries of one pass at SCRUB_INTERVAL 0 over DOUBLE flips at those
        beats. Each entry must lie in the slot of its CCE. Returns False when a place is not
        found."""
        label = f"words of {places}"
        await self.fresh_walk()
        await self.read_log()
        faults = [(region, cce, beat, "DOUBLE", 50) for region, cce, beat in places]
        await self.write_faults(faults)
        walk = await self.enable(0)
        bound = walk.bounds(1)[0]
        await self.set_enable(walk, 0, bound - 4 * WORDS_PER_SLOT * 3)
        await ClockCycles(clock(), 50)
        entries = await self.read_log()
        found = True
        for region, cce, beat in places:
            slot = self.slot_words(region, cce)
            hits = [entry["info"] for entry in entries if entry["info"] in slot
                    and entry["code"] == LOG_ECC_UNCORRECTABLE
                    and entry["source"] == SOURCE_INGEST]
            if len(hits) != 1:
                self.failures.append((f"{label}: beat {beat} of CCE {cce}, region {region}",
                                      f"one ECC_UNCORRECTABLE entry in words {slot.start} to "
                                      f"{slot.stop - 1}", entries))
                found = False
            else:
                self.located[(region, cce, beat)] = hits[0]
        if len(entries) != len(places):
            self.failures.append((label, f"{len(places)} ECC_UNCORRECTABLE entries", entries))
            found = False
        return found


class ScrubErrorTest(ScrubRoundTest):
    """Per case (SCRUB_INTERVAL, faults, passes): the faulty CCEs are written with scrubbing
    off and no stream write follows. A CNT_ECC_CORRECTED and CNT_ECC_UNCORRECTABLE read
    before the walk reaches the first faulty slot must show no change. Every pass end is
    exact by the scrub model: a word read with a single-bit error is written back, and
    this costs the pass that reads it one cycle at SCRUB_INTERVAL 2 or less and none from
    3 on. A double-bit word is never written back and costs nothing. After each pass
    CNT_ECC_CORRECTED must be up by the number of single-bit words (each counted once, in
    the first pass), CNT_ECC_UNCORRECTABLE by the double-bit words times the passes, and
    the error log must hold one ECC_UNCORRECTABLE entry (SOURCE 1, no job, INFO the word)
    for every double-bit word in address order, at the same words in every pass."""

    cases = ()

    async def rounds(self):
        for interval, faults, passes in self.cases:
            await self.error_round(interval, faults, passes)

    async def error_round(self, interval, faults, passes):
        label = f"SCRUB_INTERVAL {interval}, faults {faults}"
        await self.fresh_walk()
        await self.read_log()
        singles, doubles = await self.write_faults(faults)
        walk = await self.enable(interval)
        for word in singles:
            walk.add_error(word)

        first = min(WORDS_PER_SLOT * self.slot_of(region, cce) for region, cce, *_ in faults)
        target = walk.read_cycle(first) - 12
        cycle, corrected = await self.read_at("CNT_ECC_CORRECTED", target)
        uncorrectable = await self.bench.regs.read("CNT_ECC_UNCORRECTABLE")
        early = dict(corrected=corrected - self.base["corrected"],
                     uncorrectable=uncorrectable - self.base["uncorrectable"])
        if early != dict(corrected=0, uncorrectable=0):
            self.failures.append((f"{label}: ECC counters with AR in cycle {cycle}, before the "
                                  f"read of word {first}", "unchanged", early))

        logged = {}

        async def after_pass(number):
            name = f"{label}: after pass {number}"
            await self.require_counts(name, dict(corrected=len(singles),
                                                 uncorrectable=number * len(doubles)))
            entries = await self.read_log()
            words = [entry["info"] for entry in entries]
            want = [self.uncorrectable_entry(word) for word in words]
            slots = [self.slot_words(region, cce) for region, cce, _, kind, _ in
                     sorted(faults, key=lambda fault: self.slot_of(fault[0], fault[1]))
                     if kind == "DOUBLE"]
            placed = len(words) == len(slots) and all(word in slot
                                                      for word, slot in zip(words, slots))
            if entries != want or not placed or words != logged.setdefault("words", words):
                self.failures.append((f"{name}: error log", "one ECC_UNCORRECTABLE entry "
                                      f"from the ingest in each of the slots {slots}, in "
                                      "address order, at the words of pass 1", entries))

        bounds = await self.check_bounds(label, walk, passes, after_pass)
        await self.set_enable(walk, 0)
        self.results.append(dict(interval=interval, faults=len(faults), enabled=walk.start,
                                 bounds=[bound - walk.start for bound in bounds],
                                 uncorrectable_words=logged.get("words")))


@pyuvm.test()
class test_top_port_scrub_corrected_word(ScrubErrorTest):
    """One single-bit word in the middle slot at SCRUB_INTERVAL 0 (data bit 37), 2 (check
    bit 4, BIT 100) and 3 (the overall parity bit, BIT 103), three passes each. The pass
    that reads the word is longer by one cycle at 0 and 2 and by none at 3, the correction
    is counted once, and the later passes have the idle pass time. A write-back that is
    dropped or not made is read again in the next pass, which then counts it twice and, at
    0 and 2, ends a cycle late. A write-back that costs no cycle at 0 or 2, or one at 3,
    moves the first end across its exact read."""

    cases = ((0, ((SCRUB_REGION, 2, 3, "SINGLE", 37),), 3),
             (2, ((SCRUB_REGION, 5, 0, "SINGLE", 100),), 3),
             (3, ((SCRUB_REGION, 1, 6, "SINGLE", 103),), 3))


@pyuvm.test()
class test_top_port_scrub_corrected_words(ScrubErrorTest):
    """Several single-bit words in one pass. At SCRUB_INTERVAL 0, four words in four slots
    (data bit 5, check bits 0 and 6, the overall parity bit) and a request at BIT 110, which
    flips nothing and so costs no cycle and no count. At 1, all seven beats of one CCE, so
    the write-backs of adjacent words follow one another. The first pass is longer by one
    cycle a corrected word, the corrections are counted once, and the second pass has the
    idle pass time."""

    cases = ((0, ((SCRUB_REGION, 0, 1, "SINGLE", 5), (SCRUB_REGION, 1, 4, "SINGLE", 96),
                  (SCRUB_REGION, 2, 2, "SINGLE", 102), (SCRUB_REGION, 3, 5, "SINGLE", 103),
                  (SCRUB_REGION, 7, 3, "SINGLE", 110)), 2),
             (1, tuple((SCRUB_REGION, 4, beat, "SINGLE", 6 * beat + 1) for beat in range(7)),
              2))


@pyuvm.test()
class test_top_port_scrub_uncorrectable_word(ScrubErrorTest):
    """Two double-bit words (BIT 50 with 51, and BIT 103, which pairs the overall parity bit
    with data bit 0) and one single-bit word, three passes at SCRUB_INTERVAL 0. Each pass
    counts both double-bit words in CNT_ECC_UNCORRECTABLE and logs them again at the same
    words, and only the single-bit word is written back, so only the first pass is a cycle
    longer. A double-bit word that is written back, or reported only once, fails the second
    pass."""

    cases = ((0, ((SCRUB_REGION, 3, 1, "DOUBLE", 50), (SCRUB_REGION, 6, 4, "DOUBLE", 103),
                  (SCRUB_REGION, 0, 2, "SINGLE", 20)), 3),)


@pyuvm.test()
class test_top_port_scrub_busy_wait(ScrubRoundTest):
    """Stream writes during the waits of an idle walk at SCRUB_INTERVAL 3 and 4. A quarter
    into the first pass, CCEs 0 to 2 of region 0 (21 words), a CCE of region 0 with an older
    tag and one with a CCE index at CCE_COUNT are sent at one beat a cycle, and in the second
    pass CCE 3. At an interval of 3 or more every busy cycle between two scrub reads delays
    the second by exactly one, so the first pass is longer by 21 cycles and the second by
    7, while the stale and the malformed CCE write no word and cost nothing. The third pass
    has the idle pass time. Only the number of busy cycles moves the pass ends, so the
    model takes each word as written two cycles after its beat's transfer. The stale and
    the malformed CCE are counted and logged, and no ECC error is counted."""

    intervals = (3, 4)

    async def rounds(self):
        for interval in self.intervals:
            await self.busy_round(interval)

    async def busy_round(self, interval):
        label = f"stream writes at SCRUB_INTERVAL {interval}"
        await self.fresh_walk()
        await self.read_log()
        before = await self.counts()
        walk = await self.enable(interval)
        self.block.settle()
        tag = self.block.regions[STREAM_REGION].counter

        await self.wait_for(walk.read_cycle(self.words // 4), 0)
        written = []
        for cce in (0, 1, 2):
            written += await self.send_cce(STREAM_REGION, cce)
        stale = await self.send_cce(STREAM_REGION, 5, tag=tag - 8)
        malformed = await self.send_cce(STREAM_REGION, 16)
        walk.add_busy(cycle + 2 for cycle in written)
        first_end = walk.bounds(1)[0]
        if max(written + stale + malformed) + 20 >= first_end:
            raise ValueError(f"{label}: the CCEs met the end of the first pass")
        await self.check_bounds(label, walk, [1])

        await self.wait_for(first_end + self.words, 0)
        later = await self.send_cce(STREAM_REGION, 3)
        walk.add_busy(cycle + 2 for cycle in later)
        ends = walk.bounds(2)
        if not ends[0] + 20 < min(later) < max(later) + 20 < ends[1]:
            raise ValueError(f"{label}: CCE 3 not inside the second pass")
        bounds = await self.check_bounds(label, walk, [2, 3])
        await self.set_enable(walk, 0)
        await self.require_counts(label, dict(corrected=0, uncorrectable=0))
        after = await self.counts()
        seen = {key: after[key] - before[key] for key in after}
        if seen != dict(malformed=1, stale=1):
            self.failures.append((f"{label}: CNT_MALFORMED_CCE and CNT_STALE_CCE",
                                  dict(malformed=1, stale=1), seen))
        await self.require_log(label, [
            dict(code=LOG_STALE_CCE, source=SOURCE_INGEST, seq_valid=0,
                 info=stream_user(STREAM_REGION, 5, tag - 8)),
            dict(code=LOG_MALFORMED_CCE, source=SOURCE_INGEST, seq_valid=0,
                 info=stream_user(STREAM_REGION, 16, tag) | BEATS_PER_CCE << 16)])
        self.results.append(dict(interval=interval, enabled=walk.start,
                                 bounds=[bound - walk.start for bound in bounds],
                                 first_writes=(min(written) - walk.start,
                                               max(written) - walk.start)))


@pyuvm.test()
class test_top_port_scrub_interval_change(ScrubRoundTest):
    """SCRUB_INTERVAL written during the wait before the read of word 40, taken on edge w,
    so that the new value is used from cycle w + 2 = r + d, r being the read of word 39.
    From 2 to 4 at d = 3, the cycle of the read due at the old value, which the new value
    postpones to r + 5 (a value used a cycle late lets the read go at r + 3), and at d = 4,
    one cycle after that read, so only the next wait is longer. From 8 to 2 at d = 2, where
    the count of 1 must still reach 2 (read at r + 3), and at d = 5, where the count of 4
    ends the wait at once (read at r + 5). Every later read follows the new value, and both
    pass ends must fall where the scrub model puts them."""

    changes = ((2, 4, 3), (2, 4, 4), (8, 2, 2), (8, 2, 5))  # (old, new, d)
    word = 40

    async def rounds(self):
        for old, new, offset in self.changes:
            label = f"SCRUB_INTERVAL {old} to {new} at r + {offset}"
            await self.fresh_walk()
            walk = await self.enable(old)
            previous = walk.read_cycle(self.word - 1)
            target = previous + offset - 2
            taken = await self.write_at("SCRUB_INTERVAL", new, target)
            walk.set_interval(taken, new)
            if taken != target:
                self.failures.append((f"{label}: stimulus", f"write taken on edge {target}",
                                      f"edge {taken}"))
            due = walk.read_cycle(self.word)
            bounds = await self.check_bounds(label, walk, 2)
            await self.set_enable(walk, 0)
            await self.require_counts(label, dict(corrected=0, uncorrectable=0))
            self.results.append(dict(old=old, new=new, offset=offset, enabled=walk.start,
                                     previous_read=previous - walk.start,
                                     next_read=due - previous,
                                     bounds=[bound - walk.start for bound in bounds]))


@pyuvm.test()
class test_top_port_scrub_enable_pause(ScrubRoundTest):
    """SCRUB_ENABLE cleared on edge w = r + d, r being the read of word 40 (or of the
    single-bit word X, found with locate), and set again 300 cycles later. The clear is
    used from cycle w + 1, so at SCRUB_INTERVAL 0 with d = 2 word 41 is not read and with
    d = 3 it is, and at 4 likewise with d = 4 and 5. The walk must continue with the next
    word, n + 1 cycles after the write that sets the bit again, so both pass ends are
    exact. A walk that restarts at word 0, skips or repeats a word, or ignores the clear
    moves them. With d = 0 on word X the word is read as the bit clears and must still be
    written back while the walk stands: the correction is counted by the end of the pause,
    and the second pass must not find it again."""

    pauses = ((0, 2), (0, 3), (4, 4), (4, 5))  # (SCRUB_INTERVAL, d)
    word = 40
    pause = 300
    error = (SCRUB_REGION, 2, 3)

    async def rounds(self):
        for interval, offset in self.pauses:
            await self.pause_round(interval, offset)
        if await self.locate([self.error]):
            await self.pause_round(0, 0, self.error)

    async def pause_round(self, interval, offset, error=None):
        label = f"SCRUB_ENABLE cleared at r + {offset}, SCRUB_INTERVAL {interval}"
        await self.fresh_walk()
        await self.read_log()
        singles = []
        if error is not None:
            singles, _ = await self.write_faults([error + ("SINGLE", 37)])
            label += f", single-bit word {singles[0]}"
        walk = await self.enable(interval)
        for word in singles:
            walk.add_error(word)
        word = singles[0] if singles else self.word
        read = walk.read_cycle(word)
        target = read + offset
        cleared = await self.set_enable(walk, 0, target)
        if cleared != target:
            self.failures.append((f"{label}: stimulus", f"write taken on edge {target}",
                                  f"edge {cleared}"))
        await ClockCycles(clock(), self.pause)
        if singles:
            await self.require_counts(f"{label}: during the pause",
                                      dict(corrected=1, uncorrectable=0))
        resumed = await self.set_enable(walk, 1)
        reads, writebacks = walk.run(until=resumed + 4 * (interval + 4))
        stopped = max(seen for seen, cycle in reads if cycle <= cleared)
        bounds = await self.check_bounds(label, walk, 2)
        await self.set_enable(walk, 0)
        await self.require_counts(label, dict(corrected=len(singles), uncorrectable=0))
        await self.require_log(label, [])
        self.results.append(dict(interval=interval, offset=offset, word=word,
                                 enabled=walk.start, cleared=cleared - walk.start,
                                 resumed=resumed - walk.start, last_word=stopped,
                                 writebacks=[(seen, cycle - walk.start)
                                             for seen, cycle in writebacks],
                                 bounds=[bound - walk.start for bound in bounds]))


@pyuvm.test()
class test_top_port_scrub_word0_wrap(ScrubRoundTest):
    """An error written into word 0 after the first pass has read it. The beat of CCE 0 of
    region 0 that writes word 0 is found with locate. At SCRUB_INTERVAL 0 the walk is
    stopped after word 100, CCE 0 is written with a single-bit error at that beat, and the
    walk is started again. At 3 the CCE is written while the walk runs, a quarter into the
    first pass, which lengthens the pass by its 7 busy cycles. The first pass must not count
    the error, the second must correct it at its first read, after the wrap, and count it
    once, and the third must not find it again. The CNT_SCRUB_PASSES steps must be exactly
    the pass times apart: the idle time plus one at 0 for the second pass, and the idle
    time at 3."""

    async def rounds(self):
        beat = await self.word0_beat()
        if beat is None:
            return
        await self.wrap_round(0, beat)
        await self.wrap_round(3, beat)

    async def word0_beat(self):
        for beat in range(BEATS_PER_CCE):
            if not await self.locate([(STREAM_REGION, 0, beat)]):
                return None
            if self.located[(STREAM_REGION, 0, beat)] == 0:
                return beat
        self.failures.append(("word 0", "written by a beat of CCE 0 in slot 0",
                              self.located))
        return None

    async def wrap_round(self, interval, beat):
        label = f"word 0 after the wrap, SCRUB_INTERVAL {interval}"
        await self.fresh_walk()
        await self.read_log()
        walk = await self.enable(interval)
        if interval < 3:
            await self.set_enable(walk, 0, walk.read_cycle(100) + 1)
            written = await self.send_cce(STREAM_REGION, 0, {beat: ("SINGLE", 37)})
            await self.set_enable(walk, 1)
        else:
            await self.wait_for(walk.read_cycle(self.words // 4), 0)
            written = await self.send_cce(STREAM_REGION, 0, {beat: ("SINGLE", 37)})
            walk.add_busy(cycle + 2 for cycle in written)
        walk.add_error(0, max(written) + 2)
        if max(written) + 20 >= walk.bounds(1)[0]:
            raise ValueError(f"{label}: CCE 0 met the end of the first pass")

        # Pass 2 reads word 0 right after the end of pass 1, so pass 1 is checked before it.
        first_end = walk.bounds(1)[0]
        cycle, corrected = await self.read_at("CNT_ECC_CORRECTED", first_end - 20)
        if corrected != self.base["corrected"]:
            self.failures.append((f"{label}: CNT_ECC_CORRECTED with AR in cycle {cycle}, "
                                  f"before the end of pass 1", "unchanged",
                                  corrected - self.base["corrected"]))

        async def after_pass(number):
            if number >= 2:
                await self.require_counts(f"{label}: after pass {number}",
                                          dict(corrected=1, uncorrectable=0))

        bounds = await self.check_bounds(label, walk, 3, after_pass)
        await self.set_enable(walk, 0)
        await self.require_log(label, [])
        steps = [later - earlier for earlier, later in zip(bounds, bounds[1:])]
        self.results.append(dict(interval=interval, enabled=walk.start,
                                 written=(min(written) - walk.start, max(written) - walk.start),
                                 bounds=[bound - walk.start for bound in bounds], steps=steps))
