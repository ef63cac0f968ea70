import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, URGENT, CheckJobsSequence, PostJobsSequence, check_job,
                            occasion_llrs, ring_mask)
from top_tests import LIMIT, RNTI, TopTest

Candidate = model.blind.Candidate
Region = model.coreset.Region
URGENT_LIMIT = 60_000  # cycles for both urgent records


# URGENT RING
@pyuvm.test()
class test_top_urgent_overtakes(TopTest):
    """An urgent decode job completes while normal-ring jobs wait for scheduler capacity."""

    async def body(self):
        bench = self.bench
        regs = bench.regs
        setups = await self.regions({0: Region(8), 1: Region(16, base_slot=8)},
                                    {0: ring_mask(URGENT), 1: ring_mask(NORMAL)})
        urgent_cands = [Candidate(0, 4), Candidate(4, 4)]
        normal_cands = [Candidate(4 * i, 4) for i in range(4)]
        llrs_urgent = occasion_llrs(setups[0].region, [
            (cand, self.payload(40), RNTI, 6.0, 9) for cand in urgent_cands], self.rng)
        llrs_normal = occasion_llrs(setups[1].region, [
            (cand, self.payload(40), RNTI, 6.0, 9) for cand in normal_cands[1:]], self.rng)
        normal = [self.spec(setups[1], 0, [cand], last_of_occasion=index == 3)
                  for index, cand in enumerate(normal_cands)]
        urgent = [self.spec(setups[0], 0, [cand], last_of_occasion=index == 1)
                  for index, cand in enumerate(urgent_cands)]
        for spec in normal:
            spec.predict(llrs_normal)
        for spec in urgent:
            spec.predict(llrs_urgent)
        await bench.stream(0, 0, llrs_urgent)

        # Fill the normal ring's two scheduler slots and its dispatch stage
        await PostJobsSequence("normal", bench, [(1, spec) for spec in normal]).start()
        for _ in range(2000):
            if await regs.read("DESC_CONS", ring=1) >= 3:
                break
        await ClockCycles(cocotb.top.clk_i, 500)
        accepted = await regs.read("DESC_CONS", ring=1)
        if accepted != 3:
            self.failures.append(("four normal jobs waiting on region 1's LLRs",
                                  "three accepted (two slots, one in the stage)",
                                  f"DESC_CONS {accepted}"))

        # Urgent jobs overtake
        await PostJobsSequence("urgent", bench, [(0, spec) for spec in urgent]).start()
        start = bench.cycle
        urgent_records = []
        try:
            urgent_records = await bench.collect(0, len(urgent), URGENT_LIMIT)
        except TimeoutError:
            self.failures.append(("two urgent jobs behind a normal job waiting for capacity",
                                  f"both records within {URGENT_LIMIT} cycles",
                                  f"none after {bench.cycle - start} cycles"))
        if urgent_records:
            self.figures["urgent_cycles"] = bench.cycle - start
            waiting = dict(cpl_prod=await regs.read("CPL_PROD", ring=1),
                           in_flight=await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=1),
                           desc_cons=await regs.read("DESC_CONS", ring=1))
            want = dict(cpl_prod=0, in_flight=3, desc_cons=3)
            if waiting != want:
                self.failures.append(("normal ring when the urgent records are in", want,
                                      waiting))
            for spec, record in zip(urgent, urgent_records):
                check_job(bench, spec, record, self.failures)

        # Region 1's LLRs release the normal ring
        cocotb.start_soon(bench.stream(1, 0, llrs_normal))
        check = CheckJobsSequence("check", bench, [(1, spec) for spec in normal],
                                  self.failures, LIMIT)
        await check.start()
        if not urgent_records:
            for spec, record in zip(urgent, await bench.collect(0, len(urgent), LIMIT)):
                check_job(bench, spec, record, self.failures)
        await self.region_occasions({0: 1, 1: 1})

    async def region_occasions(self, want):
        seen = {index: await self.bench.regs.read("OCCASION", region=index) for index in want}
        if seen != want:
            self.failures.append(("region occasions after both rings", want, seen))
