import os
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, SimTimeoutError, with_timeout

from gsk_tb import model
from gsk_tb.clock import CLOCK_PERIOD_NS
from gsk_tb.top_env import (BOTH_RINGS, NORMAL, URGENT, RECORD_BYTES, check_job, job_record,
                            occasion_llrs, ring_mask)
from top_tests import RNTI, TopTest

from gsk_model import occasions

Candidate = model.blind.Candidate
Region = model.coreset.Region
RINGS = (URGENT, NORMAL)
WORDS_PER_SLOT = 8
POLL = 500  # cycles between looks at the completion rings
HANG_WAIT = int(os.environ.get("GSK_HANG_WAIT", "40000"))  # cycles without progress
SEED = int(os.environ.get("GSK_OCCASION_SEED", "1"))

# Model statuses and the header names they must match
CODES = {"OK": occasions.OK, "WITHDRAWN": occasions.WITHDRAWN,
         "BAD_REGION": occasions.BAD_REGION, "BAD_RING": occasions.BAD_RING,
         "JOB_ABORTED": occasions.JOB_ABORTED, "ENGINE_RESET": occasions.ENGINE_RESET,
         "STALE_OCCASION": occasions.STALE_OCCASION,
         "DESC_READ_ERROR": occasions.DESC_READ_ERROR}


