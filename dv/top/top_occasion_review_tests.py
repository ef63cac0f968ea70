import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import BOTH_RINGS, DESC_BYTES, NORMAL, URGENT, ring_mask
from top_occasion_tests import HANG_WAIT, POLL, RINGS, WORDS_PER_SLOT, OccasionTest

from gsk_model import occasions

Candidate = model.blind.Candidate
Region = model.coreset.Region
TABLE_READ_ERROR = 0x29
DESC_HOLD = 1500  # cycles each beat of a held descriptor waits in memory
SLICE_BEATS = 2  # beats of a held CCE that wait in the port's slice


class ReviewBlock(occasions.Block):
    """The occasion model with a ring disabled by ENABLE."""

    def disable(self, ring_index):
        self.rings[ring_index].enabled = False


class ReviewTest(OccasionTest):
    def build_phase(self):
        super().build_phase()
        self.block = ReviewBlock(self.build.buf_words // WORDS_PER_SLOT)

    async def run_phase(self):
        for name, value in (("TABLE_READ_ERROR", TABLE_READ_ERROR),):
            if self.bench.map.code(name) != value:
                self.failures.append((f"code {name}", f"{value:#x} as in the tests",
                                      f"{self.bench.map.code(name):#x}"))
        await super().run_phase()

    # FAULTS
    def next_entry(self, ring):
        state = self.bench.rings[ring]
        return state.desc_base + DESC_BYTES * (state.prod % state.size)

    def post_table_error(self, ring, spec):
        self.post(ring, spec)
        self.bench.ram.fail_reads(spec.table_addr, 16, times=1)
        self.model_jobs[id(spec)].rejection = TABLE_READ_ERROR
        spec.rejection_info = 0
        spec.info_mask = 0
        return spec

    def post_read_error(self, ring, spec):
        self.bench.ram.fail_reads(self.next_entry(ring), DESC_BYTES, times=1)
        self.post(ring, spec)
        self.model_jobs[id(spec)].read_error = True
        spec.expect_tag = 0
        spec.expect_opcode = 0
        spec.info_mask = 0
        return spec

    async def set_watchdog(self, limit):
        regs = self.bench.regs
        await regs.write("WATCHDOG_LIMIT", limit)
        control = await regs.read("CTRL")
        await regs.write("CTRL", control | self.bench.map.value("CTRL_WATCHDOG_ENABLE_MASK"))

    # WAITING
    async def idle(self, cycles):
        await ClockCycles(cocotb.top.clk_i, cycles)

    async def wait_records(self, counts, label, wait=HANG_WAIT):
        """Reads records until ring r has counts[r] of them; a failure when nothing moves."""
        quiet = 0
        while any(len(self.records[ring]) < count for ring, count in counts.items()):
            moved = 0
            for ring in counts:
                moved += await self.read_records(ring)
            quiet = 0 if moved else quiet + POLL
            if quiet >= wait:
                self.failures.append((label, f"job records {counts}",
                                      f"nothing moved for {wait} cycles: "
                                      f"{await self.snapshot()}"))
                return False
            await self.idle(POLL)
        return True

    async def require_held(self, label, cycles=2000):
        """The queued CCEs must stay in the stream, as the model holds them."""
        self.block.settle()
        if not self.block.stream:
            raise ValueError("the model takes every queued CCE")
        if await self.stream_taken(cycles):
            self.failures.append((label, "CCEs held off (tready low)", "all taken"))

    async def require_taken(self, label, cycles=HANG_WAIT):
        if not await self.stream_taken(cycles):
            self.failures.append((label, "every CCE taken", await self.snapshot()))

    async def wait_release(self, region, occasion, start, limit=HANG_WAIT):
        """Reads REGION_OCCASION back to back until it leaves occasion; returns the new value.

        A beat of the next occasion taken before a read that still returns occasion was
        taken while that occasion was current, which the stream must hold off. Only the
        first two beats of the next occasion's first CCE may be, as they wait in the port's
        slice.
        """
        bench = self.bench
        tag = (occasion + 1) & 0xF
        reported = False
        end = bench.cycle + limit
        while bench.cycle < end:
            issued = bench.cycle
            counter = await bench.regs.read("OCCASION", region=region)
            if counter != occasion & 0xFF:
                return counter
            later = [cycle for cycle, tuser, _ in bench.llr_beats[start:]
                     if bench.map.decode("LLR_TUSER", tuser, "REGION") == region
                     and bench.map.decode("LLR_TUSER", tuser, "OCCASION") == tag]
            early = [cycle for cycle in later[SLICE_BEATS:] if cycle < issued]
            if early and not reported:
                reported = True
                self.failures.append((
                    f"region {region} CCEs of occasion {occasion + 1} queued behind {occasion}",
                    f"held off behind its first two beats until the release of {occasion}",
                    f"{len(early)} beats taken from cycle {early[0]}, REGION_OCCASION still "
                    f"{occasion} at cycle {issued}"))
        raise TimeoutError(f"region {region} occasion {occasion} not released in {limit} "
                           f"cycles: {await self.snapshot()}")


# CLOSING JOBS THAT END EARLY
@pyuvm.test()
class test_top_occasion_closing_job_errors(ReviewTest):
    """RV1: the urgent ring's closing job of a split occasion never reaches the scheduler.

    In occasion 0 it ends TABLE_READ_ERROR, in occasion 1 it fails validation
    (BAD_LIST_SIZE) and in occasion 2 its descriptor read ends DESC_READ_ERROR. Each time
    the normal ring's job decodes, the release waits with the next occasion's CCE 0 held
    off, and FORCE naming the occasion, written once every job has its record, releases
    it with no further record.

    Then, under a watchdog limit of 10,000 cycles, the urgent ring closes occasion 3 with an
    empty job and posts its closing job of occasion 4 with candidates. That job holds no
    task while occasion 4 is newer, so the watchdog never counts and the job has no record
    after twice the limit. Occasion 3 is released by the normal ring's job, the urgent job
    then decodes occasion 4, and its closing counts with the normal ring's job without
    FORCE.
    """

    watchdog_limit = 10_000

    async def body(self):
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in range(5):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        held = set()

        async def phase(occasion, urgent, normal, label):
            for ring, spec, fault in urgent:
                if fault == "table":
                    self.post_table_error(ring, spec)
                elif fault == "descriptor":
                    self.post_read_error(ring, spec)
                else:
                    self.post(ring, spec)
            await self.bench.doorbell(URGENT)
            await self.post_all(normal)
            self.send(self.items(0, occasion, [c for c in range(8) if c not in held]))
            await self.require_done(f"{label}: other jobs' records")
            await self.idle(2000)
            self.check()
            await self.require_counters(f"{label}: release waits")

            self.send(self.items(0, occasion + 1, [0]))
            held.clear()
            held.add(0)
            await self.require_held(f"{label}: CCE 0 of occasion {occasion + 1} before FORCE")
            await self.force(0, occasion)
            await self.require_taken(f"{label}: CCE 0 of occasion {occasion + 1} after FORCE")
            await self.idle(500)
            await self.read_records(URGENT)
            await self.read_records(NORMAL)
            self.check()
            await self.require_counters(f"{label}: after FORCE")

        await phase(0, [(URGENT, self.spec(setup, 0, [Candidate(4, 4)], last_of_occasion=False),
                         None),
                        (URGENT, self.spec(setup, 0, [Candidate(0, 2)]), "table")],
                    [(NORMAL, self.spec(setup, 0, [Candidate(0, 4)]))],
                    "closing job with TABLE_READ_ERROR")
        await phase(1, [(URGENT, self.spec(setup, 1, [Candidate(0, 4)], last_of_occasion=False),
                         None),
                        (URGENT, self.spec(setup, 1, [Candidate(4, 4)], list_size=3), None)],
                    [(NORMAL, self.spec(setup, 1, [Candidate(4, 4), Candidate(0, 1)]))],
                    "closing job failing validation")
        await phase(2, [(URGENT, self.spec(setup, 2, [Candidate(0, 4)]), "descriptor")],
                    [(NORMAL, self.spec(setup, 2, [Candidate(0, 4), Candidate(4, 4)]))],
                    "closing job with DESC_READ_ERROR")

        # Closing job one occasion ahead under the watchdog
        await self.set_watchdog(self.watchdog_limit)
        ahead = self.spec(setup, 4, [Candidate(0, 4), Candidate(4, 2)])
        await self.post_all([(URGENT, self.closing(setup, 3)), (URGENT, ahead)])
        await self.wait_records({URGENT: len(self.posted[URGENT]) - 1},
                                "empty closing job of occasion 3")
        await self.idle(2 * self.watchdog_limit)
        self.block.settle()
        await self.read_records(URGENT)
        self.check()
        await self.require_counters("occasion 4 job waits untimed while newer")

        await self.post_all([(NORMAL, self.spec(setup, 3, [Candidate(0, 4), Candidate(4, 4)]))])
        self.send(self.items(0, 3, range(1, 8)))
        await self.require_done("occasion 3 released", rings=(NORMAL,))
        await self.idle(2000)
        self.check()
        await self.require_counters("occasion 4 waits for its CCEs")

        await self.post_all([(NORMAL, self.spec(setup, 4, [Candidate(0, 4)]))])
        self.send(self.items(0, 4))
        await self.require_done("occasion 4 closed by the normal ring")
        await self.idle(500)
        self.check()
        await self.require_counters("after occasion 4")
        self.figures["releases"] = self.block.releases


@pyuvm.test()
class test_top_occasion_job_after_closing_job(ReviewTest):
    """RV2: the normal ring has closed occasion 0, and the urgent ring posts its empty
    closing job and then a job with candidates.

    The second descriptor is held in memory, so the closing job resolves and releases the
    occasion first, and the second job ends STALE_OCCASION although occasion 0's CCEs were
    all written. In occasion 1 the same jobs are posted in the rule's order and decode.
    """

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8)}))[0]
        self.transmit(setup, 0, [Candidate(0, 4), Candidate(4, 4)])
        self.transmit(setup, 1, [Candidate(0, 4), Candidate(4, 4)])
        self.send(self.items(0, 0))
        await self.require_taken("occasion 0 CCEs")
        await self.post_all([(NORMAL, self.closing(setup, 0))])
        await self.require_done("normal ring's empty closing job")

        self.post(URGENT, self.closing(setup, 0))
        self.block.settle()
        bench.ram.slow_reads(self.next_entry(URGENT), DESC_BYTES, DESC_HOLD)
        self.post(URGENT, self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)]))
        await bench.doorbell(URGENT)
        await self.require_done("job accepted after its occasion's release",
                                wait=HANG_WAIT + 8 * DESC_HOLD)
        bench.ram.slow_ranges.clear()
        self.check()
        await self.require_counters("after the closing job of occasion 0")

        await self.post_all([(URGENT, self.spec(setup, 1, [Candidate(0, 4), Candidate(4, 4)],
                                                last_of_occasion=False)),
                             (URGENT, self.closing(setup, 1)),
                             (NORMAL, self.closing(setup, 1))])
        self.send(self.items(0, 1))
        await self.require_done("occasion 1 in the rule's order")
        self.check()
        await self.require_counters("after occasion 1")


