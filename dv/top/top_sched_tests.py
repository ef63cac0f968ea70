import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb.top_env import (NORMAL, URGENT, CheckJobsSequence, PostJobsSequence, occasion_llrs,
                            pause_pattern)
from top_tests import LIMIT, RNTI, Candidate, Region, TopTest, recommended

OTHER_RNTI = 0x1234
FILL_WAIT = 4_000  # cycles for the normal ring to reach two active jobs


class SchedTest(TopTest):
    """Both rings on every region; the stream runs beside the record checks."""

    ring_log2 = 5

    def job(self, setup, occasion, cands, sizes, llrs, closing, **kwargs):
        spec = self.spec(setup, occasion, cands, sizes=sizes, last_of_occasion=closing, **kwargs)
        spec.predict(llrs)
        return spec

    def expect_detections(self, label, spec, want):
        """Stimulus check on the model: candidate index -> size index that must decide it."""
        seen = {index: (spec.records[index].detected, spec.records[index].size_index)
                for index in want}
        wanted = {index: (True, size) for index, size in want.items()}
        if seen != wanted:
            self.failures.append((f"{label}: model outcome of the stimulus", wanted, seen))

    def stream_items(self, occasions):
        """CCE items of (region, occasion, llrs) in stream order."""
        return [(region, cce, occasion, llrs[cce])
                for region, occasion, llrs in occasions for cce in sorted(llrs)]

    async def run(self, jobs, items=()):
        bench = self.bench
        await PostJobsSequence("post", bench, jobs).start()
        if items:
            cocotb.start_soon(bench.stream_cces(list(items), LIMIT))
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()


