import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, URGENT, CheckJobsSequence, DecodeSpec, PostJobsSequence,
                            ProgramRegionsSequence, StreamOccasionSequence, occasion_llrs,
                            ring_mask)
from top_occasion_tests import OccasionTest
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
class test_top_ring_crossed_occasions(OccasionTest):
    """Each ring fills its slots with jobs of a region's next occasion, against the rule.

    Ring 1 holds two jobs of region 1 occasion 1 and then its closing jobs of occasion 0 of
    regions 0 and 1, and ring 0 the same with the regions swapped. Each ring posts every
    region in occasion order, but not in the order of the occasions' last CCEs, so neither
    region can be released. Once nothing has moved for RELEASE_WAIT cycles, FORCE is
    written for both regions, and every job must then end with one record in ring order as
    the model decides. Under the single-flag rule this test expected both releases without
    FORCE and failed. It now checks the outcome that the specification gives for a ring
    posted out of the rule.
    """

    async def body(self):
        setups = await self.program({0: Region(8), 1: Region(8, base_slot=8)})
        cand = Candidate(0, 4)
        for region in (0, 1):
            for occasion in (0, 1):
                self.transmit(setups[region], occasion, [cand])
        normal_next = [(NORMAL, self.spec(setups[1], 1, [cand], last_of_occasion=last))
                       for last in (False, True)]
        urgent_next = [(URGENT, self.spec(setups[0], 1, [cand], last_of_occasion=last))
                       for last in (False, True)]
        closing = [(NORMAL, self.spec(setups[0], 0, [cand])), (NORMAL, self.closing(setups[1], 0)),
                   (URGENT, self.spec(setups[1], 0, [cand])), (URGENT, self.closing(setups[0], 0))]

        regs = self.bench.regs
        await self.post_all(normal_next)
        if await self.wait_register(lambda: regs.read("DESC_CONS", ring=NORMAL), 2) != 2:
            self.failures.append(("ring 1 next-occasion jobs", "DESC_CONS 2", "not reached"))
        await self.post_all(urgent_next)
        if await self.wait_register(lambda: regs.read("DESC_CONS", ring=URGENT), 2) != 2:
            self.failures.append(("ring 0 next-occasion jobs", "DESC_CONS 2", "not reached"))
        await ClockCycles(cocotb.top.clk_i, 500)
        await self.post_all(closing)
        self.send(self.items(0, 0) + self.items(1, 0) + self.items(0, 1) + self.items(1, 1))

        if await self.drain(wait=RELEASE_WAIT):
            self.failures.append(("rings posted out of the rule", "a wait until FORCE",
                                  "every job completed"))
        self.check()
        if not self.block.hung():
            self.failures.append(("occasion model", "a wait until FORCE", "no wait"))
        await self.require_counters(f"after {RELEASE_WAIT} cycles without progress")

        await self.force(0, 0)
        await self.force(1, 0, settle=False)
        await self.require_done("FORCE of both regions")
        self.check()
        await self.require_counters("after FORCE")


@pyuvm.test()
class test_top_ring_stage_holds_release(RingTest):
    """A normal-ring job of the occasion waiting in its stage holds the region's release.

    Ring 1's slots hold two jobs of region 1 whose CCEs are not yet sent, so its job of
    region 0 occasion 0 waits in its stage. The urgent job that closes the urgent ring's
    part of region 0 occasion 0 passes it and completes, and the region must stay
    unreleased until the waiting job has decoded occasion 0. Region 0 is carried by both
    rings, so the waiting job is flagged LAST_OF_OCCASION to close the normal ring's part,
    where the single-flag rule had it unflagged.
    """

    async def body(self):
        bench = self.bench
        await ProgramRegionsSequence("regions", bench,
                                     {0: Region(8), 1: Region(8, base_slot=8)},
                                     {1: ring_mask(NORMAL)}).start()
        setups = {index: bench.regions[index] for index in (0, 1)}
        cand = Candidate(0, 4)
        llrs = {region: occasion_llrs(setups[region].region,
                                      [(cand, self.rng.integers(0, 2, 40), RNTI, 8.0, 9)],
                                      self.rng) for region in (0, 1)}
        blocking = [(1, self.spec(setups[1], 0, [cand], last)) for last in (False, True)]
        waiting = (1, self.spec(setups[0], 0, [cand], True))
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