# REGION WRITES UNDER TRAFFIC
@pyuvm.test()
class test_top_region_overlap_under_traffic(ReviewTest):
    """RV3: region 0 is written over region 1's slots while a job of region 1 waits.

    Region 1 (slots 8 to 15, normal ring) has a validated job waiting for its CCEs. Region
    0 is then written to the same slots for the urgent ring, which refuses region 1. Region
    0's CCEs carry a PDCCH on the CCEs that the waiting job names, with its RNTI and size,
    so a dispatch of that job would detect it. Region 0's jobs decode, and the waiting job
    decodes nothing and reads WITHDRAWN after FORCE.
    """

    async def body(self):
        bench = self.bench
        regs = bench.regs
        late = (await self.program({1: Region(8, base_slot=8)}, ring_mask(NORMAL)))[1]
        waiting = self.spec(late, 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(NORMAL, waiting)])
        await self.idle(1000)
        in_flight = await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=NORMAL)
        if in_flight != 1:
            self.failures.append(("region 1 job without CCEs", "IN_FLIGHT 1", in_flight))
        self.block.settle()

        lower = (await self.program({0: Region(8, base_slot=8)}, ring_mask(URGENT)))[0]
        flags = [await regs.read_field("RINGS", "OVERLAP", region=index) for index in (0, 1)]
        want = [int(self.block.overlap(index)) for index in (0, 1)]
        if flags != want:
            self.failures.append(("region 0 written over region 1's slots", f"OVERLAP {want}",
                                  flags))
        self.transmit(lower, 0, [Candidate(0, 4), Candidate(4, 2)])
        await self.post_all([(URGENT, self.spec(lower, 0, [Candidate(0, 4)],
                                                last_of_occasion=False)),
                             (URGENT, self.spec(lower, 0, [Candidate(4, 2), Candidate(4, 4)]))])
        self.send(self.items(0, 0))
        await self.require_done("region 0 jobs", rings=(URGENT,))
        await self.idle(3000)
        await self.read_records(NORMAL)
        self.check()
        await self.require_counters("region 0 released, region 1 refused")

        await self.force(1, 0)
        await self.require_done("region 1 job after FORCE")
        self.check()
        await self.require_counters("after FORCE of region 1")


