import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from gsk_tb import model
from gsk_tb.stream_port import BEATS_PER_CCE, BeatDriver, PortTrace, cce_beats, stream_user
from gsk_tb.top_env import NORMAL, URGENT, RegionSetup, ring_mask
from top_occasion_tests import RINGS, WORDS_PER_SLOT
from top_stream_tests import LOG_MALFORMED_CCE, LOG_STALE_CCE, SOURCE_INGEST, StreamTest

from gsk_model import occasions

Candidate = model.blind.Candidate
Region = model.coreset.Region

# STREAM_HOLD values of the stream hold status table
HOLD_CODES = {"NONE": 0, "NEWER": 1, "VALID_SLOT": 2, "RESET": 3, "BUFFER": 4}
NONE, NEWER, VALID_SLOT, RESET, BUFFER = (HOLD_CODES[name] for name in HOLD_CODES)
HOLDS = (NEWER, VALID_SLOT)
STATUS_RESET_VALUE = 0x32  # BUFFER_INIT_BUSY 1 and STREAM_HOLD 3, from the register map

ENGINE_RESET_EDGES = 25  # edge 0 to the removal of the isolation
HOLD_SEEN = 3  # STATUS reads that must show a hold before the test moves on
RELEASE_WAIT = 40_000
STATUS_WAIT = 6_000


class IngestTest(StreamTest):
    """Stream test that drives the LLR port beat by beat and records tready, the register
    handshakes and every STATUS read with the cycle of its AR handshake."""

    def build_phase(self):
        super().build_phase()
        self.trace = PortTrace(self.bench)
        self.driver = BeatDriver(self.bench)
        self.status_reads = []

    async def run_phase(self):
        regmap = self.bench.map
        for name, value in HOLD_CODES.items():
            seen = regmap.value(f"STREAM_HOLD_{name}")
            if seen != value:
                self.failures.append((f"GSK_STREAM_HOLD_{name}", value, seen))
        if regmap.value("STATUS_RESET") != STATUS_RESET_VALUE:
            self.failures.append(("GSK_STATUS_RESET", hex(STATUS_RESET_VALUE),
                                  hex(regmap.value("STATUS_RESET"))))
        await super().run_phase()

    # STIMULUS
    def beats(self, items, to_model=True):
        """Beats of (region, cce, tag, llrs) items in order; the CCEs also go to the model."""
        out = []
        for region, cce, tag, llrs in items:
            out += cce_beats(region, cce, tag, llrs)
            if to_model:
                self.block.send(region, cce, tag)
                self.cces_sent += 1
        return out

    def drive(self, beats):
        return cocotb.start_soon(self.driver.send(beats))

    def random_llrs(self):
        return self.rng.integers(-40, 41, 108)

    # STATUS
    def decode_status(self, cycle, word):
        decode = self.bench.map.decode
        entry = dict(cycle=cycle, word=word, hold=decode("STATUS", word, "STREAM_HOLD"),
                     region=decode("STATUS", word, "HOLD_REGION"),
                     cce=decode("STATUS", word, "HOLD_CCE"),
                     occasion=decode("STATUS", word, "HOLD_OCCASION"),
                     init=decode("STATUS", word, "BUFFER_INIT_BUSY"),
                     engine=decode("STATUS", word, "ENGINE_RESET_BUSY"))
        self.status_reads.append(entry)
        return entry

    async def status(self):
        cycle, word = await self.trace.read("STATUS")
        return self.decode_status(cycle, word)

    async def wait_hold(self, want, limit=STATUS_WAIT):
        """Reads STATUS until HOLD_SEEN reads in a row show the hold want (hold, region, cce,
        tag); returns False when they do not within limit cycles."""
        end = self.bench.cycle + limit
        run = 0
        while self.bench.cycle < end:
            entry = await self.status()
            run = run + 1 if self.hold_of(entry) == want else 0
            if run >= HOLD_SEEN:
                return True
        return False

    @staticmethod
    def hold_of(entry):
        return (entry["hold"], entry["region"], entry["cce"], entry["occasion"])

    async def wait_idle(self, limit=STATUS_WAIT):
        """Reads STATUS until both busy flags are clear; returns the reads."""
        end = self.bench.cycle + limit
        seen = []
        while self.bench.cycle < end:
            entry = await self.status()
            seen.append(entry)
            if not entry["init"] and not entry["engine"]:
                return seen
        raise TimeoutError(f"STATUS still busy after {limit} cycles: {seen[-1]}")

    def reads_between(self, first, last):
        return [entry for entry in self.status_reads if first <= entry["cycle"] <= last]

    def require_status(self, label, first, last, allowed, fields=None):
        """Every STATUS read with its AR handshake from first to last must show a hold in
        allowed, with the held tuser fields when given; at least one read must fall there."""
        reads = self.reads_between(first, last)
        if not reads:
            self.failures.append((label, f"a STATUS read with AR in cycles {first} to {last}",
                                  "none"))
        for entry in reads:
            fields_seen = (entry["region"], entry["cce"], entry["occasion"])
            want_fields = fields if entry["hold"] in HOLDS and fields else (0, 0, 0)
            if entry["hold"] not in allowed or fields_seen != want_fields:
                self.failures.append((f"{label}: STATUS read with AR in cycle {entry['cycle']}",
                                      f"STREAM_HOLD in {allowed}, held tuser fields "
                                      f"{want_fields}", f"{entry['hold']}, {fields_seen}"))

    # PORT CHECKS
    def transfer_cycles(self, start):
        return [cycle for cycle, _, _ in self.bench.llr_beats[start:]]

    def require_full_rate(self, label, cycles):
        gaps = [(a, b) for a, b in zip(cycles, cycles[1:]) if b != a + 1]
        if gaps:
            self.failures.append((label, "one beat a cycle", f"gaps at {gaps[:4]}"))

    def require_ready(self, label, first, last, value):
        wrong = [cycle for cycle in range(first, last + 1) if self.trace.ready.get(cycle) != value]
        if wrong:
            self.failures.append((label, f"tready {value} in cycles {first} to {last}",
                                  f"{len(wrong)} cycles otherwise, first {wrong[0]}"))

    # COUNTERS AND LOG
    async def pop_log(self):
        regs = self.bench.regs
        regmap = self.bench.map
        seen = []
        for _ in range(await regs.read_field("ERRLOG_STATUS", "COUNT")):
            word = await regs.read("ERRLOG_CODE")
            seen.append((regmap.decode("ERRLOG_CODE", word, "CODE"),
                         regmap.decode("ERRLOG_CODE", word, "SOURCE"),
                         await regs.read("ERRLOG_INFO")))
            await regs.write("ERRLOG_POP", 1)
        return seen

    async def finish_jobs(self, label):
        await self.require_done(label)
        self.check()
        await self.require_counters(label)


