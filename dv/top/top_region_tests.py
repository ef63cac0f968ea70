import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import NORMAL, URGENT
from top_occasion_tests import RINGS
from top_stream_tests import (BEATS_PER_CCE, RELEASE_WAIT, TAG_OFFSETS, TAKE_WAIT, StreamTest,
                              stream_user)

from gsk_model import occasions

Candidate = model.blind.Candidate
Region = model.coreset.Region
DECODE_WAIT = 4_000  # cycles in which a job with valid CCEs would have its record
ILLEGAL_DURATION = 0


# CCES OF ILLEGAL REGIONS
class IllegalRegionTest(StreamTest):
    """Region 1 is illegal for one reason only and region 0 is legal at slots 0 to 7.

    Three CCEs of region 1, with a current, a newer and an older tag, are sent between
    region 0's CCEs. Each must be taken to its tlast without waiting for a release, and
    counted and logged as malformed. Region 0's candidates decode as the model says, and a
    job naming region 1 ends BAD_REGION.

    settings maps a build to (BASE_SLOT, CCE_COUNT, CCE indices of the three CCEs), and
    duration is the DURATION written to region 1 after it is set up.
    """

    settings = {}
    duration = None

    async def body(self):
        bench = self.bench
        regs = bench.regs
        base_slot, cce_count, cces = self.settings[self.build.name]
        setups = await self.program({0: Region(8), 1: Region(cce_count, base_slot=base_slot)})
        if self.duration is not None:
            await regs.write_fields("MAP", region=1, DURATION=self.duration)
            self.block.set_map(1, duration=self.duration)
        if self.block.region_legal(1) or self.block.overlap(1):
            raise ValueError("region 1 must be illegal, and not by an overlap")
        flag = await regs.read_field("RINGS", "OVERLAP", region=1)
        if flag:
            self.failures.append(("region 1 clear of region 0", "OVERLAP 0", flag))

        legal = setups[0]
        self.transmit(legal, 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(URGENT, self.spec(setups[1], 0, [Candidate(0, 4)])),
                             (URGENT, self.spec(legal, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(legal, 0, [Candidate(4, 4)]))])
        before = await self.stream_counts()

        counter = self.block.regions[1].counter
        bad = [(1, cce, (counter + TAG_OFFSETS[age]) % 16, self.rng.integers(-31, 32, 108))
               for cce, age in zip(cces, ("current", "newer", "older"))]
        items = (self.items(0, 0, range(3)) + bad[:1] + self.items(0, 0, [3, 4]) + bad[1:2]
                 + self.items(0, 0, [5]) + bad[2:] + self.items(0, 0, [6, 7]))
        label = (f"region 1 at BASE_SLOT {base_slot}, CCE_COUNT {cce_count}, DURATION "
                 f"{1 if self.duration is None else self.duration}")
        start = len(bench.llr_beats)
        self.send(items)

        if not await self.wait_beats(start + BEATS_PER_CCE * len(items), TAKE_WAIT):
            taken = len(bench.llr_beats) - start
            self.failures.append((label, f"every beat taken within {TAKE_WAIT} cycles",
                                  f"{taken} of {BEATS_PER_CCE * len(items)} beats taken, "
                                  f"REGION_OCCASION "
                                  f"{await self.counters(range(occasions.NUM_REGIONS))}"))
            await self.force(1, counter)
            await self.force(1, counter + 1)
            await self.wait_beats(start + BEATS_PER_CCE * len(items), RELEASE_WAIT)
        for position, item in enumerate(items):
            region, cce, tag, _ = item
            if region != 1:
                continue
            beats = self.beats_of(start, position)
            users = [user & 0xFFFF for _, user, _ in beats]
            lasts = [last for _, _, last in beats]
            if users != [stream_user(region, cce, tag)] * BEATS_PER_CCE or lasts[-1:] != [1]:
                self.failures.append((f"{label}: CCE {cce} tag {tag}",
                                      "7 beats of its tag, tlast on the 7th",
                                      list(zip(users, lasts))))

        await self.require_done(f"{label}: region 0 jobs around it")
        self.check()
        await self.require_counters(label)
        await self.require_stream_counts(label, before)
        await self.require_log(label)


@pyuvm.test()
class test_top_region_past_end(IllegalRegionTest):
    """The region runs past the end of the buffer. Its first CCE sits on a slot inside the
    buffer and the others beyond it."""

    settings = {"large": (250, 16, (2, 9, 15)), "small": (60, 8, (1, 5, 7))}


@pyuvm.test()
class test_top_region_beyond_end(IllegalRegionTest):
    """The region starts at the first slot past the end of the small build's buffer."""

    settings = {"small": (64, 4, (0, 2, 3))}


@pyuvm.test()
class test_top_region_bad_duration(IllegalRegionTest):
    """The region is illegal by DURATION 0 alone, on slots 8 to 15."""

    settings = {"large": (8, 8, (0, 3, 7)), "small": (8, 8, (0, 3, 7))}
    duration = ILLEGAL_DURATION


