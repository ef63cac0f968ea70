import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from gsk_tb import model
from gsk_tb.top_env import NORMAL, URGENT
from top_occasion_tests import WORDS_PER_SLOT, OccasionTest

from gsk_model import occasions

Candidate = model.blind.Candidate
Region = model.coreset.Region
BEATS_PER_CCE = 7
SOURCE_INGEST = 1
LOG_MALFORMED_CCE = 0x40
LOG_STALE_CCE = 0x41
RELEASE_WAIT = 30_000  # cycles for an occasion's decodes and release
TAKE_WAIT = 3_000  # cycles for a CCE that must not be held off
TAG_OFFSETS = {"current": 0, "newer": 1, "older": 15}
SLICE_BEATS = 2  # beats of a held CCE that wait in the port's slice


def stream_user(region, cce, tag):
    """tuser[15:0] of a CCE, as the LLR stream tuser table lays it out."""
    return region | cce << 2 | (tag & 0xF) << 10


class StreamTest(OccasionTest):
    """Occasion test with an LLR source that never pauses, so that the gaps between CCEs are
    those the test makes."""

    def build_phase(self):
        super().build_phase()
        self.bench.llr.clear_pause_generator()
        self.valid_cycles = []

    async def run_phase(self):
        cocotb.start_soon(self.watch_valid())
        await super().run_phase()

    async def watch_valid(self):
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s_axis_llr_tvalid.value):
                self.valid_cycles.append(self.bench.cycle)

    # STREAM TIMING
    def first_valid_after(self, cycle):
        return next((seen for seen in self.valid_cycles if seen > cycle), None)

    def beats_of(self, start, position):
        """Accepted beats of the CCE at this position of the items sent from beat start."""
        first = start + BEATS_PER_CCE * position
        return self.bench.llr_beats[first:first + BEATS_PER_CCE]

    async def finish(self, label, before, jobs_label=None):
        """Every job done, every CCE taken, and records, counters and log as the model's."""
        await self.require_done(jobs_label or label)
        if not await self.stream_taken(TAKE_WAIT):
            self.failures.append((label, "every CCE taken", await self.snapshot()))
        self.check()
        await self.require_counters(label)
        await self.require_stream_counts(label, before)
        await self.require_log(label)

    def check_held(self, label, start, held, held_at, gap):
        """The CCE at position held of the items sent from beat start must be offered gap
        idle cycles after the beat before it, while occasion 0 is current, and no beat of it
        but the first two, which wait in the port's slice, may be taken before the release
        seen after cycle held_at."""
        previous = self.beats_of(start, held - 1)[-1][0]
        presented = self.first_valid_after(previous)
        seen = presented - previous - 1
        self.figures.update(gap=seen, presented=presented, released_after=held_at)
        if seen != gap:
            self.failures.append((f"{label}: stimulus", f"{gap} idle cycles",
                                  f"{seen} idle cycles"))
        if held_at is None or presented >= held_at:
            self.failures.append((f"{label}: stimulus", "CCE valid while occasion 0 is "
                                  "current", f"valid from cycle {presented}, release seen "
                                  f"after cycle {held_at}"))
        early = [cycle for cycle, _, _ in self.beats_of(start, held)[SLICE_BEATS:]
                 if held_at is not None and cycle < held_at]
        if early:
            self.failures.append((label, "held off behind its first two beats until occasion "
                                  "0 is released", f"{len(early)} later beats taken from cycle "
                                  f"{early[0]} (valid from {presented}), REGION_OCCASION "
                                  f"still 0 at cycle {held_at}"))

    async def wait_beats(self, count, limit):
        """Waits until count beats have been accepted; False after limit cycles."""
        for _ in range(limit):
            if len(self.bench.llr_beats) >= count:
                return True
            await RisingEdge(cocotb.top.clk_i)
        return len(self.bench.llr_beats) >= count

    async def send_after_gap(self, items, beats, gap):
        """Sends the items so that exactly gap cycles without tvalid follow the acceptance of
        beat number beats - 1."""
        if not await self.wait_beats(beats, RELEASE_WAIT):
            raise TimeoutError(f"{beats} beats not accepted before the gap")
        for _ in range(gap):
            await FallingEdge(cocotb.top.clk_i)
        self.send(items)

    async def watch_release(self, region, occasion, limit=RELEASE_WAIT):
        """Reads REGION_OCCASION back to back until it leaves occasion.

        Returns the issue cycle of the last read that still returned occasion. A beat
        accepted before that cycle was accepted while occasion was current.
        """
        bench = self.bench
        held_at = None
        end = bench.cycle + limit
        while bench.cycle < end:
            issued = bench.cycle
            counter = await bench.regs.read("OCCASION", region=region)
            if counter != occasion & 0xFF:
                return held_at
            held_at = issued
        raise TimeoutError(f"region {region} occasion {occasion} not released in {limit} "
                           f"cycles: {await self.snapshot()}")

    def require_held_by_model(self, items, position):
        """The model without jobs must stop the stream exactly at the item at position."""
        probe = occasions.Block(self.build.buf_words // WORDS_PER_SLOT)
        for index, state in enumerate(self.block.regions):
            probe.set_slots(index, state.base_slot, state.cce_count)
            probe.set_ring_mask(index, state.ring_mask)
        for region, cce, occasion, _ in items:
            probe.send(region, cce, occasion)
        probe.settle()
        region, cce, occasion, _ = items[position]
        if len(probe.stream) != len(items) - position or \
                probe.stream[0] != (region, cce, occasion % 16):
            raise ValueError(f"the model does not hold item {position} first: {probe.stream}")

    # COUNTERS AND LOG
    async def stream_counts(self):
        regs = self.bench.regs
        return dict(malformed=await regs.read("CNT_MALFORMED_CCE"),
                    stale=await regs.read("CNT_STALE_CCE"))

    async def require_stream_counts(self, label, before):
        self.block.settle()
        after = await self.stream_counts()
        want = dict(malformed=len(self.block.malformed_cces), stale=len(self.block.stale_cces))
        seen = {key: after[key] - before[key] for key in want}
        if seen != want:
            self.failures.append((f"{label}: CNT_MALFORMED_CCE and CNT_STALE_CCE",
                                  f"up by {want}", seen))

    async def require_log(self, label):
        """Pops the error log and compares it with the model's discarded CCEs."""
        self.block.settle()
        malformed = [dict(code=LOG_MALFORMED_CCE, source=SOURCE_INGEST, seq_valid=0,
                          info=stream_user(*cce) | BEATS_PER_CCE << 16)
                     for cce in self.block.malformed_cces]
        stale = [dict(code=LOG_STALE_CCE, source=SOURCE_INGEST, seq_valid=0,
                      info=stream_user(*cce)) for cce in self.block.stale_cces]
        if malformed and stale:
            raise ValueError("the log order of malformed and stale CCEs is not tracked")
        want = malformed + stale
        regs = self.bench.regs
        regmap = self.bench.map
        count = await regs.read_field("ERRLOG_STATUS", "COUNT")
        seen = []
        for _ in range(count):
            word = await regs.read("ERRLOG_CODE")
            seen.append(dict(code=regmap.decode("ERRLOG_CODE", word, "CODE"),
                             source=regmap.decode("ERRLOG_CODE", word, "SOURCE"),
                             seq_valid=regmap.decode("ERRLOG_CODE", word, "SEQ_VALID"),
                             info=await regs.read("ERRLOG_INFO")))
            await regs.write("ERRLOG_POP", 1)
        if seen != want:
            self.failures.append((f"{label}: error log", want, seen))


# FIRST-BEAT HOLD-OFF
class HoldOffTest(StreamTest):
    """Occasion 1's CCEs queued behind occasion 0's on region 0, jobs of both occasions
    posted before the stream. The CCE that follows occasion 0's last CCE is held off at its
    first beat, with its first two beats in the port's slice, until occasion 0 is released
    by its jobs, and occasion 1 decodes as the model says.

    gap is the number of idle cycles before the held CCE (None queues everything at once),
    and duplicate puts a second copy of occasion 0's CCE 3 in front of occasion 1.
    """

    gap = None
    duplicate = False

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in (0, 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(URGENT, self.spec(setup, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 0, [Candidate(4, 4)])),
                             (URGENT, self.spec(setup, 1, [Candidate(4, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(0, 4), Candidate(4, 2)]))])
        before = await self.stream_counts()

        current = self.items(0, 0)
        later = (self.items(0, 0, [3]) if self.duplicate else []) + self.items(0, 1)
        held = len(current)
        self.require_held_by_model(current + later, held)
        start = len(bench.llr_beats)
        if self.gap is None:
            self.send(current + later)
        else:
            self.send(current)
            await self.send_after_gap(later, start + BEATS_PER_CCE * held, self.gap)
        what = "copy of occasion 0 CCE 3" if self.duplicate else "occasion 1 CCE 0"
        label = f"region 0 {what} after occasion 0's last CCE, gap {self.gap or 0}"

        held_at = await self.watch_release(0, 0)
        if not await self.stream_taken(RELEASE_WAIT):
            self.failures.append((label, "every beat taken after the release",
                                  await self.snapshot()))
            return
        self.check_held(label, start, held, held_at, self.gap or 0)

        await self.require_done(f"{label}: jobs of both occasions")
        self.check()
        await self.require_counters(label)
        await self.require_stream_counts(label, before)
        await self.require_log(label)


@pyuvm.test()
class test_top_stream_holdoff_back_to_back(HoldOffTest):
    """Occasion 1 CCE 0 follows occasion 0's last CCE with no idle cycle."""


@pyuvm.test()
class test_top_stream_holdoff_gap_one(HoldOffTest):
    """One idle cycle before occasion 1 CCE 0."""

    gap = 1


@pyuvm.test()
class test_top_stream_holdoff_gap_several(HoldOffTest):
    """Five idle cycles before occasion 1 CCE 0."""

    gap = 5


@pyuvm.test()
class test_top_stream_holdoff_valid_slot(HoldOffTest):
    """A second copy of occasion 0 CCE 3 follows occasion 0's last CCE back to back. Its
    slot is valid, so it is held off until the release and is then stale."""

    duplicate = True


# MALFORMED BY REGION
class MalformedRegionTest(StreamTest):
    """A CCE of an illegal region between region 0's CCEs 5 and 6, on slot 5.

    With kind "overlap", region 1 at slots 4 to 11 is refused (OVERLAP 1) and the CCE is
    its CCE 1. With kind "empty", region 2 has CCE_COUNT 0 and base slot 2 and the CCE is
    its CCE 3. Whatever its tag, the CCE is malformed: taken to its tlast without a hold,
    counted and logged as malformed and never as stale. Region 0's CCE 5 keeps its LLRs,
    so both candidates decode as the model says.
    """

    kind = "overlap"
    age = "current"

    async def body(self):
        bench = self.bench
        regs = bench.regs
        if self.kind == "overlap":
            index, cce, bad = 1, 1, Region(8, base_slot=4)
        else:
            index, cce, bad = 2, 3, Region(0, base_slot=2)
        setups = await self.program({0: Region(8), index: bad})
        flag = await regs.read_field("RINGS", "OVERLAP", region=index)
        if flag != int(self.block.overlap(index)):
            self.failures.append((f"region {index} {self.kind}",
                                  f"OVERLAP {int(self.block.overlap(index))}", flag))
        if self.block.region_legal(index):
            raise ValueError(f"region {index} is legal in the model")

        legal = setups[0]
        self.transmit(legal, 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(URGENT, self.spec(legal, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(legal, 0, [Candidate(4, 4)]))])
        before = await self.stream_counts()

        counter = self.block.regions[index].counter
        tag = (counter + TAG_OFFSETS[self.age]) % 16
        junk = self.rng.integers(-31, 32, 108)
        items = self.items(0, 0, range(6)) + [(index, cce, tag, junk)] + self.items(0, 0, [6, 7])
        label = f"region {index} ({self.kind}) CCE {cce} with a {self.age} tag {tag}"
        start = len(bench.llr_beats)
        self.send(items)

        if not await self.wait_beats(start + BEATS_PER_CCE * 7, TAKE_WAIT):
            taken = len(self.beats_of(start, 6))
            self.failures.append((label, f"taken to its tlast within {TAKE_WAIT} cycles",
                                  f"{taken} beats taken, REGION_OCCASION "
                                  f"{await self.counters(range(occasions.NUM_REGIONS))}"))
            await self.force(index, counter)
            await self.wait_beats(start + BEATS_PER_CCE * 7, TAKE_WAIT)
        beats = self.beats_of(start, 6)
        users = [user & 0xFFFF for _, user, _ in beats]
        lasts = [last for _, _, last in beats]
        if users != [stream_user(index, cce, tag)] * BEATS_PER_CCE or lasts[-1:] != [1]:
            self.failures.append((f"{label}: beats", "7 beats of its tag, tlast on the 7th",
                                  list(zip(users, lasts))))

        await self.finish(label, before, f"{label}: region 0 jobs behind it")


@pyuvm.test()
class test_top_stream_overlap_current(MalformedRegionTest):
    kind = "overlap"
    age = "current"


@pyuvm.test()
class test_top_stream_overlap_older(MalformedRegionTest):
    kind = "overlap"
    age = "older"


@pyuvm.test()
class test_top_stream_overlap_newer(MalformedRegionTest):
    kind = "overlap"
    age = "newer"


@pyuvm.test()
class test_top_stream_empty_region_current(MalformedRegionTest):
    kind = "empty"
    age = "current"


@pyuvm.test()
class test_top_stream_empty_region_older(MalformedRegionTest):
    kind = "empty"
    age = "older"


@pyuvm.test()
class test_top_stream_empty_region_newer(MalformedRegionTest):
    kind = "empty"
    age = "newer"