# HOLD AT THE PORT
class HoldTest(IngestTest):
    """Occasion 0's CCEs of region index at one beat a cycle, then a CCE that must be held:
    occasion ahead's CCE 0 (kind newer) or a copy of occasion 0's CCE 5 (kind valid_slot).
    Jobs are posted only once STATUS shows the hold, unless busy_previous is set, in which
    case occasion 0's jobs are posted first so that rate recovery reads the buffer while
    the last CCEs of occasion 0 stream in.

    The held CCE must have its first beat and its second beat transferred (the second after
    second_idle idle cycles), tready low from the cycle after the second until the cycle in
    which the first beat enters (p), the third beat transferred in p + 1, and p at or after
    the first cycle with the advanced counter. STATUS reads return NONE before the hold,
    the hold with the held beat's tuser fields during it, and no hold after it.
    """

    kind = "newer"
    index = 2
    ahead = 1
    second_idle = 0
    busy_previous = False

    async def body(self):
        bench = self.bench
        index = self.index
        setup = (await self.program({index: Region(8, base_slot=8)}))[index]
        occasions_sent = [0, self.ahead] if self.kind == "newer" else [0, 1]
        for occasion in range(self.ahead + 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        current = self.items(index, 0)
        if self.kind == "valid_slot":
            held = self.items(index, 0, [5]) + self.items(index, 1)
            want = (VALID_SLOT, index, 5, 0)
        else:
            held = self.items(index, self.ahead)
            want = (NEWER, index, 0, self.ahead)
        self.require_held_by_model(current + held, len(current))

        jobs = []
        for occasion in range(self.ahead + 1):
            if occasion in occasions_sent:
                jobs.append([(URGENT, self.spec(setup, occasion, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, occasion, [Candidate(4, 4)]))])
            else:
                jobs.append([(URGENT, self.closing(setup, occasion)),
                             (NORMAL, self.closing(setup, occasion))])
        if self.busy_previous:
            await self.post_all(jobs[0])
        before = await self.stream_counts()

        beats = self.beats(current + held)
        first = BEATS_PER_CCE * len(current)
        beats[first + 1]["idle"] = self.second_idle
        start = len(bench.llr_beats)
        driven = self.drive(beats)
        label = f"region {index} {self.kind} CCE after occasion 0, tag {want[3]}"
        if not await self.wait_hold(want):
            self.failures.append((label, f"STATUS shows the hold {want}",
                                  [self.hold_of(e) for e in self.status_reads[-3:]]))
            return
        await self.post_all([job for occasion in jobs[0 if not self.busy_previous else 1:]
                             for job in occasion])

        # STATUS and REGION_OCCASION read in turn until the stream is through
        counter_reads = []
        end = bench.cycle + RELEASE_WAIT * self.ahead
        while not driven.done() and bench.cycle < end:
            await self.status()
            counter_reads.append(await self.trace.read("OCCASION", region=index))
        for _ in range(4):
            await self.status()
        if not driven.done() or driven.result() != len(beats):
            self.failures.append((label, "every beat taken", await self.snapshot()))
            return

        cycles = self.transfer_cycles(start)
        t1, t2, t3 = cycles[first:first + 3]
        if not self.busy_previous:
            self.require_full_rate(f"{label}: occasion 0 and the held first beat",
                                   cycles[:first + 1])
        if not self.busy_previous or self.second_idle:
            if t2 != t1 + 1 + self.second_idle:
                self.failures.append((f"{label}: second beat", f"transferred in cycle "
                                      f"{t1 + 1 + self.second_idle}", f"cycle {t2}"))
            self.require_ready(f"{label}: up to the second beat", t1 + 1, t2, 1)
        rise = self.trace.first_ready(t2)
        p = rise - 1
        if p < t2 + 1:
            self.failures.append((f"{label}: after the second beat", "tready low from "
                                  f"cycle {t2 + 1}", f"high in cycle {rise}"))
        if t3 != p + 1:
            self.failures.append((f"{label}: third beat", f"transferred in cycle {p + 1}",
                                  f"cycle {t3}"))
        old = [cycle for cycle, value in counter_reads if value < self.ahead]
        if not old or old[-1] <= t2:
            self.failures.append((f"{label}: REGION_OCCASION", "a read before the advance "
                                  "during the hold", counter_reads[:4]))
        elif p < old[-1] - 1:
            # The read timing of REGION_OCCASION is not specified, so one cycle is allowed.
            self.failures.append((f"{label}: first beat", "enters at the earliest with the "
                                  f"advanced counter, after cycle {old[-1] - 1}",
                                  f"tready high in cycle {rise}"))

        fields = want[1:]
        if self.busy_previous:
            self.require_status(f"{label}: before the hold", 0, t1 + 1, (NONE, BUFFER))
            self.require_status(f"{label}: during the hold", t1 + 4, p, (want[0],), fields)
        else:
            self.require_status(f"{label}: before the hold", 0, t1 + 1, (NONE,))
            self.require_status(f"{label}: during the hold", t1 + 2, p, (want[0],), fields)
        self.require_status(f"{label}: after the hold", p + 1, self.status_reads[-1]["cycle"],
                            (NONE, BUFFER))
        self.figures.update(first_beat=t1, second_beat=t2, entered=p, third_beat=t3,
                            status_reads=len(self.status_reads),
                            buffer_seen=sum(e["hold"] == BUFFER for e in self.status_reads))

        await self.finish(label, before)


@pyuvm.test()
class test_top_ingest_hold_newer(HoldTest):
    """IP4. Occasion 1's CCE 0 of region 2 right behind occasion 0's last CCE."""


@pyuvm.test()
class test_top_ingest_hold_valid_slot(HoldTest):
    """IP4. A copy of occasion 0's CCE 5 of region 3 right behind occasion 0's last CCE,
    held as VALID_SLOT, then stale after the release."""

    kind = "valid_slot"
    index = 3


@pyuvm.test()
class test_top_ingest_hold_second_late(HoldTest):
    """IP4. The held CCE's second beat is offered 5 idle cycles after its first, and tready
    must stay high until it is taken."""

    index = 1
    second_idle = 5


@pyuvm.test()
class test_top_stream_hold_status(HoldTest):
    """IP7 and IP8. The held CCE's tag is two occasions ahead (occasion 1 has no CCE and is
    closed by empty jobs), and occasion 0's jobs run while its last CCEs stream in, so rate
    recovery can delay the previous CCE's last beat. STATUS is read back to back and must
    show NEWER with region 1, CCE 0 and tag 2 through both releases."""

    index = 1
    ahead = 2
    busy_previous = True


# MALFORMED FIRST BEATS
@pyuvm.test()
class test_top_ingest_malformed_first_beat(IngestTest):
    """IP3. First beats that show their CCE malformed are never held, whatever the tag: a
    one-beat CCE, a first beat with tkeep 0x7FFF, a CCE index at CCE_COUNT and a CCE of a
    region with CCE_COUNT 0, each with a newer tag. A short CCE and a CCE with a bad tkeep
    on beat 3, both with an older tag, are malformed and not stale. All of them pass at one
    beat a cycle between occasion 0's CCEs. A newer CCE with a bad tkeep on beat 3 is held
    like a well-formed one, and after the release it is counted malformed."""

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in (0, 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        junk = self.random_llrs()
        faulty = [("one beat, newer", cce_beats(0, 4, 1, junk, beats=1), 1),
                  ("first tkeep, newer", cce_beats(0, 4, 1, junk, keep_fault=0), 7),
                  ("index 8, newer", cce_beats(0, 8, 1, junk), 7),
                  ("region 3 empty, newer", cce_beats(3, 2, 1, junk), 7),
                  ("five beats, older", cce_beats(0, 5, 8, junk, beats=5), 5),
                  ("beat 3 tkeep, older", cce_beats(0, 5, 8, junk, keep_fault=2), 7)]
        late = cce_beats(0, 0, 1, junk, keep_fault=2)

        beats = self.beats(self.items(0, 0, range(4)))
        for _, fault_beats, _ in faulty:
            beats += fault_beats
        beats += self.beats(self.items(0, 0, range(4, 8)))
        held_first = len(beats)
        beats += late + self.beats(self.items(0, 1))
        before = await self.stream_counts()
        start = len(bench.llr_beats)
        driven = self.drive(beats)

        label = "malformed first beats between occasion 0's CCEs"
        if not await self.wait_hold((NEWER, 0, 0, 1)):
            self.failures.append((label, "the CCE with a bad tkeep on beat 3 held as NEWER",
                                  [self.hold_of(e) for e in self.status_reads[-3:]]))
            return
        cycles = self.transfer_cycles(start)
        self.require_full_rate(f"{label}, up to the held first beat", cycles[:held_first + 1])
        await self.post_all([(URGENT, self.spec(setup, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 0, [Candidate(4, 4)])),
                             (URGENT, self.spec(setup, 1, [Candidate(4, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(0, 4)]))])
        await self.require_done(label)
        if not await self.stream_taken_by(driven, len(beats)):
            self.failures.append((label, "every beat taken", await self.snapshot()))
        self.check()
        await self.require_counters(label)

        want = [(LOG_MALFORMED_CCE, SOURCE_INGEST, beat_list[0]["user"] | count << 16)
                for _, beat_list, count in faulty]
        want.append((LOG_MALFORMED_CCE, SOURCE_INGEST, late[0]["user"] | BEATS_PER_CCE << 16))
        seen = await self.pop_log()
        if seen != want:
            self.failures.append((f"{label}: error log", [(hex(c), s, hex(i)) for c, s, i in want],
                                  [(hex(c), s, hex(i)) for c, s, i in seen]))
        after = await self.stream_counts()
        counts = {key: after[key] - before[key] for key in after}
        if counts != dict(malformed=len(want), stale=0):
            self.failures.append((f"{label}: CNT_MALFORMED_CCE and CNT_STALE_CCE",
                                  dict(malformed=len(want), stale=0), counts))

    async def stream_taken_by(self, driven, count, limit=RELEASE_WAIT):
        for _ in range(limit // 100):
            if driven.done():
                break
            await ClockCycles(cocotb.top.clk_i, 100)
        return driven.done() and driven.result() == count


# REGION WRITES
@pyuvm.test()
class test_top_ingest_region_write_full_rate(IngestTest):
    """Steady traffic of regions 0 and 2 with CCE indices in random order, which must pass
    at one beat a cycle while region 1 is released with FORCE and moved (BASE_SLOT 16 to
    40) with region 0's slots valid and its CCEs inside the ingest. Region 1's CCEs follow
    at its new place at the same rate, and every candidate decodes as the model says."""

    async def body(self):
        bench = self.bench
        regions = {0: Region(16), 1: Region(8, base_slot=16), 2: Region(8, base_slot=24)}
        setups = await self.program(regions)
        for index in (0, 2):
            self.transmit(setups[index], 0, [Candidate(0, 4), Candidate(8, 8)]
                          if index == 0 else [Candidate(0, 4), Candidate(4, 4)])

        order0 = [int(c) for c in self.rng.permutation(16)]
        order2 = [int(c) for c in self.rng.permutation(8)]
        lanes = [(0, cce) for cce in order0] + [(2, cce) for cce in order2]
        mixed = [lanes[int(i)] for i in self.rng.permutation(len(lanes))]
        first_part = [item for item in mixed[:14]]
        second_part = [item for item in mixed[14:]]
        to_items = lambda part: [(index, cce, 0, self.cce_llrs[(index, 0)][cce])  # noqa: E731
                                 for index, cce in part]
        beats = self.beats(to_items(first_part), to_model=False)
        write_at = len(beats) - BEATS_PER_CCE * 2
        beats += self.beats(to_items(second_part), to_model=False)
        for index, cce in mixed:
            self.block.send(index, cce, 0)
            self.cces_sent += 1

        before = await self.stream_counts()
        start = len(bench.llr_beats)
        driven = self.drive(beats)
        label = "regions 0 and 2 in random CCE order while region 1 moves"
        if not await self.wait_beats(start + write_at, RELEASE_WAIT):
            self.failures.append((label, "beats taken", await self.snapshot()))
            return

        self.block.settle()
        await self.force(1, 0, settle=False)
        _, moved_at = await self.trace.write("SLOTS", self.bench.map.encode(
            "REGION_SLOTS", BASE_SLOT=40, CCE_COUNT=8), region=1)
        self.block.set_slots(1, 40, 8)
        setups[1].region = Region(8, base_slot=40)
        if driven.done():
            raise ValueError("the region write came after the steady traffic")
        await driven
        cycles = self.transfer_cycles(start)
        self.require_full_rate(label, cycles)

        self.transmit(setups[1], 1, [Candidate(0, 4), Candidate(4, 2)])
        start = len(bench.llr_beats)
        later = self.beats(self.items(1, 1, [7, 0, 3, 1, 6, 2, 5, 4]))
        if bench.cycle <= moved_at:
            raise ValueError("region 1's CCEs would meet the region write")
        self.require_full_rate(f"{label}: region 1 at BASE_SLOT 40",
                               await self.drive_and_collect(later, start))

        await self.post_all([(URGENT, self.spec(setups[0], 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setups[0], 0, [Candidate(8, 8)])),
                             (URGENT, self.spec(setups[2], 0, [Candidate(0, 4),
                                                               Candidate(4, 4)])),
                             (NORMAL, self.closing(setups[2], 0)),
                             (URGENT, self.spec(setups[1], 1, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setups[1], 1, [Candidate(4, 2)]))])
        await self.finish(label, before)

    async def drive_and_collect(self, beats, start):
        await self.drive(beats)
        return self.transfer_cycles(start)


@pyuvm.test()
class test_top_ingest_region_write_held(IngestTest):
    """Occasion 1's CCE 0 of region 1 is held behind occasion 0. A write of CCE_COUNT 0 makes
    the region illegal, so the held first beat is decided as malformed, enters, and the CCE
    is taken to its tlast and counted malformed, not stale. The region is then released with
    FORCE, restored, and occasion 1 decodes as the model says."""

    async def body(self):
        bench = self.bench
        setup = (await self.program({1: Region(8, base_slot=8)}))[1]
        for occasion in (0, 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        held = self.items(1, 1, [0])
        beats = self.beats(self.items(1, 0), to_model=True) + self.beats(held, to_model=False)
        before = await self.stream_counts()
        start = len(bench.llr_beats)
        driven = self.drive(beats)
        label = "held CCE 0 of region 1 and a write of CCE_COUNT 0"
        if not await self.wait_hold((NEWER, 1, 0, 1)):
            self.failures.append((label, "STATUS shows the hold",
                                  [self.hold_of(e) for e in self.status_reads[-3:]]))
            return

        taken, _ = await self.trace.write("SLOTS", bench.map.encode(
            "REGION_SLOTS", BASE_SLOT=8, CCE_COUNT=0), region=1)
        for _ in range(8):
            await self.status()
        for _ in range(RELEASE_WAIT // 100):
            if driven.done():
                break
            await ClockCycles(cocotb.top.clk_i, 100)
        if not driven.done() or driven.result() != len(beats):
            self.failures.append((label, "the held CCE taken to its tlast",
                                  await self.snapshot()))
            return
        cycles = self.transfer_cycles(start)
        first = len(beats) - BEATS_PER_CCE
        rise = self.trace.first_ready(cycles[first + 1])
        self.require_ready(f"{label}: before the write", cycles[first + 1] + 1, taken, 0)
        if cycles[first + 2] != rise:
            self.failures.append((f"{label}: third beat", f"cycle {rise}", cycles[first + 2]))
        self.require_status(f"{label}: after the write", rise + 1,
                            self.status_reads[-1]["cycle"], (NONE,))
        seen = await self.pop_log()
        want = [(LOG_MALFORMED_CCE, SOURCE_INGEST, stream_user(1, 0, 1) | BEATS_PER_CCE << 16)]
        if seen != want:
            self.failures.append((f"{label}: error log", want, seen))
        after = await self.stream_counts()
        counts = {key: after[key] - before[key] for key in after}
        if counts != dict(malformed=1, stale=0):
            self.failures.append((f"{label}: counters", dict(malformed=1, stale=0), counts))
        self.figures.update(write_taken=taken, third_beat=cycles[first + 2])

        await self.force(1, 0)
        await bench.regs.write("SLOTS", bench.map.encode("REGION_SLOTS", BASE_SLOT=8,
                                                         CCE_COUNT=8), region=1)
        self.block.set_slots(1, 8, 8)
        await self.post_all([(URGENT, self.spec(setup, 1, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(4, 4)]))])
        await self.drive(self.beats(self.items(1, 1)))
        await self.finish_jobs(f"{label}: occasion 1 after FORCE")


# ENGINE SOFT RESET
class EngineResetTest(IngestTest):
    async def engine_reset_timed(self):
        """ENGINE_RESET.START; returns the earliest and the latest edge that can be edge 0."""
        self.block.settle()
        both, response = await self.trace.write(
            "ENGINE_RESET", self.bench.map.encode("ENGINE_RESET", START=1))
        self.block.engine_reset()
        return both, response - 1

    def require_reset_window(self, label, edge0, latest, reads):
        """tready low from edge 1 through the last busy STATUS read, STREAM_HOLD RESET in
        every busy read, and tready high again within the specification's bound."""
        busy = [entry for entry in reads if entry["init"] or entry["engine"]]
        busy = [entry for entry in busy if entry["cycle"] >= latest + 3]
        if not busy:
            self.failures.append((label, "a busy STATUS read after edge 1", reads[:3]))
            return None
        self.require_ready(f"{label}: from edge 1 to the zero fill's end", latest + 2,
                           busy[-1]["cycle"] - 1, 0)
        for entry in busy:
            if entry["hold"] != RESET or (entry["region"], entry["cce"], entry["occasion"]) \
                    != (0, 0, 0):
                self.failures.append((f"{label}: STATUS with AR in cycle {entry['cycle']}",
                                      "STREAM_HOLD RESET", self.hold_of(entry)))
        rise = self.trace.first_ready(busy[-1]["cycle"])
        bound = edge0 + ENGINE_RESET_EDGES + self.build.buf_words + 17
        if rise is None or rise > bound:
            self.failures.append((label, f"tready high by cycle {bound}", f"cycle {rise}"))
        return rise


class EngineResetHeldTest(EngineResetTest):
    """A held CCE of region 1 (occasion 1's CCE 0, or a copy of occasion 0's CCE 5) has its
    first two beats in the slice when ENGINE_RESET.START is written. The slice keeps them,
    and the CCE is decided after the zero fill against the advanced counter: current and
    written, or older and stale. Its third beat is taken in the first cycle with tready
    high, and occasion 1 then decodes as the model says."""

    kind = "newer"

    async def body(self):
        bench = self.bench
        setup = (await self.program({1: Region(8, base_slot=8)}))[1]
        for occasion in (0, 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        if self.kind == "newer":
            held = self.items(1, 1)
            want = (NEWER, 1, 0, 1)
        else:
            held = self.items(1, 0, [5]) + self.items(1, 1)
            want = (VALID_SLOT, 1, 5, 0)
        beats = self.beats(self.items(1, 0) + held)
        first = BEATS_PER_CCE * 8
        before = await self.stream_counts()
        start = len(bench.llr_beats)
        driven = self.drive(beats)
        label = f"engine soft reset with a held {self.kind} CCE in the slice"
        if not await self.wait_hold(want):
            self.failures.append((label, f"STATUS shows the hold {want}",
                                  [self.hold_of(e) for e in self.status_reads[-3:]]))
            return

        edge0, latest = await self.engine_reset_timed()
        reads = await self.wait_idle()
        for _ in range(4):
            reads.append(await self.status())
        rise = self.require_reset_window(label, edge0, latest, reads)
        await self.post_all([(URGENT, self.spec(setup, 1, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(4, 4)]))])
        for _ in range(RELEASE_WAIT // 100):
            if driven.done():
                break
            await ClockCycles(cocotb.top.clk_i, 100)
        if not driven.done() or driven.result() != len(beats):
            self.failures.append((label, "every beat taken", await self.snapshot()))
            return
        cycles = self.transfer_cycles(start)
        t1, t2, t3 = cycles[first:first + 3]
        if t2 != t1 + 1 or t2 > edge0:
            self.failures.append((f"{label}: stimulus", "both held beats taken before the "
                                  "reset", f"cycles {t1}, {t2}, edge 0 at {edge0}"))
        if rise is not None and t3 != rise:
            self.failures.append((f"{label}: third beat", f"cycle {rise}", f"cycle {t3}"))
        self.require_status(f"{label}: before the reset", t1 + 2, edge0, (want[0],), want[1:])
        self.figures.update(edge0=edge0, tready_rise=rise, third_beat=t3)
        await self.finish(label, before)


@pyuvm.test()
class test_top_ingest_engine_reset_held(EngineResetHeldTest):
    pass


@pyuvm.test()
class test_top_ingest_engine_reset_held_copy(EngineResetHeldTest):
    kind = "valid_slot"


@pyuvm.test()
class test_top_engine_reset_mid_cce(EngineResetTest):
    """IP1 and IP6. ENGINE_RESET.START swept over the beats of one CCE of region 0 sent at one beat
    a cycle, with a current tag and with an older tag of difference 8, and once with a held
    newer tag. After each reset the CCE's remainder must be taken without a hold and
    counted once: as malformed with the tuser of its first remaining beat and its own beat
    count when the CCE was cut, as stale when it arrived whole with a tag that is now older,
    or not at all when it was complete before edge 1 or is now current. The slice may hold
    0, 1 or 2 of the beats taken before edge 1, and one of those cases must match. Then
    occasion 2 of region 0 decodes as the model says."""

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8)}, ring_mask(URGENT)))[0]
        label = "engine soft reset across a CCE"

        # Calibration of the write latency against the driver's first beat
        await RisingEdge(cocotb.top.clk_i)
        called = bench.cycle
        both, _ = await self.trace.write("SCRUB_INTERVAL", 0x1000)
        latency = both - called

        rounds = [("current", target) for target in range(-2, 9)]
        rounds += [("older", target) for target in range(1, 9)]
        rounds += [("newer", 3)]
        covered = {"current": set(), "older": set()}
        for number, (kind, target) in enumerate(rounds):
            self.block.settle()
            counter = self.block.regions[0].counter
            tag = {"current": counter, "older": counter + 8, "newer": counter + 1}[kind]
            cce = number % 8
            beats = cce_beats(0, cce, tag, self.random_llrs())
            user = beats[0]["user"]
            before = await self.stream_counts()
            start = len(bench.llr_beats)

            # Aim edge 0 at target cycles after the transfer of the first beat, which the
            # driver offers two edges after its start when idle is 0
            idle = latency - target - 2
            await RisingEdge(cocotb.top.clk_i)
            if idle >= 0:
                beats[0]["idle"] = idle
                driven = self.drive(beats)
                edge0, latest = await self.engine_reset_timed()
            else:
                driven = self.drive(beats)
                await ClockCycles(cocotb.top.clk_i, -idle)
                edge0, latest = await self.engine_reset_timed()
            reads = await self.wait_idle()
            reads.append(await self.status())
            step = f"{label}, {kind} tag {tag % 16}, CCE {cce}, aim {target}"
            self.require_reset_window(step, edge0, latest, reads)
            for _ in range(200):
                if driven.done():
                    break
                await ClockCycles(cocotb.top.clk_i, 10)
            if not driven.done() or driven.result() != len(beats):
                entry = await self.status()
                self.failures.append((step, "the remainder taken without a hold",
                                      f"{len(bench.llr_beats) - start} of 7 beats taken, "
                                      f"STATUS {self.hold_of(entry)}"))
                await self.recover(driven)
                continue
            await ClockCycles(cocotb.top.clk_i, 20)

            cycles = self.transfer_cycles(start)
            sent = sum(cycle <= latest + 1 for cycle in cycles)
            if kind != "newer":
                covered[kind].add(edge0 - cycles[0])
            outcomes = self.cut_outcomes(kind, user, sent)
            log = await self.pop_log()
            after = await self.stream_counts()
            counts = (after["malformed"] - before["malformed"], after["stale"] - before["stale"])
            if (counts, log) not in outcomes:
                self.failures.append((f"{step}: {sent} beats before edge 1 (beats in cycles "
                                      f"{cycles}, edge 0 from {edge0} to {latest})",
                                      f"one of {self.show(outcomes)}",
                                      (counts, [(hex(c), s, hex(i)) for c, s, i in log])))
            status = await self.status()
            if status["hold"] != NONE:
                self.failures.append((f"{step}: STATUS after the remainder", "NONE",
                                      self.hold_of(status)))

        for kind, wanted in (("current", range(0, 7)), ("older", range(1, 7))):
            missing = sorted(set(wanted) - covered[kind])
            if missing:
                self.failures.append((f"{label}: sweep of the {kind} tag", "edge 0 at every "
                                      f"offset {list(wanted)} from the first beat",
                                      f"offsets {sorted(covered[kind])}"))
        self.figures.update(write_latency=latency,
                            offsets={kind: sorted(values) for kind, values in covered.items()})

        # The held round left a valid slot, which FORCE clears
        self.block.settle()
        await self.force(0, self.block.regions[0].counter)
        self.block.settle()
        occasion = self.block.regions[0].counter
        self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 2), Candidate(6, 2)])
        await self.post_all([(URGENT, self.spec(setup, occasion, [Candidate(0, 4),
                                                                   Candidate(4, 2),
                                                                   Candidate(6, 2)]))])
        await self.drive(self.beats(self.items(0, occasion)))
        await self.finish_jobs(f"{label}: occasion {occasion} afterwards")

    @staticmethod
    def show(outcomes):
        return [(counts, [hex(entry[2]) for entry in log]) for counts, log in outcomes]

    @staticmethod
    def cut_outcomes(kind, user, sent):
        """(malformed, stale) counts and log entries allowed when sent beats were taken at
        the port before edge 1 and the slice held 0, 1 or 2 of them. A held newer CCE has
        none of its beats in the ingest and is current after the reset."""
        if kind == "newer":
            return [((0, 0), [])]
        outcomes = []
        for in_slice in range(min(2, sent) + 1):
            entered = sent - in_slice
            if entered == BEATS_PER_CCE:
                stale = kind == "older"
                log = [(LOG_STALE_CCE, SOURCE_INGEST, user)] if stale else []
                outcomes.append(((0, int(stale)), log))
            elif entered:
                count = BEATS_PER_CCE - entered
                outcomes.append(((1, 0), [(LOG_MALFORMED_CCE, SOURCE_INGEST,
                                           user | count << 16)]))
            elif kind == "current":
                outcomes.append(((0, 1), [(LOG_STALE_CCE, SOURCE_INGEST, user)]))
        return outcomes

    async def recover(self, driven):
        """FORCE region 0 until a remainder held by mistake is taken, so the sweep can go
        on."""
        for _ in range(8):
            if driven.done():
                break
            self.block.settle()
            await self.force(0, self.block.regions[0].counter)
            await ClockCycles(cocotb.top.clk_i, 50)
        await ClockCycles(cocotb.top.clk_i, 50)
        await self.pop_log()


