import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from gsk_tb import model
from gsk_tb.stream_port import BEATS_PER_CCE, cce_beats, stream_user
from gsk_tb.top_env import NORMAL, URGENT, ring_mask
from top_ingest_tests import BUFFER, NEWER, NONE, RESET, VALID_SLOT, IngestTest
from top_stream_tests import LOG_STALE_CCE, SOURCE_INGEST

Candidate = model.blind.Candidate
Region = model.coreset.Region

RACE_CCE = 3  # CCE whose last beat meets the release
SPARE_CCE = 6  # CCE of the waiting job, never sent
TAKE_LIMIT = 2_000  # cycles a beat that must not be held may wait
SETTLE = 300  # cycles for a posted job to reach its scheduler slot
DRAIN_CYCLES = 8  # cycles after the last transfer by which the slice is empty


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
    which is never sent. The write is taken on edge w, so c is w and the CCE is stale
    exactly when its last beat enters after cycle w. The waiting job's candidate reads
    WITHDRAWN."""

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
        self.block.settle()
        await self.timed_start()
        driven = self.drive([beat])
        if delay:
            await ClockCycles(clock(), delay)
        taken, _ = await self.trace.write("RELEASE", self.bench.map.encode(
            "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=0)
        self.block.force(0, occasion)
        await driven
        return taken

    def stale_rule(self, entered, release):
        return entered > release

    def require_coverage(self):
        seen = {entry["entered"] - entry["release"] for entry in self.outcomes}
        missing = [offset for offset in self.required if offset not in seen]
        if missing:
            self.failures.append(("FORCE sweep", f"last beats entering at offsets "
                                  f"{list(self.required)} from the write edge",
                                  sorted(seen)))


class ClosingRaceTest(ReleaseRaceTest):
    """The release follows the doorbell of an empty closing job of n. Its cycle is not
    given at the ports, so REGION_OCCASION is read back to back across it. A read returns
    the counter of the cycle before its AR handshake or of that cycle, so c lies from one
    cycle before the last read of n to one cycle before the first read of n + 1. The CCE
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
        return old[-1] - 1, new[0] - 1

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



# SCRUB PACING
@pyuvm.test()
class test_top_port_scrub_pacing(PortOutcomeTest):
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
        for interval in self.intervals:
            await self.passes(interval)
        self.figures.update(words=self.words, read_latency=self.read_latency,
                            results=self.results)

    async def calibrate_read(self):
        called = await self.timed_start()
        cycle, _ = await self.trace.read("CNT_SCRUB_PASSES")
        return cycle - called

    async def read_at(self, target):
        """A CNT_SCRUB_PASSES read aimed to have its AR handshake in cycle target."""
        now = await self.timed_start()
        wait = target - self.read_latency - now
        if wait < 0:
            raise ValueError(f"read for cycle {target} placed too late ({now})")
        if wait:
            await ClockCycles(clock(), wait)
        return await self.trace.read("CNT_SCRUB_PASSES")

    async def passes(self, interval):
        regs = self.bench.regs
        regmap = self.bench.map
        label = f"scrub passes at SCRUB_INTERVAL {interval}"
        await regs.write_fields("CTRL", SCRUB_ENABLE=0)
        await self.engine_reset()
        await self.wait_idle()
        await regs.write("SCRUB_INTERVAL", interval)
        start = await regs.read("CNT_SCRUB_PASSES")
        await ClockCycles(clock(), 200)
        if await regs.read("CNT_SCRUB_PASSES") != start:
            self.failures.append((f"{label}: scrubbing off", "no pass counted", "counted"))
            return

        enabled, _ = await self.trace.write("CTRL", regmap.encode("CTRL", SCRUB_ENABLE=1))
        step = max(interval + 1, 3)
        bounds = [enabled + interval + 3 + (k * self.words - 1) * step for k in (1, 2, 3)]
        reads = []
        for boundary, offset in self.aims:
            reads.append(await self.read_at(bounds[boundary] + offset))
        await regs.write_fields("CTRL", SCRUB_ENABLE=0)

        placed = [cycle - bounds[boundary] for (cycle, _), (boundary, _) in zip(reads, self.aims)]
        if placed != [offset for _, offset in self.aims]:
            self.failures.append((f"{label}: stimulus", "reads at offsets "
                                  f"{[offset for _, offset in self.aims]} from their boundaries",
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