# OCCASION COUNTER
@pyuvm.test()
class test_top_occasion_counter_wrap(ReviewTest):
    """RV4: occasions 250 to 260 of one region, split over both rings, with each
    occasion's jobs posted while the one before is current.

    Across the wrap from 255 to 0 a job naming the next occasion is newer, so no job ends
    STALE_OCCASION and the counter reads 5 at the end.
    """

    first = 250
    count = 11

    async def body(self):
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in range(self.first):
            await self.force(0, occasion)
        await self.require_counters(f"{self.first} FORCE writes")
        numbers = [(self.first + index) % 256 for index in range(self.count)]
        jobs = {}
        for occasion in numbers:
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
            jobs[occasion] = [(URGENT, self.spec(setup, occasion, [Candidate(0, 4)])),
                              (NORMAL, self.spec(setup, occasion, [Candidate(4, 4),
                                                                   Candidate(0, 2)]))]

        await self.post_all(jobs[numbers[0]] + jobs[numbers[1]])
        for index, occasion in enumerate(numbers):
            self.send(self.items(0, occasion))
            want = {ring: index + 1 for ring in RINGS}
            if not await self.wait_records(want, f"occasion {occasion}"):
                break
            self.check()
            if index + 2 < len(numbers):
                await self.post_all(jobs[numbers[index + 2]])
        await self.require_done("every occasion through the wrap")
        self.check()
        stale = [spec.seq for ring in RINGS for spec, record in
                 zip(self.posted[ring], self.records[ring])
                 if record["status"] == occasions.STALE_OCCASION]
        if stale:
            self.failures.append(("jobs posted one occasion ahead across the wrap",
                                  "no STALE_OCCASION", f"seq {stale}"))
        await self.require_counters("after occasion 260")


