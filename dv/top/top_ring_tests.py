import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import (CheckJobsSequence, DecodeSpec, PostJobsSequence,
                            ProgramRegionsSequence, StreamOccasionSequence, occasion_llrs)
from top_tests import LIMIT, RNTI, TopTest

Candidate = model.blind.Candidate
Region = model.coreset.Region
RELEASE_WAIT = 60_000


class RingTest(TopTest):
    def build_phase(self):
        super().build_phase()
        self.tag = 0x300

    def spec(self, region, occasion, candidates, last):
        self.tag += 1
        return DecodeSpec(region, occasion, list(candidates), [40], [RNTI], tag=self.tag,
                          list_size=self.build.num_paths, last_of_occasion=last)

    async def wait_cons(self, ring, value, limit=20_000):
        for _ in range(limit // 50):
            if await self.bench.regs.read("DESC_CONS", ring=ring) == value:
                return True
            await ClockCycles(cocotb.top.clk_i, 50)
        return False

    async def wait_occasions(self, regions, value, limit):
        for _ in range(limit // 100):
            seen = [await self.bench.regs.read("OCCASION", region=r) for r in regions]
            if all(s == value for s in seen):
                return seen
            await ClockCycles(cocotb.top.clk_i, 100)
        return seen


@pyuvm.test()
class test_top_ring_crossed_occasions(RingTest):
    """Each ring fills its two slots with jobs of a region's next occasion.

    Ring 1 holds two jobs of region 1 occasion 1 and then the job that closes region 0
    occasion 0. Ring 0 holds two jobs of region 0 occasion 1 and then the job that closes
    region 1 occasion 0. Each ring posts every region in occasion order, which the release
    rule asks for, and every CCE of occasion 0 is in the buffer. Both releases must happen
    and all six jobs must complete.
    """

    async def body(self):
        bench = self.bench
        await ProgramRegionsSequence("regions", bench,
                                     {0: Region(8), 1: Region(8, base_slot=8)}).start()
        setups = {index: bench.regions[index] for index in (0, 1)}
        cand = Candidate(0, 4)
        llrs = {}
        for region in (0, 1):
            for occasion in (0, 1):
                sent = [(cand, self.rng.integers(0, 2, 40), RNTI, 8.0, 9)]
                llrs[(region, occasion)] = occasion_llrs(setups[region].region, sent, self.rng)

        normal_next = [(1, self.spec(setups[1], 1, [cand], last)) for last in (False, True)]
        urgent_next = [(0, self.spec(setups[0], 1, [cand], last)) for last in (False, True)]
        normal_close = (1, self.spec(setups[0], 0, [cand], True))
        urgent_close = (0, self.spec(setups[1], 0, [cand], True))
        for ring, spec in normal_next + urgent_next + [normal_close, urgent_close]:
            spec.predict(llrs[(spec.region.index, spec.occasion)])

        await PostJobsSequence("normal next", bench, normal_next).start()
        if not await self.wait_cons(1, 2):
            self.failures.append(("ring 1 next-occasion jobs", "DESC_CONS 2", "not reached"))
        await PostJobsSequence("urgent next", bench, urgent_next).start()
        if not await self.wait_cons(0, 2):
            self.failures.append(("ring 0 next-occasion jobs", "DESC_CONS 2", "not reached"))
        await ClockCycles(cocotb.top.clk_i, 500)
        await PostJobsSequence("closing jobs", bench, [normal_close, urgent_close]).start()
        for region in (0, 1):
            await StreamOccasionSequence("occasion 0", bench, region, 0,
                                         llrs[(region, 0)]).start()

        seen = await self.wait_occasions((0, 1), 1, RELEASE_WAIT)
        if seen != [1, 1]:
            self.failures.append(("occasion 0 of regions 0 and 1 streamed, closing jobs posted",
                                  "both regions released within "
                                  f"{RELEASE_WAIT} cycles (REGION_OCCASION 1, 1)",
                                  f"REGION_OCCASION {seen[0]}, {seen[1]}"))
            return
        for region in (0, 1):
            await StreamOccasionSequence("occasion 1", bench, region, 1,
                                         llrs[(region, 1)]).start()
        jobs = urgent_next + [urgent_close] + normal_next + [normal_close]
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()


@pyuvm.test()
class test_top_ring_stage_holds_release(RingTest):
    """A normal-ring job of the occasion waiting in its stage holds the region's release.

    Ring 1's slots hold two jobs of region 1 whose CCEs are not yet sent, so its job of
    region 0 occasion 0 waits in its stage. The urgent job that closes region 0 occasion 0
    passes it and completes, and the region must stay unreleased until the waiting job has
    decoded occasion 0.
    """

    async def body(self):
        bench = self.bench
        await ProgramRegionsSequence("regions", bench,
                                     {0: Region(8), 1: Region(8, base_slot=8)}).start()
        setups = {index: bench.regions[index] for index in (0, 1)}
        cand = Candidate(0, 4)
        llrs = {region: occasion_llrs(setups[region].region,
                                      [(cand, self.rng.integers(0, 2, 40), RNTI, 8.0, 9)],
                                      self.rng) for region in (0, 1)}
        blocking = [(1, self.spec(setups[1], 0, [cand], last)) for last in (False, True)]
        waiting = (1, self.spec(setups[0], 0, [cand], False))
        closing = (0, self.spec(setups[0], 0, [cand], True))
        for _, spec in blocking + [waiting, closing]:
            spec.predict(llrs[spec.region.index])

        await PostJobsSequence("blocking", bench, blocking).start()
        if not await self.wait_cons(1, 2):
            self.failures.append(("ring 1 blocking jobs", "DESC_CONS 2", "not reached"))
        await ClockCycles(cocotb.top.clk_i, 500)
        await PostJobsSequence("waiting", bench, [waiting]).start()
        await PostJobsSequence("closing", bench, [closing]).start()
        await StreamOccasionSequence("region 0", bench, 0, 0, llrs[0]).start()
        await CheckJobsSequence("urgent", bench, [closing], self.failures, LIMIT).start()
        await ClockCycles(cocotb.top.clk_i, 2000)
        occasion = await bench.regs.read("OCCASION", region=0)
        if occasion != 0:
            self.failures.append(("urgent closing job done, ring 1 job of the occasion in its "
                                  "stage", "region 0 not released (REGION_OCCASION 0)",
                                  f"REGION_OCCASION {occasion}"))
        await StreamOccasionSequence("region 1", bench, 1, 0, llrs[1]).start()
        await CheckJobsSequence("normal", bench, blocking + [waiting], self.failures,
                                LIMIT).start()
        seen = await self.wait_occasions((0, 1), 1, RELEASE_WAIT)
        if seen != [1, 1]:
            self.failures.append(("every job of occasion 0 done", "REGION_OCCASION 1, 1",
                                  f"REGION_OCCASION {seen[0]}, {seen[1]}"))