# TWO ACTIVE JOBS ON EACH RING
@pyuvm.test()
class test_top_sched_two_jobs_each_ring(SchedTest):
    """Urgent jobs posted while four normal jobs fill the cores decode exactly as the model,
    in ring order on both rings."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(16)}))[0]
        sent = [(Candidate(0, 4), self.payload(40), RNTI, 8.0, 9),
                (Candidate(8, 2), self.payload(24), RNTI, 8.0, 9),
                (Candidate(12, 1), self.payload(12), RNTI, 8.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        menu = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 2), Candidate(10, 2),
                Candidate(12, 1), Candidate(13, 1), Candidate(14, 2)]
        normal = [self.job(setup, 0, menu[index:index + 4], (12, 24, 40), llrs, index == 3,
                           **recommended())
                  for index in range(4)]
        urgent = [self.job(setup, 0, [menu[index], menu[6 - index]], (40, 24), llrs,
                           index == 2)
                  for index in range(3)]
        self.expect_detections("normal job 0", normal[0], {0: 2})
        self.expect_detections("urgent job 2", urgent[2], {0: 1})
        await bench.stream(0, 0, llrs)

        await PostJobsSequence("normal", bench, [(NORMAL, spec) for spec in normal]).start()
        for _ in range(FILL_WAIT // 20):
            if await bench.regs.read_field("RING_STATUS", "IN_FLIGHT", ring=NORMAL) >= 2:
                break
        await ClockCycles(bench.dut.clk_i, 300)
        await self.run([(URGENT, spec) for spec in urgent])
        await CheckJobsSequence("normal", bench, [(NORMAL, spec) for spec in normal],
                                self.failures, LIMIT).start()


# WITHDRAWAL AFTER AN EARLY DETECTION
@pyuvm.test()
class test_top_sched_withdrawal(SchedTest):
    """Candidates detected at each payload-size index, with their later sizes queued or
    running, give the model's records on both rings."""

    async def body(self):
        setup = (await self.regions({0: Region(16)}))[0]
        cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 2), Candidate(10, 2),
                 Candidate(12, 4)]
        sizes = (12, 24, 40, 56)
        sent = [(cand, self.payload(a), RNTI, 10.0, 9) for cand, a in zip(cands, sizes)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        jobs = [(URGENT, self.job(setup, 0, cands, sizes, llrs, False)),
                (NORMAL, self.job(setup, 0, cands[::-1], sizes[::-1], llrs, False)),
                (URGENT, self.job(setup, 0, cands[:3], sizes[:3], llrs, True)),
                (NORMAL, self.job(setup, 0, cands[1:], sizes, llrs, True, **recommended()))]
        self.expect_detections("urgent job 0", jobs[0][1], {0: 0, 1: 1, 2: 2, 3: 3})
        self.expect_detections("normal job 0", jobs[1][1], {1: 0, 2: 1, 3: 2, 4: 3})
        await self.run(jobs, self.stream_items([(0, 0, llrs)]))


# EQUAL CHANNEL-SLOT KEYS
@pyuvm.test()
class test_top_sched_equal_keys(SchedTest):
    """Jobs of both rings naming the same candidates and sizes in three consecutive occasions,
    all posted before the first CCE, decode each occasion's own LLRs as the model."""

    async def body(self):
        setup = (await self.regions({0: Region(8)}))[0]
        shared = Candidate(0, 4)
        jobs = []
        streams = []
        for occasion in range(3):
            sent = [(shared, self.payload(24), RNTI if occasion != 1 else OTHER_RNTI, 8.0, 9),
                    (Candidate(6, 2), self.payload(40), RNTI, 8.0, 9)]
            llrs = occasion_llrs(setup.region, sent, self.rng)
            urgent = self.job(setup, occasion, [shared, Candidate(4, 2)], (24, 40), llrs, True)
            normal = self.job(setup, occasion, [Candidate(4, 2), shared, Candidate(6, 2)],
                              (40, 24), llrs, True, rnti=(OTHER_RNTI, RNTI))
            self.expect_detections(f"occasion {occasion} normal", normal, {1: 1, 2: 0})
            jobs += [(URGENT, urgent), (NORMAL, normal)]
            streams.append((0, occasion, llrs))
        await self.run(jobs, self.stream_items(streams))


# RELEASES AGAINST DISPATCHES OF THE NEXT OCCASION
@pyuvm.test()
class test_top_sched_release_window(SchedTest):
    """Two regions whose occasions alternate on the stream, under slow and fast random LLR
    timing, so that each region's release falls among dispatches of the other's jobs, decode
    as the model in ring order."""

    async def body(self):
        bench = self.bench
        setups = await self.regions({0: Region(8), 1: Region(8, base_slot=8)})
        occasion = 0
        for busy in (0.6, 0.1):
            bench.llr.set_pause_generator(pause_pattern(int(busy * 100) + 5, busy))
            jobs = []
            streams = []
            for round_index in range(3):
                for index, setup in setups.items():
                    sent = [(Candidate(2 * round_index, 2), self.payload(24), RNTI, 8.0, 9)]
                    llrs = occasion_llrs(setup.region, sent, self.rng)
                    cands = [Candidate(0, 2), Candidate(2, 2), Candidate(4, 2), Candidate(4, 4)]
                    jobs.append((URGENT, self.job(setup, occasion, cands[:2], (24,), llrs,
                                                  True)))
                    jobs.append((NORMAL, self.job(setup, occasion, cands, (40, 24), llrs, True,
                                                  **recommended())))
                    streams.append((index, occasion, llrs))
                occasion += 1
            await self.run(jobs, self.stream_items(streams))


# MANY SHORT TASKS
@pyuvm.test()
class test_top_sched_many_small(SchedTest):
    """Two jobs a ring of AL1 candidates with four short payload sizes, mostly noise, keep
    the scheduler the bottleneck and decode as the model in ring order."""

    async def body(self):
        setup = (await self.regions({0: Region(16)}))[0]
        sizes = (12, 16, 20, 24)
        sent = [(Candidate(3, 1), self.payload(12), RNTI, 10.0, 9),
                (Candidate(9, 1), self.payload(20), OTHER_RNTI, 10.0, 9),
                (Candidate(14, 1), self.payload(24), RNTI, 10.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        cands = [Candidate(cce, 1) for cce in range(16)]
        jobs = []
        for ring, rnti in ((URGENT, (RNTI,)), (NORMAL, (OTHER_RNTI, RNTI))):
            for half in (0, 1):
                jobs.append((ring, self.job(setup, 0, cands[8 * half:8 * half + 8], sizes,
                                            llrs, half == 1, rnti=rnti, **recommended())))
        self.expect_detections("urgent first half", jobs[0][1], {3: 0})
        self.expect_detections("normal second half", jobs[3][1], {1: 2, 6: 3})
        self.bench.llr.set_pause_generator(pause_pattern(77, 0.4))
        await self.run(jobs, self.stream_items([(0, 0, llrs)]))