class OccasionTest(TopTest):
    """Base of the occasion tests: every job is posted to the block and to the occasion
    model, every CCE is sent to both, and each job's record is checked against what the
    model decides for it (status, candidates decoded or withdrawn, and the decoder model's
    candidate records)."""

    ring_log2 = 6

    def build_phase(self):
        super().build_phase()
        self.block = occasions.Block(self.build.buf_words // WORDS_PER_SLOT)
        self.model_jobs = {}  # id(spec) -> occasions.Job
        self.cce_llrs = {}  # (region, occasion) -> {cce: stream LLRs}
        self.posted = {ring: [] for ring in RINGS}
        self.records = {ring: [] for ring in RINGS}
        self.checked = {ring: 0 for ring in RINGS}
        self.cces_sent = 0

    async def run_phase(self):
        for name, value in CODES.items():
            if self.bench.map.code(name) != value:
                self.failures.append((f"code {name}", f"{value:#x} as in the occasion model",
                                      f"{self.bench.map.code(name):#x}"))
        await super().run_phase()

    # REGIONS AND JOBS
    async def program(self, regions, rings=BOTH_RINGS):
        setups = await self.regions(regions, rings)
        for index, setup in setups.items():
            self.block.set_slots(index, setup.region.base_slot, setup.region.cce_count)
            self.block.set_ring_mask(index, setup.rings)
        return setups

    def transmit(self, setup, occasion, candidates=()):
        """Stream LLRs of one occasion, noise with a PDCCH on each given candidate."""
        sent = [(cand, self.payload(40), RNTI, 6.0, 9) for cand in candidates]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        self.cce_llrs[(setup.index, occasion)] = llrs
        return llrs

    def post(self, ring, spec, read_error=False):
        """Writes the descriptor (no doorbell) and posts the job to the model. With
        read_error the descriptor read gets an error response."""
        if read_error:
            state = self.bench.rings[ring]
            self.bench.ram.fail_reads(state.desc_base + 64 * (state.prod % state.size), 64)
        self.bench.post(ring, spec)
        rejection = spec.model_job().check(self.build.num_paths, self.build.n_max_log2)
        job = occasions.Job(spec.region.index, spec.occasion,
                            [range(c.start_cce, c.start_cce + c.aggregation)
                             for c in spec.candidates],
                            last=bool(spec.last_of_occasion),
                            rejection=None if rejection is None else rejection.code,
                            read_error=read_error,
                            label=f"ring {ring} seq {spec.seq} tag {spec.tag:#x}")
        spec.rejection_info = None if rejection is None else rejection.info
        self.block.post(ring, job)
        self.model_jobs[id(spec)] = job
        self.posted[ring].append(spec)
        return spec

    async def post_all(self, jobs):
        """Posts (ring, spec) in order, then rings each doorbell once."""
        for ring, spec in jobs:
            self.post(ring, spec)
        for ring in sorted({ring for ring, _ in jobs}):
            await self.bench.doorbell(ring)

    # STREAM
    def items(self, region, occasion, cces=None):
        llrs = self.cce_llrs[(region, occasion)]
        cces = sorted(llrs) if cces is None else cces
        return [(region, cce, occasion, llrs[cce]) for cce in cces]

    def send(self, items):
        """Queues CCEs on the LLR port and in the model, in this order."""
        self.bench.send_cces(items)
        for region, cce, occasion, _ in items:
            self.block.send(region, cce, occasion)
        self.cces_sent += len(items)

    async def stream_taken(self, limit):
        try:
            await with_timeout(self.bench.llr.wait(), limit * CLOCK_PERIOD_NS, "ns")
        except SimTimeoutError:
            return False
        return True

    # REGISTER EVENTS
    async def force(self, region, occasion, settle=True):
        """FORCE of one occasion; settle=False for a write that follows another event too
        closely for the block to have moved in between."""
        if settle:
            self.block.settle()
        await self.bench.regs.write_fields("RELEASE", region=region, FORCE=1,
                                           OCCASION=occasion & 0xFF)
        self.block.force(region, occasion)

    async def engine_reset(self):
        self.block.settle()
        await self.bench.regs.write_fields("ENGINE_RESET", START=1)
        self.block.engine_reset()

    async def wait_register(self, read, want, limit=20_000, step=50):
        seen = None
        for _ in range(limit // step):
            seen = await read()
            if seen == want:
                return seen
            await ClockCycles(cocotb.top.clk_i, step)
        return seen

    async def counters(self, regions):
        return [await self.bench.regs.read("OCCASION", region=r) for r in regions]

    # RECORDS
    async def read_records(self, ring):
        bench = self.bench
        state = bench.rings[ring]
        prod = await bench.regs.read("CPL_PROD", ring=ring) % state.cpl_size
        new = 0
        while state.cpl_cons != prod:
            address = state.cpl_base + RECORD_BYTES * state.cpl_cons
            self.records[ring].append(job_record(bench.map, bench.read_mem(address,
                                                                          RECORD_BYTES)))
            state.cpl_cons = (state.cpl_cons + 1) % state.cpl_size
            new += 1
        if new:
            await bench.regs.write("CPL_CONS", state.cpl_cons, ring=ring)
        return new

    def expected_records(self, ring):
        """Posted jobs of the ring less those that a fatal stop leaves without a record."""
        self.block.settle()
        return sum(self.model_jobs[id(spec)].state != occasions.DROPPED
                   for spec in self.posted[ring])

    async def drain(self, rings=RINGS, wait=HANG_WAIT):
        """Reads the rings' records as they arrive until every posted job of those rings has
        one (True), or nothing moves for wait cycles (False: a hang)."""
        quiet = 0
        beats = len(self.bench.llr_beats)
        while True:
            moved = 0
            for ring in rings:
                moved += await self.read_records(ring)
            if all(len(self.records[r]) >= self.expected_records(r) for r in rings):
                return True
            if len(self.bench.llr_beats) != beats:
                beats = len(self.bench.llr_beats)
                moved += 1
            quiet = 0 if moved else quiet + POLL
            if quiet >= wait:
                return False
            await ClockCycles(cocotb.top.clk_i, POLL)

    async def snapshot(self):
        regs = self.bench.regs
        state = {}
        for ring in RINGS:
            state[f"ring {ring}"] = dict(
                desc_cons=await regs.read("DESC_CONS", ring=ring),
                cpl_prod=await regs.read("CPL_PROD", ring=ring),
                in_flight=await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=ring))
        state["occasions"] = await self.counters(range(occasions.NUM_REGIONS))
        state["llr beats"] = f"{len(self.bench.llr_beats)} of {7 * self.cces_sent} taken"
        return state

    async def require_done(self, label, rings=RINGS, wait=HANG_WAIT):
        if not await self.drain(rings, wait):
            self.failures.append((label, "every job's record, no hang",
                                  f"nothing moved for {wait} cycles: {await self.snapshot()}"))
            return False
        return True

    def expect(self, spec):
        """What the model decided for the job, as the spec's expected record."""
        job = self.model_jobs[id(spec)]
        if job.status == occasions.OK:
            decode = spec.model_job()
            llrs = self.cce_llrs.get((spec.region.index, spec.occasion))
            spec.records = [
                model.blind.decode_candidate(decode, spec.candidates[index], llrs)
                if status == occasions.OK else model.blind.error_record(status)
                for index, status in enumerate(job.candidates)]
            spec.expect_status = 0
        else:
            spec.records = None
            spec.expect_status = job.status
            if job.status in (occasions.BAD_REGION, occasions.BAD_RING):
                spec.expect_info = 1
            elif job.rejection is not None and job.status == job.rejection:
                spec.expect_info = spec.rejection_info
            else:
                spec.expect_info = 0
            if job.status == occasions.DESC_READ_ERROR:
                spec.expect_tag = 0
                spec.expect_opcode = 0
                spec.info_mask = 0

    def check(self, statuses_only=()):
        """Settles the model and compares every record read so far with it, in ring order.
        Statuses in statuses_only are checked for SEQ and STATUS alone, since such a job's
        candidate records may be partly written."""
        self.block.settle()
        for ring in RINGS:
            specs = [spec for spec in self.posted[ring]
                     if self.model_jobs[id(spec)].state != occasions.DROPPED]
            records = self.records[ring]
            for index in range(self.checked[ring], len(records)):
                if index >= len(specs):
                    self.failures.append((f"ring {ring}", f"{len(specs)} job records",
                                          f"record {index}: {records[index]}"))
                    continue
                spec, record = specs[index], records[index]
                job = self.model_jobs[id(spec)]
                if job.state != occasions.RECORDED:
                    self.failures.append((job.label, f"no record yet (model: {job.state})",
                                          record))
                    continue
                self.expect(spec)
                if job.status in statuses_only:
                    want = dict(seq=spec.seq, status=job.status)
                    seen = {key: record[key] for key in want}
                    if seen != want:
                        self.failures.append((job.label, want, seen))
                else:
                    check_job(self.bench, spec, record, self.failures)
            self.checked[ring] = len(records)
            missing = [self.model_jobs[id(s)] for s in specs[len(records):]
                       if self.model_jobs[id(s)].state == occasions.RECORDED]
            for job in missing:
                self.failures.append((job.label, f"a record (model status {job.status:#x})",
                                      "none"))

    async def require_counters(self, label):
        self.block.settle()
        want = [region.counter for region in self.block.regions]
        seen = await self.counters(range(occasions.NUM_REGIONS))
        if seen != want:
            self.failures.append((f"{label}: REGION_OCCASION", want, seen))


# POSTING RULE
def posting_scenario(seed, cce_count=8, regions=4):
    """Masks, stream order and per-ring job lists of one random order within the rule.

    Regions 0 and 1 are carried by both rings and regions 2 and 3 by a random mask, so each
    ring has at least four jobs. Each occasion has one or two jobs on each ring of its mask,
    the last of them closing that ring's part. The CCEs of the regions interleave on the
    stream, each occasion's CCEs in a random order.
    """
    rng = random.Random(seed)
    masks = {0: BOTH_RINGS, 1: BOTH_RINGS}
    for index in range(2, regions):
        masks[index] = rng.choice([BOTH_RINGS, ring_mask(URGENT), ring_mask(NORMAL)])
    counts = {index: rng.randint(2, 3) for index in range(regions)}
    lanes = {index: [(index, cce, occasion) for occasion in range(counts[index])
                     for cce in rng.sample(range(cce_count), cce_count)]
             for index in range(regions)}
    stream = [item for _, item in occasions.interleave(lanes, rng)]
    menu = [Candidate(0, 4), Candidate(4, 2), Candidate(6, 2), Candidate(4, 4), Candidate(0, 1),
            Candidate(7, 1)]
    jobs = {}
    for index in range(regions):
        for occasion in range(counts[index]):
            listed = []
            for ring in RINGS:
                if not (masks[index] >> ring) & 1:
                    continue
                count = rng.randint(1, 2)
                for number in range(count):
                    cands = rng.sample(menu, rng.randint(1, 2))
                    listed.append((ring, (index, occasion, cands, number == count - 1)))
            jobs[(index, occasion)] = listed
    order = occasions.last_cce_order(stream)
    lists = occasions.rule_order(jobs, order, rng, closes=lambda job: job[3])
    return dict(rng=rng, masks=masks, counts=counts, stream=stream, lists=lists)


@pyuvm.test()
class test_top_occasion_posting_rule(OccasionTest):
    """Four regions, interleaved CCEs, jobs posted by their occasions' last CCEs.

    Every ring posts its jobs in the order of their occasions' last CCEs on the stream, and
    the order between the rings is random (GSK_OCCASION_SEED). Both scheduler slots and the
    dispatch stage of each ring are full before the first CCE arrives, and the rest of the
    jobs are posted while the stream runs. No FORCE is written: every job must complete
    as the model decides, and every region must end at its number of occasions.
    """

    async def body(self):
        bench = self.bench
        scenario = posting_scenario(SEED)
        rng = scenario["rng"]
        self.figures.update(seed=SEED, masks=scenario["masks"], occasions=scenario["counts"])
        regions = {index: Region(8, base_slot=8 * index) for index in scenario["masks"]}
        setups = await self.program(regions, scenario["masks"])
        for index, count in scenario["counts"].items():
            for occasion in range(count):
                self.transmit(setups[index], occasion, [Candidate(0, 4), Candidate(4, 2)])
        specs = {ring: [self.spec(setups[region], occasion, cands, last_of_occasion=last)
                        for region, occasion, cands, last in scenario["lists"][ring]]
                 for ring in RINGS}
        merged = occasions.interleave(specs, rng)

        # Fill both slots and the stage of each ring before the stream starts
        counts = {ring: 0 for ring in RINGS}
        split = 0
        while split < len(merged) and min(counts.values()) < 4:
            counts[merged[split][0]] += 1
            split += 1
        await self.post_all(merged[:split])
        await ClockCycles(cocotb.top.clk_i, 1500)
        for ring in RINGS:
            seen = await bench.regs.read_field("RING_STATUS", "IN_FLIGHT", ring=ring)
            want = min(3, counts[ring])
            if seen != want:
                self.failures.append((f"ring {ring} with {counts[ring]} jobs and no CCE",
                                      f"IN_FLIGHT {want} (two slots and the stage)", seen))
        self.figures["posted_before_stream"] = split

        self.send([(region, cce, occasion, self.cce_llrs[(region, occasion)][cce])
                   for region, cce, occasion in scenario["stream"]])
        for ring, spec in merged[split:]:
            await ClockCycles(cocotb.top.clk_i, rng.randrange(0, 3000))
            self.post(ring, spec)
            await bench.doorbell(ring)
        await self.require_done("jobs posted by last CCE, no FORCE")
        self.check()
        if self.block.hung():
            self.failures.append(("occasion model", "no job left waiting",
                                  self.block.waiting()))
        await self.require_counters("after every occasion")
        self.figures.update(jobs={ring: len(self.posted[ring]) for ring in RINGS},
                            cces=self.cces_sent)


# REVIEW CASES
@pyuvm.test()
class test_top_occasion_or1_stream(OccasionTest):
    """OR1: stream B0 CCE0, A0 CCE0, A0 CCE1, A1 CCE0, B0 CCE1 on one ring.

    The jobs are posted by their occasions' last CCEs (A0, A1, B0), which the stream order
    of first CCEs (B0, A0, A1) would break. Every job must complete without FORCE.
    """

    async def body(self):
        setups = await self.program({0: Region(4), 1: Region(4, base_slot=4)},
                                    ring_mask(NORMAL))
        region_a, region_b = setups[0], setups[1]
        self.transmit(region_a, 0, [Candidate(0, 2)])
        self.transmit(region_a, 1, [Candidate(0, 1)])
        self.transmit(region_b, 0, [Candidate(0, 2)])
        jobs = [(NORMAL, self.spec(region_a, 0, [Candidate(0, 2)])),
                (NORMAL, self.spec(region_a, 1, [Candidate(0, 1)])),
                (NORMAL, self.spec(region_b, 0, [Candidate(0, 2)], last_of_occasion=False)),
                (NORMAL, self.spec(region_b, 0, [Candidate(0, 2), Candidate(1, 1)]))]
        await self.post_all(jobs)
        await ClockCycles(cocotb.top.clk_i, 1000)
        stream = [(1, 0, 0), (0, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 0)]
        self.send([(r, c, o, self.cce_llrs[(r, o)][c]) for r, c, o in stream])
        await self.require_done("OR1 stream, jobs by last CCE")
        self.check()
        await self.require_counters("after the OR1 stream")


@pyuvm.test()
class test_top_occasion_abort_closing_ring(OccasionTest):
    """OR2: the urgent ring, which holds A0's closing job, is aborted while that job's
    descriptor is read, and the normal ring holds jobs of A0, B0, A1 and B1.

    The abort closes the urgent ring's part of A0, so the normal ring's jobs all complete
    and the whole stream is taken. A1 then waits for the urgent ring's own closing job.
    Re-enabled, the urgent ring runs the discarded descriptor (now STALE_OCCASION) and
    closes A1 with a job that has no candidate.
    """

    async def body(self):
        bench = self.bench
        setups = await self.program({0: Region(8), 1: Region(8, base_slot=8)},
                                    {0: BOTH_RINGS, 1: ring_mask(NORMAL)})
        region_a, region_b = setups[0], setups[1]
        for occasion in (0, 1):
            self.transmit(region_a, occasion, [Candidate(0, 4)])
            self.transmit(region_b, occasion, [Candidate(4, 4)])
        closing = self.spec(region_a, 0, [Candidate(0, 4)])
        normal = [(NORMAL, self.spec(setup, occasion, [Candidate(0, 4), Candidate(4, 4)]))
                  for occasion in (0, 1) for setup in (region_a, region_b)]

        # Abort with the closing job's descriptor read held in the memory
        ring = bench.rings[URGENT]
        bench.ram.slow_reads(ring.desc_base + 64 * (ring.prod % ring.size), 64, 3000)
        await self.post_all([(URGENT, closing)])
        await ClockCycles(cocotb.top.clk_i, 20)
        await self.post_all(normal)
        await ClockCycles(cocotb.top.clk_i, 40)
        await bench.regs.write_fields("RING_CTRL", ring=URGENT, ABORT=1)
        self.block.abort(URGENT)
        control = await self.wait_register(
            lambda: bench.regs.read("RING_CTRL", ring=URGENT), 0, limit=40_000)
        bench.ram.slow_ranges.clear()
        accepted = (await bench.regs.read("DESC_CONS", ring=URGENT),
                    await bench.regs.read("NEXT_SEQ", ring=URGENT))
        if control != 0 or accepted != (0, 0):
            self.failures.append(("abort during the closing job's descriptor read",
                                  "abort ends, descriptor not accepted (DESC_CONS 0, NEXT_SEQ 0)",
                                  f"RING_CTRL {control}, DESC_CONS and NEXT_SEQ {accepted}"))

        items = []
        for occasion in (0, 1):
            for index in (0, 1):
                items += self.items(index, occasion)
        self.send(items)
        await self.require_done("normal ring after the urgent abort", rings=(NORMAL,))
        if not await self.stream_taken(HANG_WAIT):
            self.failures.append(("stream after the abort", "every CCE taken",
                                  await self.snapshot()))
        self.check()
        await self.require_counters("urgent ring aborted")

        # The discarded descriptor is still at DESC_CONS and runs first
        await bench.regs.write_fields("RING_CTRL", ring=URGENT, ENABLE=1)
        self.block.enable(URGENT)
        await self.post_all([(URGENT, self.closing(region_a, 1))])
        await self.require_done("urgent ring re-enabled")
        self.check()
        await self.require_counters("after the urgent ring closes A1")


@pyuvm.test()
class test_top_occasion_fatal_closing_ring(OccasionTest):
    """OR2 by a fatal stop: the urgent ring stops on a failed job-record write while its
    closing job of A0 waits for CCEs.

    The record of the urgent ring's B0 job gets SLVERR, so the ring stops and its A0
    closing job leaves without a record. The stop closes the urgent ring's part of A0, and
    the normal ring's jobs of A0 and A1 complete once A0's CCEs are sent. A1 then waits for
    the stopped ring, and clearing the urgent ring's bit of A's RING_MASK releases it.
    """

    async def body(self):
        bench = self.bench
        regs = bench.regs
        setups = await self.program({0: Region(8), 1: Region(4, base_slot=8)})
        region_a, region_b = setups[0], setups[1]
        self.transmit(region_b, 0, [Candidate(0, 4)])
        for occasion in (0, 1):
            self.transmit(region_a, occasion, [Candidate(0, 4)])
        failing = self.spec(region_b, 0, [Candidate(0, 4)])
        ring = bench.rings[URGENT]
        bench.ram.fail_writes(ring.cpl_base + 64 * ring.cpl_cons, 64, times=1)
        self.block.fail_record_write(URGENT, ring.next_seq)
        await self.post_all([(NORMAL, self.closing(region_b, 0)),
                             (URGENT, failing), (URGENT, self.spec(region_a, 0, [Candidate(0, 4)])),
                             (NORMAL, self.spec(region_a, 0, [Candidate(4, 4)])),
                             (NORMAL, self.spec(region_a, 1, [Candidate(0, 4)]))])
        self.send(self.items(1, 0))
        stopped = await self.wait_register(
            lambda: regs.read_field("RING_STATUS", "FATAL", ring=URGENT), 1, limit=40_000)
        control = await self.wait_register(lambda: regs.read("RING_CTRL", ring=URGENT), 0)
        if stopped != 1 or control != 0:
            self.failures.append(("SLVERR on the urgent B0 job record",
                                  "FATAL 1, then ENABLE and ABORT 0",
                                  f"FATAL {stopped}, RING_CTRL {control}"))
        log = await regs.read("ERRLOG_CODE")
        seen = (bench.map.decode("ERRLOG_CODE", log, "CODE"),
                bench.map.decode("ERRLOG_CODE", log, "SEQ"))
        if seen != (bench.map.code("JOB_WRITE_ERROR"), failing.seq):
            self.failures.append(("fatal stop", f"JOB_WRITE_ERROR for seq {failing.seq}",
                                  seen))
        self.block.settle()

        self.send(self.items(0, 0) + self.items(0, 1))
        await self.require_done("normal ring after the urgent fatal stop", rings=(NORMAL,))
        if not await self.stream_taken(HANG_WAIT):
            self.failures.append(("stream after the fatal stop", "every CCE taken",
                                  await self.snapshot()))
        self.check()
        await self.require_counters("urgent ring stopped")

        await regs.write_fields("RINGS", region=0, RING_MASK=ring_mask(NORMAL))
        self.block.set_ring_mask(0, ring_mask(NORMAL))
        await ClockCycles(cocotb.top.clk_i, 100)
        await self.require_counters("urgent bit of A's RING_MASK cleared")


@pyuvm.test()
class test_top_occasion_read_error_closing_job(OccasionTest):
    """A read error on the urgent ring's closing job of A0 is recovered by FORCE.

    The job ends DESC_READ_ERROR and leaves the urgent part of A0 open, so A0 waits after
    the normal ring's A0 job has its record, and A1's CCEs are held. Once nothing has moved
    for the hang limit, FORCE names A0, and the normal ring's A1 job decodes.
    """

    async def body(self):
        setup = (await self.program({0: Region(8)}))[0]
        for occasion in (0, 1):
            self.transmit(setup, occasion, [Candidate(0, 4)])
        self.post(URGENT, self.spec(setup, 0, [Candidate(0, 4)]), read_error=True)
        await self.bench.doorbell(URGENT)
        await self.post_all([(NORMAL, self.spec(setup, 0, [Candidate(4, 4)])),
                             (NORMAL, self.spec(setup, 1, [Candidate(0, 4)]))])
        self.send(self.items(0, 0) + self.items(0, 1))
        if await self.drain():
            self.failures.append(("closing job with a descriptor read error",
                                  "A0 waits for FORCE", "every job completed"))
        self.check()
        await self.require_counters("closing job lost to a read error")

        await self.force(0, 0)
        await self.require_done("after FORCE of A0", rings=(NORMAL,))
        await self.post_all([(URGENT, self.closing(setup, 1))])
        await self.require_done("urgent ring closes A1")
        self.check()
        await self.require_counters("after A1")


@pyuvm.test()
class test_top_occasion_split_full_cpl(OccasionTest):
    """OR3: one occasion split over both rings, the normal ring's completion ring full.

    The normal ring's completion ring holds one record, and nine rejected jobs fill it and
    its 8 accepted jobs, so its job of 16 candidates for A0 cannot be accepted. The urgent
    closing job of A0 resolves, and A0 must stay unreleased until the normal ring's records
    are read and its job has decoded every candidate.
    """

    async def body(self):
        bench = self.bench
        await bench.regs.write_fields("RING_CTRL", ring=NORMAL, ENABLE=0)
        await bench.setup_ring(NORMAL, log2=self.ring_log2, cpl_log2=1)
        self.block.set_cpl_space(NORMAL, 1)
        setup = (await self.program({0: Region(16)}))[0]
        cands = [Candidate(cce, 1) for cce in range(16)]
        self.transmit(setup, 0, [cands[3], cands[9], Candidate(12, 4)])
        fillers = [(NORMAL, self.spec(setup, 0, [cands[0]], list_size=3,
                                      last_of_occasion=False)) for _ in range(9)]
        split = (NORMAL, self.spec(setup, 0, cands))
        await self.post_all(fillers + [split])
        held = await self.wait_register(
            lambda: bench.regs.read("DESC_CONS", ring=NORMAL), 9)
        if held != 9:
            self.failures.append(("nine rejected jobs, one completion entry", "DESC_CONS 9",
                                  held))

        await self.post_all([(URGENT, self.spec(setup, 0, [Candidate(12, 4)]))])
        self.send(self.items(0, 0))
        await self.require_done("urgent closing job", rings=(URGENT,))
        await ClockCycles(cocotb.top.clk_i, 3000)
        state = dict(occasion=await bench.regs.read("OCCASION", region=0),
                     desc_cons=await bench.regs.read("DESC_CONS", ring=NORMAL))
        if state != dict(occasion=0, desc_cons=9):
            self.failures.append(("urgent closing job resolved, normal ring's A0 job not "
                                  "accepted", "A0 held (REGION_OCCASION 0, DESC_CONS 9)", state))
        self.block.settle()
        if self.model_jobs[id(split[1])].state != occasions.POSTED:
            self.failures.append(("occasion model", "the split job not accepted while the "
                                  "completion ring is full", "accepted"))

        self.block.consume(NORMAL)
        await self.require_done("normal ring drained")
        self.check()
        await self.require_counters("after the split occasion")
        job = self.model_jobs[id(split[1])]
        if job.candidates != [occasions.OK] * len(cands):
            self.failures.append(("occasion model", "every candidate of the split job decoded",
                                  job.candidates))


@pyuvm.test()
class test_top_occasion_engine_reset(OccasionTest):
    """OR4: engine soft reset in the middle of occasion 17, tag 1 on the stream.

    The counter is brought to 17 by FORCE, after a FORCE naming occasion 5 that must be
    ignored. CCEs 0 to 2 of occasion 17 are taken, and the
    reset then ends both jobs of occasion 17 with ENGINE_RESET and advances the counter to
    18. The late CCEs 3 to 7 with tag 1 are stale, a job for occasion 17 posted after the
    reset ends STALE_OCCASION, and occasion 18 with tag 2 decodes.
    """

    async def body(self):
        bench = self.bench
        setup = (await self.program({0: Region(8), 1: Region(4, base_slot=8)}))[0]
        for occasion in [5] + list(range(17)):
            await self.force(0, occasion)
        seen = await self.counters((0, 1))
        if seen != [17, 0]:
            self.failures.append(("17 FORCE writes to region 0", "REGION_OCCASION 17, 0", seen))
        self.transmit(setup, 17, [Candidate(0, 4)])
        self.transmit(setup, 18, [Candidate(4, 4)])
        before = [(URGENT, self.spec(setup, 17, [Candidate(0, 4)])),
                  (NORMAL, self.spec(setup, 17, [Candidate(4, 4)]))]
        await self.post_all(before)
        for ring in RINGS:
            accepted = await self.wait_register(
                lambda ring=ring: bench.regs.read("DESC_CONS", ring=ring), 1)
            if accepted != 1:
                self.failures.append((f"ring {ring} job of occasion 17", "accepted before the "
                                      "reset (DESC_CONS 1)", accepted))
        self.send(self.items(0, 17, range(3)))
        if not await self.stream_taken(20_000):
            self.failures.append(("CCEs 0 to 2 of occasion 17", "taken", "held"))
        await ClockCycles(cocotb.top.clk_i, 200)
        stale = await bench.regs.read("CNT_STALE_CCE")

        await self.engine_reset()
        busy = await self.wait_register(
            lambda: bench.regs.read_field("STATUS", "ENGINE_RESET_BUSY"), 0, limit=2000,
            step=4)
        if busy:
            self.failures.append(("ENGINE_RESET.START", "busy clears", "still busy"))
        await bench.wait_buffer_init()
        await self.require_counters("after the engine reset in occasion 17")

        self.send(self.items(0, 17, range(3, 8)))
        late = (URGENT, self.spec(setup, 17, [Candidate(0, 4)]))
        after = [(URGENT, self.spec(setup, 18, [Candidate(0, 4)])),
                 (NORMAL, self.spec(setup, 18, [Candidate(4, 4)]))]
        await self.post_all([late] + after)
        self.send(self.items(0, 18))
        await self.require_done("occasion 18 after the engine reset")
        self.check(statuses_only=(occasions.ENGINE_RESET,))
        stale = await bench.regs.read("CNT_STALE_CCE") - stale
        if stale != len(self.block.stale_cces):
            self.failures.append(("CCEs 3 to 7 of occasion 17 after the reset",
                                  f"CNT_STALE_CCE up by {len(self.block.stale_cces)}", stale))
        await self.require_counters("after occasion 18")


@pyuvm.test()
class test_top_region_overlap(OccasionTest):
    """OR6: of two overlapping regions the higher-numbered one is refused.

    Region 1 is written first at slots 4 to 11 and region 0 then at slots 0 to 7. Region 1
    reads OVERLAP, a job naming it ends BAD_REGION and its CCE is malformed, while region 0
    runs. Moved to slots 8 to 15, region 1 is legal again. A job on a ring outside a
    region's RING_MASK ends BAD_RING.
    """

    async def body(self):
        bench = self.bench
        regs = bench.regs
        setups = {}
        setups[1] = await bench.setup_region(1, Region(8, base_slot=4))
        setups[0] = await bench.setup_region(0, Region(8))
        for index in (1, 0):
            self.block.set_slots(index, setups[index].region.base_slot,
                                 setups[index].region.cce_count)
            self.block.set_ring_mask(index, BOTH_RINGS)
        flags = [await regs.read_field("RINGS", "OVERLAP", region=r) for r in (0, 1)]
        want = [int(self.block.overlap(r)) for r in (0, 1)]
        if flags != want:
            self.failures.append(("region 1 at slots 4 to 11 after region 0 at 0 to 7",
                                  f"OVERLAP {want}", flags))
        slots = await regs.read("SLOTS", region=1)
        if slots != setups[1].slots_word(bench.map):
            self.failures.append(("refused REGION_SLOTS", "read back as written", hex(slots)))

        self.transmit(setups[0], 0, [Candidate(0, 4)])
        self.transmit(setups[1], 0, [Candidate(0, 4)])
        malformed = await regs.read("CNT_MALFORMED_CCE")
        jobs = [(URGENT, self.spec(setups[1], 0, [Candidate(0, 4)])),
                (URGENT, self.spec(setups[0], 0, [Candidate(0, 4)])),
                (NORMAL, self.spec(setups[0], 0, [Candidate(4, 4)]))]
        await self.post_all(jobs)
        self.send(self.items(1, 0, [0]) + self.items(0, 0))
        await self.require_done("jobs beside a refused region")
        malformed = await regs.read("CNT_MALFORMED_CCE") - malformed
        if malformed != len(self.block.malformed_cces):
            self.failures.append(("CCE of the refused region",
                                  f"CNT_MALFORMED_CCE up by {len(self.block.malformed_cces)}",
                                  malformed))

        # Moved clear of region 0
        setups[1] = await bench.setup_region(1, Region(8, base_slot=8))
        self.block.set_slots(1, 8, 8)
        flag = await regs.read_field("RINGS", "OVERLAP", region=1)
        if flag:
            self.failures.append(("region 1 moved to slots 8 to 15", "OVERLAP 0", flag))
        self.transmit(setups[1], 0, [Candidate(4, 4)])
        await self.post_all([(NORMAL, self.spec(setups[1], 0, [Candidate(4, 4)])),
                             (URGENT, self.closing(setups[1], 0))])
        self.send(self.items(1, 0))
        await self.require_done("region 1 legal again")

        # Ring outside the mask
        setups[2] = await bench.setup_region(2, Region(4, base_slot=16), ring_mask(URGENT))
        self.block.set_slots(2, 16, 4)
        self.block.set_ring_mask(2, ring_mask(URGENT))
        await self.post_all([(NORMAL, self.spec(setups[2], 0, [Candidate(0, 4)]))])
        await self.require_done("normal-ring job of an urgent-only region")
        self.check()
        await self.require_counters("after the overlap cases")


# CLOSING JOBS
@pyuvm.test()
class test_top_occasion_empty_closing_job(OccasionTest):
    """A closing job with no candidate, on each ring.

    The urgent ring closes occasion 0 with a job of no candidate, which resolves before any
    CCE arrives, and the region must wait for the normal ring's job. The normal ring then
    closes occasion 1 with a job of no candidate, posted while occasion 0 is current, so it
    waits in its slot, and occasion 1 must wait for the urgent ring's job. Empty jobs write
    a job record and no candidate record.
    """

    async def body(self):
        setup = (await self.program({0: Region(8)}))[0]
        self.transmit(setup, 0, [Candidate(0, 4)])
        self.transmit(setup, 1, [Candidate(4, 4)])
        await self.post_all([(URGENT, self.closing(setup, 0))])
        await self.require_done("urgent empty closing job of the current occasion",
                                rings=(URGENT,))
        await ClockCycles(cocotb.top.clk_i, 1000)
        self.check()
        await self.require_counters("urgent part of occasion 0 closed, normal part open")

        await self.post_all([(NORMAL, self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)])),
                             (NORMAL, self.closing(setup, 1)),
                             (URGENT, self.spec(setup, 1, [Candidate(4, 4), Candidate(0, 2)]))])
        self.send(self.items(0, 0))
        await self.require_done("normal ring, occasion 0 decoded", rings=(NORMAL,))
        await ClockCycles(cocotb.top.clk_i, 1000)
        await self.read_records(URGENT)
        self.check()
        await self.require_counters("normal part of occasion 1 closed, urgent part open")

        self.send(self.items(0, 1))
        await self.require_done("both occasions")
        self.check()
        await self.require_counters("after both occasions")