@pyuvm.test()
class test_top_occasion_skipped_by_demapper(ReviewTest):
    """RV5: the demapper sends no CCE of region A's occasion 1.

    The stream is A0, B0 CCEs 0 to 3, A2, then B0 CCEs 4 to 7. A1 is placed at A2's first
    CCE, which comes before B0's last CCE, so each ring posts A0's jobs, its empty closing
    job of A1, B0's jobs and A2's jobs, in that order, all before the stream starts. Every
    job must complete without FORCE.
    """

    async def body(self):
        setups = await self.program({0: Region(8), 1: Region(8, base_slot=8)})
        region_a, region_b = setups[0], setups[1]
        self.transmit(region_a, 0, [Candidate(0, 4)])
        self.transmit(region_a, 2, [Candidate(4, 4)])
        self.transmit(region_b, 0, [Candidate(4, 4), Candidate(0, 2)])
        jobs = [(URGENT, self.spec(region_a, 0, [Candidate(0, 4)])),
                (NORMAL, self.spec(region_a, 0, [Candidate(4, 4), Candidate(0, 2)])),
                (URGENT, self.closing(region_a, 1)),
                (NORMAL, self.closing(region_a, 1)),
                (URGENT, self.spec(region_b, 0, [Candidate(0, 2)], last_of_occasion=False)),
                (URGENT, self.spec(region_b, 0, [Candidate(4, 4)])),
                (NORMAL, self.spec(region_b, 0, [Candidate(4, 2), Candidate(0, 4)])),
                (URGENT, self.spec(region_a, 2, [Candidate(4, 4)])),
                (NORMAL, self.spec(region_a, 2, [Candidate(0, 4)]))]
        await self.post_all(jobs)
        await self.idle(1000)
        self.send(self.items(0, 0) + self.items(1, 0, range(4)) + self.items(0, 2)
                  + self.items(1, 0, range(4, 8)))
        await self.require_done("skipped occasion closed at the next one's first CCE")
        await self.require_taken("stream with a skipped occasion")
        self.check()
        if self.block.hung():
            self.failures.append(("occasion model", "no job left waiting",
                                  self.block.waiting()))
        await self.require_counters("after A2 and B0")