# RST_NI WITH BEATS IN THE SLICE
@pyuvm.test()
class test_top_ingest_rst_slice(IngestTest):
    """IP1, IP5 and IP6. rst_ni while a held CCE of region 0 has its first two beats in the
    slice, and again while a CCE streams at one beat a cycle. The demapper is reset with
    the block. tready must be low in reset and during the zero fill, the first read of
    STATUS must give its reset value, a CCE waiting from the release must be taken in the
    first cycle with tready high, and the next occasion must decode as the model says with
    no CCE counted malformed or stale."""

    async def body(self):
        bench = self.bench
        for round_name in ("held", "streaming"):
            setup = (await self.program({0: Region(8)}))[0]
            for occasion in (0, 1):
                self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
            items = self.items(0, 0) + self.items(0, 1)
            driven = self.drive(self.beats(items, to_model=False))
            label = f"rst_ni with a {round_name} CCE"
            if round_name == "held":
                if not await self.wait_hold((NEWER, 0, 0, 1)):
                    self.failures.append((label, "STATUS shows the hold",
                                          [self.hold_of(e) for e in self.status_reads[-3:]]))
                    return
            else:
                await self.wait_beats(len(bench.llr_beats) + 17, STATUS_WAIT)
            await self.restart(label, setup.region, driven)

    async def restart(self, label, region, driven):
        """rst_ni for 8 cycles. The driver withdraws its beat one cycle into the reset, as a
        demapper reset with the block would, since tvalid may not fall without a transfer
        outside reset."""
        bench = self.bench
        dut = cocotb.top
        mark = bench.cycle
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await FallingEdge(dut.clk_i)
        self.driver.stop()
        await driven
        await ClockCycles(dut.clk_i, 7)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        bench.rings, bench.regions = {}, {}
        self.reset_model()

        # A CCE offered from the second cycle after the release of rst_ni, once the
        # stream source has restarted
        self.transmit(RegionSetup(0, region), 0, [Candidate(0, 4), Candidate(4, 4)])
        fresh = self.items(0, 0)
        start = len(bench.llr_beats)
        await RisingEdge(dut.clk_i)
        driven = self.drive(self.beats(fresh))
        first = await self.status()
        if first["word"] != STATUS_RESET_VALUE:
            self.failures.append((f"{label}: first STATUS read after rst_ni",
                                  hex(STATUS_RESET_VALUE), hex(first["word"])))
        setup = (await self.program({0: region}))[0]
        for ring in RINGS:
            await bench.setup_ring(ring, self.ring_log2)
        reads = [first] + await self.wait_idle(self.build.buf_words + 200)
        busy = [entry for entry in reads if entry["init"]]
        low = sorted(cycle for cycle in self.trace.reset_low if cycle > mark)
        high = low[-1] + 1
        self.require_ready(f"{label}: in reset", low[0], low[-1], 0)
        if busy:
            self.require_ready(f"{label}: zero fill", high, busy[-1]["cycle"] - 1, 0)
            for entry in busy:
                if entry["hold"] != RESET:
                    self.failures.append((f"{label}: STATUS in the zero fill", "RESET",
                                          self.hold_of(entry)))
        rise = self.trace.first_ready(high)
        bound = high + self.build.buf_words + 17
        if rise is None or rise > bound:
            self.failures.append((f"{label}: tready", f"high by cycle {bound}", rise))
        await self.post_all([(URGENT, self.spec(setup, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 0, [Candidate(4, 4)]))])
        await driven
        cycles = self.transfer_cycles(start)
        if cycles and rise is not None and cycles[0] != rise:
            self.failures.append((f"{label}: first beat after rst_ni", f"cycle {rise}",
                                  cycles[0]))
        await self.finish(label, dict(malformed=0, stale=0))

    def reset_model(self):
        self.block = occasions.Block(self.build.buf_words // WORDS_PER_SLOT)
        self.model_jobs = {}
        self.cce_llrs = {}
        self.posted = {ring: [] for ring in RINGS}
        self.records = {ring: [] for ring in RINGS}
        self.checked = {ring: 0 for ring in RINGS}
        self.cces_sent = 0



# SCRUB WRITE-BACK AND THE STREAM
@pyuvm.test()
class test_top_scrub_writeback_meets_stream(EngineResetTest):
    """IP2. SCRUB_INTERVAL 0. Each attempt starts the scrub walk at word 0 with the engine
    soft reset (scrubbing off), writes occasion A of region 0 with a single-bit error
    injected in CCE 3's first word (word 24), and releases A with FORCE. A calibration
    attempt then turns scrubbing on with the stream idle and counts the cycles until the
    correction is counted. Every other attempt streams region 1 at one beat a cycle and
    turns scrubbing on meanwhile, so the walk stands still, then leaves gap idle cycles and
    streams occasion B of region 0 at one beat a cycle, which writes word 24 again with
    B's LLRs of CCE 3, the negated LLRs of A's. A write-back of A's corrected word must be
    dropped, so the decode of B is the model's. The gaps run around the calibrated count
    and must include one that first counts the correction, where the scrub read of word
    24 falls at the end of the gap."""

    async def body(self):
        regs = self.bench.regs
        self.setups = await self.program({0: Region(4), 1: Region(16, base_slot=16)},
                                         ring_mask(URGENT))
        await regs.write("SCRUB_INTERVAL", 0)

        occasion, corrected = await self.write_flipped()
        enabled, _ = await self.trace.write("CTRL", self.bench.map.encode("CTRL",
                                                                           SCRUB_ENABLE=1))
        calibration = None
        for _ in range(2_000):
            cycle, value = await self.trace.read("CNT_ECC_CORRECTED")
            if value != corrected:
                calibration = cycle - enabled
                break
        if calibration is None:
            self.failures.append(("scrub calibration", "the injected error corrected by "
                                  "the scrubber", "not counted"))
            return
        await self.decode_clean(occasion, "scrub calibration")

        counted = {}
        for gap in range(max(1, calibration - 12), calibration + 7):
            counted[gap] = await self.attempt(gap)
        steps = [gap for gap in counted if counted[gap] and not counted.get(gap - 1, 1)]
        if not steps:
            self.failures.append(("scrub write-back sweep", "a gap that first counts the "
                                  "correction", counted))
        self.figures.update(calibration=calibration, corrected_by_gap=counted, window=steps)
        await self.pop_log()

    async def write_flipped(self):
        """Engine reset with scrubbing off, then occasion A with CCE 3's first word flipped
        and released. Returns A and CNT_ECC_CORRECTED."""
        regs = self.bench.regs
        await regs.write_fields("CTRL", SCRUB_ENABLE=0)
        await self.engine_reset_timed()
        await self.wait_idle()
        self.block.settle()
        occasion = self.block.regions[0].counter
        self.transmit(self.setups[0], occasion + 1, [Candidate(0, 4)])
        clean = self.cce_llrs[(0, occasion + 1)]
        flipped = dict(clean)
        flipped[3] = -clean[3]
        self.cce_llrs[(0, occasion)] = flipped
        await self.drive(self.beats(self.items(0, occasion, [0, 1, 2])))
        await ClockCycles(cocotb.top.clk_i, 20)
        await regs.write_fields("ECC_INJECT", SINGLE=1, BIT=37)
        await self.drive(self.beats(self.items(0, occasion, [3])))
        await ClockCycles(cocotb.top.clk_i, 20)
        await self.force(0, occasion)
        return occasion, await regs.read("CNT_ECC_CORRECTED")

    async def decode_clean(self, occasion, label):
        """Occasion B, one after A, streamed at one beat a cycle and decoded."""
        await self.drive(self.beats(self.items(0, occasion + 1)))
        await self.post_all([(URGENT, self.spec(self.setups[0], occasion + 1,
                                                [Candidate(0, 4)]))])
        await self.require_done(label)
        self.check()

    async def attempt(self, gap):
        bench = self.bench
        regs = bench.regs
        label = f"scrub write-back with a gap of {gap}"
        occasion, corrected = await self.write_flipped()

        other = self.block.regions[1].counter
        self.transmit(self.setups[1], other, [])
        busy = self.beats(self.items(1, other))
        later = self.beats(self.items(0, occasion + 1))
        later[0]["idle"] = gap
        start = len(bench.llr_beats)
        driven = self.drive(busy + later)
        await self.wait_beats(start + 3 * BEATS_PER_CCE, STATUS_WAIT)
        await regs.write_fields("CTRL", SCRUB_ENABLE=1)
        if len(bench.llr_beats) - start >= len(busy) - BEATS_PER_CCE:
            raise ValueError("scrubbing turned on too late in the busy stream")
        await driven
        cycles = self.transfer_cycles(start)
        self.require_full_rate(f"{label}: region 1", cycles[:len(busy)])
        self.require_full_rate(f"{label}: occasion B", cycles[len(busy):])
        idle = cycles[len(busy)] - cycles[len(busy) - 1] - 1
        if idle != gap:
            self.failures.append((f"{label}: stimulus", f"{gap} idle cycles", idle))

        await ClockCycles(cocotb.top.clk_i, 200)
        counted = await regs.read("CNT_ECC_CORRECTED") - corrected
        await self.post_all([(URGENT, self.spec(self.setups[0], occasion + 1,
                                                [Candidate(0, 4)]))])
        await self.require_done(label)
        self.check()
        await self.force(1, other)
        if await regs.read("CNT_ECC_UNCORRECTABLE"):
            self.failures.append((label, "no uncorrectable word", "counted"))
        if counted > 1:
            self.failures.append((f"{label}: CNT_ECC_CORRECTED", "up by at most 1", counted))
        return counted