# VALID SLOTS OF A MOVED OR REFUSED REGION
class SlotsTest(StreamTest):
    async def send_unclaimed(self, region, occasion):
        """Sends every CCE of an occasion that no job names and waits until all are taken."""
        start = len(self.bench.llr_beats)
        items = self.items(region, occasion)
        self.send(items)
        if not await self.wait_beats(start + BEATS_PER_CCE * len(items), TAKE_WAIT):
            raise TimeoutError(f"region {region} CCEs not taken: {await self.snapshot()}")
        self.block.settle()

    async def require_no_record(self, label):
        """No job may have a record before its own CCEs are sent."""
        await ClockCycles(cocotb.top.clk_i, DECODE_WAIT)
        for ring in RINGS:
            await self.read_records(ring)
        before = len(self.failures)
        self.check()
        if len(self.failures) > before:
            stimulus, expected, seen = self.failures[-1]
            self.failures[-1] = (f"{label}: {stimulus}", expected, seen)


@pyuvm.test()
class test_top_region_moved(SlotsTest):
    """Region 0 fills slots 0 to 7 in occasion 0, with no job, is released by FORCE and is
    then moved to slots 16 to 23. Region 1 takes slots 0 to 7 and its occasion 0 jobs are
    posted. They must wait for region 1's own CCEs and decode them, with no CCE stale."""

    async def body(self):
        bench = self.bench
        setups = await self.program({0: Region(8)})
        self.transmit(setups[0], 0)
        before = await self.stream_counts()
        await self.send_unclaimed(0, 0)
        await self.force(0, 0)

        await bench.setup_region(0, Region(8, base_slot=16))
        self.block.set_slots(0, 16, 8)
        setups[1] = await bench.setup_region(1, Region(8, base_slot=0))
        self.block.set_slots(1, 0, 8)
        self.block.set_ring_mask(1, setups[1].rings)
        self.transmit(setups[1], 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(URGENT, self.spec(setups[1], 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setups[1], 0, [Candidate(4, 4)]))])
        label = "region 1 on the slots that region 0 filled, released and left"
        await self.require_no_record(label)

        self.send(self.items(1, 0))
        await self.finish(label, before)


@pyuvm.test()
class test_top_region_refused_after_valid(SlotsTest):
    """Region 1 fills slots 8 to 15 in occasion 0, with no job, and is released by FORCE.
    Region 0 is then moved onto slots 8 to 15, so region 1 is refused. Region 0's jobs must wait for region 0's own CCEs
    and decode them, and a job naming region 1 ends BAD_REGION."""

    async def body(self):
        bench = self.bench
        regs = bench.regs
        setups = await self.program({0: Region(8), 1: Region(8, base_slot=8)})
        self.transmit(setups[1], 0)
        before = await self.stream_counts()
        await self.send_unclaimed(1, 0)
        await self.force(1, 0)

        setups[0] = await bench.setup_region(0, Region(8, base_slot=8))
        self.block.set_slots(0, 8, 8)
        flags = [await regs.read_field("RINGS", "OVERLAP", region=r) for r in (0, 1)]
        want = [int(self.block.overlap(r)) for r in (0, 1)]
        if flags != want:
            self.failures.append(("region 0 moved onto region 1", f"OVERLAP {want}", flags))
        self.transmit(setups[0], 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(URGENT, self.spec(setups[1], 0, [Candidate(0, 4)])),
                             (URGENT, self.spec(setups[0], 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setups[0], 0, [Candidate(4, 4)]))])
        label = "region 0 moved onto the released slots of region 1"
        await self.require_no_record(label)

        self.send(self.items(0, 0))
        await self.finish(label, before)


# REPEATED CCES
class RepeatTest(StreamTest):
    """Region 0's CCEs in the order given, then a second copy of CCE repeated with other
    LLRs. The copy's slot is valid, so it is held off from its first beat until the release
    of occasion 0, and is then taken and counted stale. The candidates decode the first
    copy."""

    order = ()
    repeated = None
    candidates = ()

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8)}))[0]
        self.transmit(setup, 0, self.candidates)
        await self.post_all([(ring, self.spec(setup, 0, [candidate]))
                             for ring, candidate in zip(RINGS, self.candidates)])
        before = await self.stream_counts()

        repeated = self.repeated
        copy = (0, repeated, 0, self.rng.integers(-31, 32, 108))
        items = self.items(0, 0, self.order) + [copy]
        held = len(items) - 1
        self.require_held_by_model(items, held)
        label = f"region 0 CCEs {list(self.order)}, then CCE {repeated} again"
        start = len(bench.llr_beats)
        self.send(items)

        held_at = await self.watch_release(0, 0)
        if not await self.stream_taken(RELEASE_WAIT):
            self.failures.append((label, "every beat taken after the release",
                                  await self.snapshot()))
            return
        self.check_held(label, start, held, held_at, 0)

        await self.require_done(f"{label}: jobs")
        self.check()
        await self.require_counters(label)
        await self.require_stream_counts(label, before)
        await self.require_log(label)


@pyuvm.test()
class test_top_region_repeat_back_to_back(RepeatTest):
    """CCE 7 is sent twice with no idle cycle between the copies."""

    order = tuple(range(8))
    repeated = 7
    candidates = (Candidate(0, 4), Candidate(4, 4))


@pyuvm.test()
class test_top_region_repeat_out_of_order(RepeatTest):
    """CCEs 5, 2 and 4, then 5 again."""

    order = (5, 2, 4)
    repeated = 5
    candidates = (Candidate(4, 2), Candidate(2, 1))