# FORCE AND RING MASK
@pyuvm.test()
class test_top_force_race(ReviewTest):
    """RV6: FORCE naming occasion k written just after k's normal release.

    REGION_OCCASION is read back to back until it reads k + 1, and FORCE naming k follows
    0, 1 and 3 cycles later for k = 7, 8 and 9, a few cycles after the release with the
    read's latency. The counter must then read k + 1, and the jobs of k + 1, already
    waiting in their slots with their CCEs queued on the stream, must decode as the model
    says rather than read WITHDRAWN. No beat of k + 1 but the first two, which wait in the
    port's slice, may be taken while k is current.
    """

    first = 7
    delays = (0, 1, 3)

    async def body(self):
        regs = self.bench.regs
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in range(self.first):
            await self.force(0, occasion)
        last = self.first + len(self.delays)
        jobs = {}
        for occasion in range(self.first, last + 1):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
            jobs[occasion] = [(URGENT, self.spec(setup, occasion, [Candidate(0, 4)])),
                              (NORMAL, self.spec(setup, occasion, [Candidate(4, 4),
                                                                   Candidate(4, 2)]))]

        await self.post_all(jobs[self.first] + jobs[self.first + 1])
        start = len(self.bench.llr_beats)
        self.send(self.items(0, self.first) + self.items(0, self.first + 1))
        for index, delay in enumerate(self.delays):
            occasion = self.first + index
            await self.wait_release(0, occasion, start)
            if delay:
                await ClockCycles(cocotb.top.clk_i, delay)
            await self.force(0, occasion)
            counter = await regs.read("OCCASION", region=0)
            if counter != occasion + 1:
                self.failures.append((f"FORCE of {occasion} {delay} cycles after its release",
                                      f"REGION_OCCASION {occasion + 1}", counter))
            if occasion + 2 <= last:
                await self.post_all(jobs[occasion + 2])
                start = len(self.bench.llr_beats)
                self.send(self.items(0, occasion + 2))
        await self.require_done("occasions after the late FORCE writes")
        self.check()
        await self.require_counters(f"after occasion {last}")


@pyuvm.test()
class test_top_ring_mask_recovery(ReviewTest):
    """RV7: the urgent ring is disabled with its part of occasion 0 open, and the normal
    ring's jobs of occasions 0 and 1 wait.

    Occasion 0 is held with occasion 1's CCEs off the stream. Clearing RING_MASK bit 0
    releases occasion 0 from the next cycle, occasion 1 is then released by the normal
    ring alone, and every normal-ring record matches the model. With no job naming the
    region, bit 0 is set again, the urgent ring is re-enabled and occasion 2 decodes on
    both rings.
    """

    async def body(self):
        bench = self.bench
        regs = bench.regs
        await regs.write_fields("RING_CTRL", ring=URGENT, ENABLE=0)
        self.block.disable(URGENT)
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in range(3):
            self.transmit(setup, occasion, [Candidate(0, 4), Candidate(4, 4)])
        await self.post_all([(NORMAL, self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(4, 4)],
                                                last_of_occasion=False)),
                             (NORMAL, self.spec(setup, 1, [Candidate(0, 4)]))])
        self.send(self.items(0, 0))
        await self.require_taken("occasion 0 CCEs")
        self.send(self.items(0, 1))
        await self.wait_records({NORMAL: 1}, "normal ring's occasion 0 job")
        await self.require_held("occasion 1 CCEs with the urgent part of occasion 0 open")
        await self.read_records(NORMAL)
        self.check()
        await self.require_counters("urgent ring disabled, occasion 0 held")

        self.block.settle()
        await regs.write_fields("RINGS", region=0, RING_MASK=ring_mask(NORMAL))
        self.block.set_ring_mask(0, ring_mask(NORMAL))
        await self.require_taken("occasion 1 CCEs after RING_MASK bit 0 cleared")
        await self.require_done("normal ring after RING_MASK bit 0 cleared", rings=(NORMAL,))
        self.check()
        await self.require_counters("occasions 0 and 1 released")

        await regs.write_fields("RINGS", region=0, RING_MASK=BOTH_RINGS)
        self.block.set_ring_mask(0, BOTH_RINGS)
        await regs.write_fields("RING_CTRL", ring=URGENT, ENABLE=1)
        self.block.enable(URGENT)
        await self.post_all([(URGENT, self.spec(setup, 2, [Candidate(0, 4)])),
                             (NORMAL, self.spec(setup, 2, [Candidate(4, 4)]))])
        self.send(self.items(0, 2))
        await self.require_done("occasion 2 on both rings")
        self.check()
        await self.require_counters("after occasion 2")
