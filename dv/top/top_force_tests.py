import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from gsk_tb import model
from gsk_tb.stream_port import PortTrace
from gsk_tb.top_env import NORMAL, URGENT, check_job, find_cores, occasion_llrs, ring_mask
from top_tests import RNTI, TopTest

Candidate = model.blind.Candidate
Region = model.coreset.Region

FORCED = 0  # region released by FORCE, urgent ring
BLOCKER = 1  # region of the long decodes, normal ring
ISSUE_WAIT = 150  # cycles from the last late beat to the FORCE write
FULL_WAIT = 20_000  # cycles the blockers may take to fill every core
RECORD_WAIT = 20_000  # cycles an early candidate may take to have its record written
EARLY_WAIT = 1_000  # cycles the other early candidates are given before the blockers
COLLECT_LIMIT = 200_000
COUNTERS = ("CNT_JOBS", "CNT_CANDIDATES", "CNT_STALE_CCE", "CNT_MALFORMED_CCE",
            "CNT_ECC_CORRECTED", "CNT_ECC_UNCORRECTABLE")

# Forced job: three short codes (N = 256, 256, 128) on their own CCEs, each carrying a PDCCH
FORCED_CANDIDATES = [Candidate(0, 2), Candidate(2, 2), Candidate(4, 1)]
FORCED_SIZE = 40


def clock():
    return cocotb.top.clk_i


class CoreWatch:
    """Core handshakes sampled every cycle, numbered like TopBench.cycle."""

    def __init__(self, bench, cores):
        self.bench = bench
        self.cores = cores
        self.open = set()  # cycles in which some core can take a task
        self.results = set()  # cycles with a result offered by some core
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(clock())
            await ReadOnly()
            cycle = self.bench.cycle
            if any(int(core.task_ready_o.value) for core in self.cores):
                self.open.add(cycle)
            if any(int(core.result_valid_o.value) for core in self.cores):
                self.results.add(cycle)

    def open_between(self, first, last):
        return sorted(cycle for cycle in self.open if first <= cycle <= last)

    def results_between(self, first, last):
        return sorted(cycle for cycle in self.results if first <= cycle <= last)


class ForceTest(TopTest):
    """Region 0 (urgent ring) holds the forced job, and region 1 the other jobs, mostly
    long decodes on the normal ring that keep every core busy. The FORCE is always written
    while REGION_OCCASION holds the occasion that it names and no closing job can release
    it, so it acts on the edge after its write (edge w + 1).

    A candidate counts as decoded before the release when its candidate record was seen on
    m_axi before the FORCE write. It counts as never decoded when no core could take a task
    (task_ready_o low on every core) in any cycle from the first beat of its CCEs to
    w + 1. The core handshakes are only used to place the stimulus and to sort the
    candidates in this way. Every expected record comes from the model or from the
    specification's WITHDRAWN record."""

    def build_phase(self):
        super().build_phase()
        self.trace = PortTrace(self.bench)
        self.withdrawn = None
        self.stale = None

    async def body(self):
        code = self.bench.map.code
        self.withdrawn = code("WITHDRAWN")
        self.stale = code("STALE_OCCASION")
        if self.withdrawn != 0x05 or self.stale != 0x33:
            self.failures.append(("register header codes", "WITHDRAWN 0x05, STALE_OCCASION "
                                  "0x33", (hex(self.withdrawn), hex(self.stale))))
        self.cores = find_cores(cocotb.top)
        if len(self.cores) != self.build.num_cores:
            raise LookupError(f"{len(self.cores)} core handles, {self.build.num_cores} cores")
        self.watch = CoreWatch(self.bench, self.cores)
        await self.scenario()

    # REGIONS AND STIMULUS
    async def two_regions(self, forced_cces, blocker_cces, blocker_rings=ring_mask(NORMAL)):
        regions = {FORCED: Region(forced_cces),
                   BLOCKER: Region(blocker_cces, base_slot=forced_cces)}
        masks = {FORCED: ring_mask(URGENT), BLOCKER: blocker_rings}
        self.setups = await self.regions(regions, masks)
        return self.setups

    def transmit(self, setup, candidates, size=FORCED_SIZE, n_max_log2=9):
        sent = [(cand, self.payload(size), RNTI, 6.0, n_max_log2) for cand in candidates]
        return occasion_llrs(setup.region, sent, self.rng)

    def blockers(self, first_cce=0):
        """Long decodes: N_MAX codes (A = 140) that run to the end, enough of them to fill
        every core and its queue."""
        if self.build.n_max_log2 >= 10:
            level, count = 8, 6
        else:
            level, count = 4, 4
        return [Candidate(first_cce + level * i, level) for i in range(count)]

    def blocker_job(self, occasion, candidates):
        setup = self.setups[BLOCKER]
        llrs = self.transmit(setup, candidates, 140, self.build.n_max_log2)
        spec = self.spec(setup, occasion, candidates, sizes=(140,),
                         n_max_log2=self.build.n_max_log2)
        spec.predict(llrs)
        return spec, llrs

    def check_plain(self, label, spec, record):
        before = len(self.failures)
        check_job(self.bench, spec, record, self.failures)
        for number in range(before, len(self.failures)):
            stimulus, expected, got = self.failures[number]
            self.failures[number] = (f"{label}: {stimulus}", expected, got)

    @staticmethod
    def cces_of(candidates):
        return sorted({cce for cand in candidates
                       for cce in range(cand.start_cce, cand.start_cce + cand.aggregation)})

    async def send(self, region, occasion, llrs, cces):
        """Streams the CCEs; returns the cycle of the first beat's transfer."""
        start = len(self.bench.llr_beats)
        await self.bench.stream_cces([(region, cce, occasion, llrs[cce]) for cce in cces])
        return self.bench.llr_beats[start][0]

    # CORES
    async def wait_full(self, label):
        """Waits until no core can take a task; the first cycle after that is returned."""
        for _ in range(FULL_WAIT):
            await FallingEdge(clock())
            await ReadOnly()
            if not any(int(core.task_ready_o.value) for core in self.cores):
                await RisingEdge(clock())
                return self.bench.cycle
        raise TimeoutError(f"{label}: the cores never all refused a task in {FULL_WAIT} cycles "
                           f"({len(self.watch.results)} result cycles, "
                           f"{len(self.bench.aw_log)} write bursts, {await self.snapshot()})")

    async def snapshot(self):
        regs = self.bench.regs
        state = {}
        for ring in (URGENT, NORMAL):
            state[f"ring {ring}"] = dict(
                desc_cons=await regs.read("DESC_CONS", ring=ring),
                cpl_prod=await regs.read("CPL_PROD", ring=ring),
                in_flight=await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=ring))
        state["occasions"] = [await regs.read("OCCASION", region=index) for index in range(4)]
        state["status"] = hex(await regs.read("STATUS"))
        return state

    async def wait_busy(self, label):
        for _ in range(FULL_WAIT):
            await FallingEdge(clock())
            await ReadOnly()
            if any(int(core.busy_o.value) for core in self.cores):
                cycle = self.bench.cycle
                await RisingEdge(clock())
                return cycle
        raise TimeoutError(f"{label}: no core started a decode in {FULL_WAIT} cycles")

    async def wait_records(self, spec, indices, label):
        """Waits until the candidate records of these candidates have crossed m_axi."""
        addresses = {spec.result_addr + 64 * index for index in indices}
        for _ in range(RECORD_WAIT // 10):
            seen = {address for _, address in self.bench.aw_log}
            if addresses <= seen:
                return
            await ClockCycles(clock(), 10)
        raise TimeoutError(f"{label}: records of candidates {sorted(indices)} not written in "
                           f"{RECORD_WAIT} cycles")

    def record_cycle(self, spec, index):
        address = spec.result_addr + 64 * index
        return next((cycle for cycle, seen in self.bench.aw_log if seen == address), None)

    # FORCE
    async def force(self, region, occasion, label):
        """FORCE naming the current occasion, with REGION_OCCASION read on either side.
        Returns w, the cycle of the edge that takes the write."""
        regs = self.bench.regs
        _, before = await self.trace.read("OCCASION", region=region)
        taken, _ = await self.trace.write("RELEASE", self.bench.map.encode(
            "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=region)
        cycle, after = await self.trace.read("OCCASION", region=region)
        if cycle <= taken + 1:
            await ClockCycles(clock(), 2)
            after = await regs.read("OCCASION", region=region)
        want = (occasion & 0xFF, (occasion + 1) & 0xFF)
        if (before, after) != want:
            self.failures.append((f"{label}: REGION_OCCASION of region {region} before and "
                                  "after FORCE", want, (before, after)))
        return taken

    # RECORDS
    def withdrawn_record(self):
        return model.blind.error_record(self.withdrawn)

    def check_records(self, label, spec, record, choices):
        """choices holds, per candidate, the records the specification allows. The record
        that matches is kept as the expected one, and the job record must then agree with
        it. Returns the matching record of each candidate, None where none matches."""
        seen = self.bench.candidate_records(spec)
        matched = []
        for index, (allowed, got) in enumerate(zip(choices, seen)):
            match = next((want for want in allowed if self.same(want, got)), None)
            if match is None:
                names = " or ".join(self.describe(want) for want in allowed)
                self.failures.append((f"{label}: candidate {index} {spec.candidates[index]}",
                                      names, self.describe_bytes(got)))
            matched.append(match)
        spec.records = [match or allowed[0] for match, allowed in zip(matched, choices)]
        spec.expect_status = 0
        self.check_plain(label, spec, record)
        return matched

    @staticmethod
    def same(want, got):
        if want.status:
            return got == want.to_bytes()
        data = bytearray(got)
        data[12:16] = bytes(4)
        return bytes(data) == want.to_bytes()

    def describe(self, record):
        if record is None:
            return "no allowed record"
        if record.status == self.withdrawn:
            return "WITHDRAWN error record"
        return (f"model record (detected {int(record.detected)}, metric {record.metric}, "
                f"payload {record.payload_int:#x})")

    def describe_bytes(self, data):
        word0 = int.from_bytes(data[0:4], "little")
        return (f"STATUS {word0 & 0xFF:#x} DETECTED {word0 >> 8 & 1} METRIC "
                f"{int.from_bytes(data[4:8], 'little')} ET_INDEX "
                f"{int.from_bytes(data[8:12], 'little')} CYCLES "
                f"{int.from_bytes(data[12:16], 'little')} record {data.hex()}")

    async def collect_one(self, ring):
        records = await self.bench.collect(ring, 1, COLLECT_LIMIT)
        return records[0]

    # COUNTERS AND LOG
    async def counters(self):
        return {name: await self.bench.regs.read(name) for name in COUNTERS}

    async def require_counters(self, label, before, jobs, candidates):
        await ClockCycles(clock(), 100)
        after = await self.counters()
        seen = {name: (after[name] - before[name]) & 0xFFFFFFFF for name in COUNTERS}
        want = {name: 0 for name in COUNTERS}
        want.update(CNT_JOBS=jobs, CNT_CANDIDATES=candidates)
        if seen != want:
            self.failures.append((f"{label}: counter increments", want, seen))

    async def require_empty_log(self, label):
        status = await self.bench.regs.read("ERRLOG_STATUS")
        count = self.bench.map.decode("ERRLOG_STATUS", status, "COUNT")
        overflow = self.bench.map.decode("ERRLOG_STATUS", status, "OVERFLOW")
        if count or overflow:
            code = await self.bench.regs.read("ERRLOG_CODE")
            info = await self.bench.regs.read("ERRLOG_INFO")
            self.failures.append((f"{label}: error log", "empty, no scheduler outcome is "
                                  "logged", f"COUNT {count} OVERFLOW {overflow}, oldest "
                                  f"CODE word {code:#x} INFO {info:#x}"))

    async def require_occasion(self, label, region, want):
        seen = await self.bench.regs.read("OCCASION", region=region)
        if seen != want & 0xFF:
            self.failures.append((f"{label}: REGION_OCCASION of region {region}", want, seen))

    # NEXT OCCASION
    async def next_occasion(self, label, occasion):
        """The forced region's next occasion, new PDCCHs on the same CCEs, decodes as the
        model says."""
        setup = self.setups[FORCED]
        sent = [FORCED_CANDIDATES[1], FORCED_CANDIDATES[2]]
        llrs = self.transmit(setup, sent)
        spec = self.spec(setup, occasion, FORCED_CANDIDATES)
        spec.predict(llrs)
        self.bench.post(URGENT, spec)
        await self.bench.doorbell(URGENT)
        closing = None
        if (setup.rings >> NORMAL) & 1:
            closing = self.closing(setup, occasion)
            closing.records = []
            self.bench.post(NORMAL, closing)
            await self.bench.doorbell(NORMAL)
        await self.send(FORCED, occasion, llrs, self.cces_of(FORCED_CANDIDATES))
        self.check_plain(f"{label}: next occasion {occasion}", spec,
                         await self.collect_one(URGENT))
        if closing is not None:
            self.check_plain(f"{label}: next occasion {occasion} closing job", closing,
                             await self.collect_one(NORMAL))
        return 2 if closing else 1


# CANDIDATES WAITING FOR A CORE
class WaitingTest(ForceTest):
    """The CCEs of the forced job's early candidates are sent first, and those of a table
    prefix among them must be decoded and written. Long decodes of other jobs then fill
    every core, the late candidates' CCEs are sent, so their tasks wait for a core, and
    FORCE is written issue_wait cycles after their last beat while every core still
    refuses tasks.

    Every late candidate must read WITHDRAWN (Outcomes outside normal posting), so a task
    left at the dispatch input and run after the release, or dropped with an OK record,
    fails. An early candidate whose record crossed m_axi before the FORCE must keep the
    model's record. The order in which a job's candidates are dispatched is free, so an
    early candidate after a late one in the table may have been decoded or not, and it
    must read the model's record or WITHDRAWN. The blockers of region 1 must decode as
    the model says. With same_region the blockers are the normal ring's job of the forced
    occasion, so each one without a record before the FORCE may read the model's record
    or WITHDRAWN. The job records must count the WITHDRAWN records in CAND_ERRORS, CNT_JOBS
    and CNT_CANDIDATES must count every record, nothing may be logged, and the next
    occasion of region 0 must decode as the model says."""

    candidates = FORCED_CANDIDATES
    early = ()
    issue_wait = ISSUE_WAIT
    same_region = False

    async def scenario(self):
        bench = self.bench
        large = self.build.n_max_log2 >= 10
        cands = list(self.candidates)
        late = [index for index in range(len(cands)) if index not in self.early]
        prefix = [index for index in self.early if index < min(late, default=len(cands))]
        label = (f"early candidates {list(self.early)}, late {late}, FORCE "
                 f"{self.issue_wait} cycles after the late CCEs")
        occasion = 0
        if self.same_region:
            label += ", blockers in the forced occasion"
            region = Region(64 if large else 32)
            setup = (await self.regions({FORCED: region}))[FORCED]
            self.setups = {FORCED: setup, BLOCKER: setup}
            blocker_cands = self.blockers(16)
            sent = [(cand, self.payload(FORCED_SIZE), RNTI, 6.0, 9) for cand in cands]
            sent += [(cand, self.payload(140), RNTI, 6.0, self.build.n_max_log2)
                     for cand in blocker_cands]
            forced_llrs = blocker_llrs = occasion_llrs(region, sent, self.rng)
            blocker = self.spec(setup, occasion, blocker_cands, sizes=(140,),
                                n_max_log2=self.build.n_max_log2)
        else:
            await self.two_regions(16, 64 if large else 32)
            forced_llrs = self.transmit(self.setups[FORCED], cands)
            blocker, blocker_llrs = self.blocker_job(occasion, self.blockers())
        before = await self.counters()

        forced = self.spec(self.setups[FORCED], occasion, cands)
        bench.post(URGENT, forced)
        bench.post(NORMAL, blocker)
        await bench.doorbell(URGENT)
        await bench.doorbell(NORMAL)

        early_cands = [cands[index] for index in self.early]
        late_cands = [cands[index] for index in late]
        if early_cands:
            await self.send(FORCED, occasion, forced_llrs, self.cces_of(early_cands))
            await self.wait_records(forced, prefix, label)
            if len(prefix) < len(self.early):
                await ClockCycles(clock(), EARLY_WAIT)

        await self.send(blocker.region.index, occasion, blocker_llrs,
                        self.cces_of(blocker.candidates))
        full = await self.wait_full(label)
        first = await self.send(FORCED, occasion, forced_llrs, self.cces_of(late_cands))
        await ClockCycles(clock(), self.issue_wait)
        taken = await self.force(FORCED, occasion, label)

        # Scenario as set up
        opened = self.watch.open_between(first, taken + 1)
        if opened:
            self.failures.append((f"{label}: cores from the late CCEs to the release",
                                  f"no core ready for a task in cycles {first} to {taken + 1}",
                                  f"ready in cycles {opened[:8]}"))
        decoded = self.written_before(forced, taken)
        wrong = [index for index in decoded if index in late]
        if wrong:
            self.failures.append((f"{label}: late candidates", "no record before the FORCE",
                                  wrong))

        job = forced.model_job()
        choices = []
        for index, cand in enumerate(cands):
            decode = model.blind.decode_candidate(job, cand, forced_llrs)
            if index in late:
                choices.append([self.withdrawn_record()])
            elif index in decoded:
                choices.append([decode])
            else:
                choices.append([decode, self.withdrawn_record()])
        record = await self.collect_one(URGENT)
        chosen = self.check_records(f"{label}: forced job", forced, record, choices)

        record = await self.collect_one(NORMAL)
        blockers_done = self.written_before(blocker, taken)
        if self.same_region:
            job = blocker.model_job()
            blocker_choices = []
            for index, cand in enumerate(blocker.candidates):
                decode = model.blind.decode_candidate(job, cand, blocker_llrs)
                blocker_choices.append([decode] if index in blockers_done
                                       else [decode, self.withdrawn_record()])
            blocker_chosen = self.check_records(f"{label}: blocker job", blocker, record,
                                                blocker_choices)
        else:
            self.check_plain(f"{label}: blocker job", blocker, record)
            blocker_chosen = blocker.records
            await self.require_occasion(label, BLOCKER, occasion + 1)

        await self.require_occasion(label, FORCED, occasion + 1)
        jobs = 2 + await self.next_occasion(label, occasion + 1)
        await self.require_occasion(label, FORCED, occasion + 2)
        records = len(cands) + len(blocker.candidates) + len(FORCED_CANDIDATES)
        await self.require_counters(label, before, jobs, records)
        await self.require_empty_log(label)
        self.figures.update(
            full_cycle=full, late_first_beat=first, force_edge=taken,
            records_before_force=decoded, blocker_records_before_force=blockers_done,
            outcomes=[self.describe(record) for record in chosen],
            blocker_withdrawn=sum(r is not None and r.status == self.withdrawn
                                  for r in blocker_chosen),
            blockers=len(blocker.candidates), cycles=bench.cycle)

    def written_before(self, spec, taken):
        return [index for index in range(len(spec.candidates))
                if (cycle := self.record_cycle(spec, index)) is not None and cycle <= taken]


@pyuvm.test()
class test_top_force_waiting_all(WaitingTest):
    early = ()


@pyuvm.test()
class test_top_force_waiting_single(WaitingTest):
    candidates = [Candidate(0, 2)]


@pyuvm.test()
class test_top_force_waiting_first(WaitingTest):
    early = (1, 2)
    issue_wait = 40


@pyuvm.test()
class test_top_force_waiting_middle(WaitingTest):
    early = (0, 2)
    issue_wait = 300


@pyuvm.test()
class test_top_force_waiting_last(WaitingTest):
    early = (0, 1)


@pyuvm.test()
class test_top_force_waiting_last_soon(WaitingTest):
    early = (0, 1)
    issue_wait = 4


@pyuvm.test()
class test_top_force_waiting_last_long(WaitingTest):
    early = (0, 1)
    issue_wait = 600


@pyuvm.test()
class test_top_force_waiting_two(WaitingTest):
    early = (0,)


@pyuvm.test()
class test_top_force_waiting_same_region(WaitingTest):
    early = (0, 1)
    same_region = True


# CORES FREED AROUND THE RELEASE
class FreedTest(WaitingTest):
    """Rounds of test_top_force_waiting_last in which a FORCE of region 1, the blockers'
    region, is written a few cycles ahead of the FORCE of region 0, so that the withdrawn
    blockers free the cores around region 0's release while its last candidate waits for
    one. Take r as the first cycle after the late CCE's first beat in which a core can
    take a task. When r is after w + 1 the candidate was never decoded by the release and
    must read WITHDRAWN. Otherwise it may have been dispatched before the release, and it
    may read the model's record or WITHDRAWN, but never a record of a decode that did not
    run. Every offset r - (w + 1) in required must occur. A blocker without a record
    before its FORCE may read the model's record or WITHDRAWN, and every round's early
    candidates, which are the next occasion of region 0, must keep the model's records."""

    delays = ()
    required = ()

    async def scenario(self):
        bench = self.bench
        large = self.build.n_max_log2 >= 10
        await self.two_regions(16, 64 if large else 32)
        before = await self.counters()
        rounds = []
        withdrawn = 0
        for occasion, delay in enumerate(self.delays):
            label = f"FORCE of region 1 {delay} idle cycles ahead of region 0's"
            forced_llrs = self.transmit(self.setups[FORCED], FORCED_CANDIDATES)
            forced = self.spec(self.setups[FORCED], occasion, FORCED_CANDIDATES)
            blocker, blocker_llrs = self.blocker_job(occasion, self.blockers())
            bench.post(URGENT, forced)
            bench.post(NORMAL, blocker)
            await bench.doorbell(URGENT)
            await bench.doorbell(NORMAL)

            await self.send(FORCED, occasion, forced_llrs, self.cces_of(FORCED_CANDIDATES[:2]))
            await self.wait_records(forced, (0, 1), label)
            await self.send(BLOCKER, occasion, blocker_llrs, self.cces_of(blocker.candidates))
            await self.wait_full(label)
            first = await self.send(FORCED, occasion, forced_llrs,
                                    self.cces_of(FORCED_CANDIDATES[2:]))
            await ClockCycles(clock(), ISSUE_WAIT)
            counters = [await bench.regs.read("OCCASION", region=index)
                        for index in (FORCED, BLOCKER)]
            freed, _ = await self.trace.write("RELEASE", bench.map.encode(
                "REGION_RELEASE", FORCE=1, OCCASION=occasion), region=BLOCKER)
            if delay:
                await ClockCycles(clock(), delay)
            taken, _ = await self.trace.write("RELEASE", bench.map.encode(
                "REGION_RELEASE", FORCE=1, OCCASION=occasion), region=FORCED)
            await ClockCycles(clock(), 2)
            counters += [await bench.regs.read("OCCASION", region=index)
                         for index in (FORCED, BLOCKER)]
            want = [occasion, occasion, occasion + 1, occasion + 1]
            if counters != want:
                self.failures.append((f"{label}: REGION_OCCASION of regions 0 and 1 before "
                                      "and after the FORCE writes", want, counters))

            reopened = min((cycle for cycle in self.watch.open if cycle >= first),
                           default=None)
            offset = None if reopened is None else reopened - (taken + 1)
            decoded = self.written_before(forced, taken)
            if decoded != [0, 1]:
                self.failures.append((f"{label}: records before the FORCE",
                                      "candidates 0 and 1", decoded))
            job = forced.model_job()
            late = [self.withdrawn_record()]
            if offset is not None and offset <= 0:
                late.insert(0, model.blind.decode_candidate(job, FORCED_CANDIDATES[2],
                                                            forced_llrs))
            choices = [[model.blind.decode_candidate(job, cand, forced_llrs)]
                       for cand in FORCED_CANDIDATES[:2]] + [late]
            chosen = self.check_records(f"{label}: forced job", forced,
                                        await self.collect_one(URGENT), choices)

            job = blocker.model_job()
            done = self.written_before(blocker, freed)
            blocker_choices = []
            for index, cand in enumerate(blocker.candidates):
                decode = model.blind.decode_candidate(job, cand, blocker_llrs)
                blocker_choices.append([decode] if index in done
                                       else [decode, self.withdrawn_record()])
            blocker_chosen = self.check_records(
                f"{label}: blocker job", blocker, await self.collect_one(NORMAL),
                blocker_choices)
            withdrawn += sum(record is not None and record.status == self.withdrawn
                             for record in blocker_chosen)
            rounds.append(dict(delay=delay, force=taken, blocker_force=freed,
                               core_ready=reopened, offset=offset,
                               late=self.describe(chosen[2])))

        missing = [offset for offset in self.required
                   if offset not in {entry["offset"] for entry in rounds}]
        if missing:
            self.failures.append(("FORCE sweep", f"r - (w + 1) at each of "
                                  f"{list(self.required)}", [entry["offset"] for entry in rounds]))
        label = "after the rounds"
        occasion = len(self.delays)
        await self.require_occasion(label, FORCED, occasion)
        await self.require_occasion(label, BLOCKER, occasion)
        jobs = 2 * occasion + await self.next_occasion(label, occasion)
        records = occasion * (len(FORCED_CANDIDATES) + len(self.blockers()))
        await self.require_counters(label, before, jobs, records + len(FORCED_CANDIDATES))
        await self.require_empty_log(label)
        self.figures.update(rounds=rounds, blockers_withdrawn=withdrawn, cycles=bench.cycle)


@pyuvm.test()
class test_top_force_waiting_freed(FreedTest):
    delays = (0, 1, 2, 5, 6)
    required = (2, 1, 0, -3)


@pyuvm.test()
class test_top_force_dispatch_at_release(FreedTest):
    """The rounds of the sweep in which a core turns free one or two cycles before the
    release edge, while the forced job's last candidate waits for it."""

    delays = (3, 4)
    required = (-1, -2)


# CANDIDATE BEING DECODED
@pyuvm.test()
class test_top_force_running(ForceTest):
    """The forced job has a long candidate (AL16, A = 140, N_MAX) and a short one (AL2).
    The long candidate's CCEs are sent alone, so the first core to turn busy decodes it.
    Region 1's long decodes then fill every core, the short candidate's CCEs are sent, and
    FORCE is written while the long candidate still runs (no core has offered a result
    since it started) and no core can take a task. No result of the long candidate has
    reached the scheduler by the cycle of the release, so the specification withdraws it,
    and both candidates must read WITHDRAWN.
    Job record, blockers, counters, log and the next occasion are checked as in the
    waiting tests."""

    async def scenario(self):
        bench = self.bench
        large = self.build.n_max_log2 >= 10
        await self.two_regions(24, 64 if large else 32)
        label = "long candidate running, short one waiting"
        occasion = 0
        before = await self.counters()
        long_cand, short_cand = Candidate(0, 16), Candidate(16, 2)
        setup = self.setups[FORCED]
        llrs = occasion_llrs(setup.region, [
            (long_cand, self.payload(140), RNTI, 6.0, self.build.n_max_log2),
            (short_cand, self.payload(140), RNTI, 6.0, self.build.n_max_log2)], self.rng)
        forced = self.spec(setup, occasion, [long_cand, short_cand], sizes=(140,),
                           n_max_log2=self.build.n_max_log2)
        blocker, blocker_llrs = self.blocker_job(occasion, self.blockers())
        bench.post(URGENT, forced)
        bench.post(NORMAL, blocker)
        await bench.doorbell(URGENT)
        await bench.doorbell(NORMAL)

        await self.send(FORCED, occasion, llrs, self.cces_of([long_cand]))
        started = await self.wait_busy(label)
        await self.send(BLOCKER, occasion, blocker_llrs, self.cces_of(blocker.candidates))
        full = await self.wait_full(label)
        first = await self.send(FORCED, occasion, llrs, self.cces_of([short_cand]))
        await ClockCycles(clock(), ISSUE_WAIT)
        taken = await self.force(FORCED, occasion, label)

        # Scenario as set up
        results = self.watch.results_between(started, taken + 1)
        if results:
            self.failures.append((f"{label}: long candidate at the release",
                                  f"no result from cycle {started} to {taken + 1}",
                                  f"results in cycles {results[:8]}"))
        opened = self.watch.open_between(first, taken + 1)
        if opened:
            self.failures.append((f"{label}: cores from the short candidate's CCEs to the "
                                  "release", f"no core ready for a task in cycles {first} to "
                                  f"{taken + 1}", f"ready in cycles {opened[:8]}"))
        for index in (0, 1):
            cycle = self.record_cycle(forced, index)
            if cycle is not None and cycle <= taken:
                self.failures.append((f"{label}: candidate {index}", "no record before the "
                                      "FORCE", f"record written in cycle {cycle}"))

        choices = [[self.withdrawn_record()], [self.withdrawn_record()]]
        record = await self.collect_one(URGENT)
        chosen = self.check_records(f"{label}: forced job", forced, record, choices)
        self.check_plain(f"{label}: blocker job", blocker,
                         await self.collect_one(NORMAL))

        await self.require_occasion(label, FORCED, occasion + 1)
        jobs = 2 + await self.next_occasion(label, occasion + 1)
        await self.require_occasion(label, FORCED, occasion + 2)
        candidates = 2 + len(FORCED_CANDIDATES) + len(blocker.candidates)
        await self.require_counters(label, before, jobs, candidates)
        await self.require_empty_log(label)
        self.figures.update(long_started=started, full_cycle=full, short_first_beat=first,
                            force_edge=taken, long_outcome=self.describe(chosen[0]),
                            cycles=bench.cycle)


# JOB NOT YET TAKEN
@pyuvm.test()
class test_top_force_not_taken(ForceTest):
    """Both scheduler slots of the urgent ring hold jobs of region 1's newer occasion 1, so
    the forced job of region 0 waits in the ring's dispatch stage with its CCEs valid, and
    the job behind it is not read (IN_FLIGHT 3, DESC_CONS 3). FORCE releases region 0,
    and only then is region 1 released by FORCE and its occasion 1 sent. The forced job is
    taken after the release and must end STALE_OCCASION with no candidate record, in ring
    order between the region 1 jobs and the next region 0 job, which must decode its new
    occasion as the model says. CNT_CANDIDATES must not count the stale job."""

    async def scenario(self):
        bench = self.bench
        await self.two_regions(16, 16, blocker_rings=ring_mask(URGENT))
        label = "forced job in the dispatch stage"
        before = await self.counters()
        holders_cands = [Candidate(0, 4), Candidate(8, 8)]
        holder_llrs = self.transmit(self.setups[BLOCKER], holders_cands)
        holders = [self.spec(self.setups[BLOCKER], 1, [cand], last_of_occasion=(index == 1))
                   for index, cand in enumerate(holders_cands)]
        for spec in holders:
            spec.predict(holder_llrs)
        forced_llrs = self.transmit(self.setups[FORCED], FORCED_CANDIDATES)
        forced = self.spec(self.setups[FORCED], 0, FORCED_CANDIDATES)
        forced.expect_status = self.stale
        forced.expect_info = 0
        for spec in holders + [forced]:
            bench.post(URGENT, spec)
        await bench.doorbell(URGENT)
        await self.send(FORCED, 0, forced_llrs, self.cces_of(FORCED_CANDIDATES))
        await ClockCycles(clock(), ISSUE_WAIT)
        await self.require_ring(label, in_flight=3, desc_cons=3)

        setup = self.setups[FORCED]
        sent = [FORCED_CANDIDATES[1], FORCED_CANDIDATES[2]]
        next_llrs = self.transmit(setup, sent)
        following = self.spec(setup, 1, FORCED_CANDIDATES)
        following.predict(next_llrs)
        bench.post(URGENT, following)
        await bench.doorbell(URGENT)
        await ClockCycles(clock(), ISSUE_WAIT)
        await self.require_ring(f"{label}, next job posted", in_flight=3, desc_cons=3)

        await self.force(FORCED, 0, label)
        await ClockCycles(clock(), ISSUE_WAIT)
        await self.require_ring(f"{label}, after its FORCE", in_flight=3, desc_cons=3)
        await self.force(BLOCKER, 0, f"{label}, region 1")
        await self.send(BLOCKER, 1, holder_llrs, self.cces_of(holders_cands))
        await self.send(FORCED, 1, next_llrs, self.cces_of(FORCED_CANDIDATES))

        records = await bench.collect(URGENT, 4, COLLECT_LIMIT)
        for spec, record in zip(holders + [forced, following], records):
            self.check_plain(label, spec, record)
        untouched = bytes([0xA5]) * (64 * len(FORCED_CANDIDATES))
        if bench.read_mem(forced.result_addr, len(untouched)) != untouched:
            self.failures.append((f"{label}: result area of the stale job", "never written",
                                  bench.read_mem(forced.result_addr, len(untouched)).hex()))

        await self.require_occasion(label, FORCED, 2)
        await self.require_occasion(label, BLOCKER, 2)
        candidates = len(holders_cands) + len(FORCED_CANDIDATES)
        await self.require_counters(label, before, 4, candidates)
        await self.require_empty_log(label)
        self.figures.update(cycles=bench.cycle)

    async def require_ring(self, label, in_flight, desc_cons):
        regs = self.bench.regs
        seen = dict(in_flight=await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=URGENT),
                    desc_cons=await regs.read("DESC_CONS", ring=URGENT))
        want = dict(in_flight=in_flight, desc_cons=desc_cons)
        if seen != want:
            self.failures.append((f"{label}: urgent ring", want, seen))


# GATHER MEETING THE NEXT OCCASION
TAKE_WAIT = 400  # cycles for both jobs to reach the scheduler before the stream starts
TAKE_SPAN = 3_000  # cycles after the last beat in which core takes are listed
FORCE_LATENCY = 2  # edges from issuing a register write to the edge that takes it
EDGE_MARGIN = 4  # cycles kept clear of either end of a window


class CoreTrace:
    """busy_o and task_ready_o of every core, sampled every cycle."""

    def __init__(self, bench, cores):
        self.bench = bench
        self.cores = cores
        self.samples = {}  # cycle -> (busy, ready) of each core
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(clock())
            await ReadOnly()
            self.samples[self.bench.cycle] = tuple(
                (int(core.busy_o.value), int(core.task_ready_o.value)) for core in self.cores)

    def takes(self, first, last):
        """Cycles from first to last in which some core took a task: its busy_o rises, or
        its task_ready_o falls while it stays busy."""
        found = []
        for cycle in range(max(first, 1), last + 1):
            before, now = self.samples.get(cycle - 1), self.samples.get(cycle)
            if before is None or now is None:
                continue
            for (busy_was, ready_was), (busy, ready) in zip(before, now):
                if (busy and not busy_was) or (busy_was and busy and ready_was and not ready):
                    found.append(cycle)
                    break
        return found


@pyuvm.test()
class test_top_force_gather_meets_next_occasion(ForceTest):
    """Region 0 (24 CCEs, urgent ring) only. In every round the forced job's last
    candidate is AL16 at A = 40 (N = 512, E = 1,728). The forced occasion's CCEs are sent
    with the next occasion's CCEs right behind them, so the next occasion's first beat is
    held at the port (NEWER) until the release. The next occasion carries another PDCCH
    for the same RNTI on the AL16 candidate's CCEs, and its job, posted behind the forced
    one, must decode as the model says.

    Two sweeps. Alone: the AL16 candidate is the job's only one, so its gather runs from
    its CCEs turning valid until an idle core takes it. Queued: an AL8 candidate ahead of
    it in the table is gathered first, so the AL16 candidate is committed and waits for
    rate recovery through the first part of the window. Each sweep starts with a
    calibration round without FORCE, in which every record must be the model's, and
    which gives the cycle, counted from the forced occasion's last beat, in which a core
    takes the first task:

    - alone, the window runs up to that take, which comes after the AL16 gather ends;
    - queued, the AL16 gather starts at the earliest as the AL8 task is taken and takes
      as long as in the alone sweep, so the window runs up to half of that time after
      the AL8 take. The calibration must show no second take before the window's end.

    The ports show the gather only through these takes, so the FORCE edge is placed in
    the first 70% of the window, with the next occasion's CCEs in increasing and in
    decreasing order. The probes must show, in each round, the edge after the last beat
    and inside the window, the next occasion's first two beats in the slice with tready
    low on the edge, and no core having taken the AL16 task by the edge.

    The AL16 candidate must read WITHDRAWN or exactly the model's record of the forced
    occasion, and the AL8 candidate likewise (Outcomes outside normal posting, Candidate
    record). A record with the next occasion's payload, or a miss that the model does not
    give, fails."""

    sweeps = (("alone", (Candidate(0, 16),)),
              ("queued", (Candidate(16, 8), Candidate(0, 16))))
    fractions = (0.1, 0.3, 0.5, 0.7)

    async def scenario(self):
        bench = self.bench
        bench.llr.clear_pause_generator()
        self.setups = await self.regions({FORCED: Region(24)}, {FORCED: ring_mask(URGENT)})
        self.core_trace = CoreTrace(bench, self.cores)
        before = await self.counters()

        occasion = 0
        records = 0
        rounds = []
        windows = {}
        gather = None
        for name, candidates in self.sweeps:
            calibration = await self.round(occasion, candidates, None, False)
            occasion += 2
            records += len(candidates) + 1
            rounds.append(calibration)
            takes = calibration["takes"]
            if not takes:
                self.failures.append((f"{name} calibration", "a core takes the first task",
                                      "no take"))
                continue
            if gather is None:
                gather = takes[0]
                window = (EDGE_MARGIN, gather - EDGE_MARGIN)
            else:
                window = (EDGE_MARGIN, takes[0] + gather // 2)
                if len(takes) > 1 and takes[1] <= window[1]:
                    self.failures.append((f"{name} calibration", "second take after "
                                          f"{window[1]} cycles", takes[:4]))
            windows[name] = window
            for fraction in self.fractions:
                offset = window[0] + round(fraction * (window[1] - window[0]))
                for descending in (False, True):
                    entry = await self.round(occasion, candidates, offset, descending, window)
                    entry.update(sweep=name)
                    rounds.append(entry)
                    occasion += 2
                    records += len(candidates) + 1

        label = "after the sweeps"
        await self.require_occasion(label, FORCED, occasion)
        await self.require_counters(label, before, len(rounds) * 2, records)
        await self.require_empty_log(label)
        self.figures.update(windows=windows, rounds=rounds, cycles=bench.cycle)

    async def round(self, occasion, candidates, offset, descending, window=None):
        bench = self.bench
        setup = self.setups[FORCED]
        last = candidates[-1]
        forced_llrs = self.transmit(setup, candidates)
        next_llrs = self.transmit(setup, [last])
        forced = self.spec(setup, occasion, candidates)
        following = self.spec(setup, occasion + 1, [last])
        following.predict(next_llrs)
        expected = forced.predict(forced_llrs)
        misread = model.blind.decode_candidate(forced.model_job(), last, next_llrs)
        order = "decreasing" if descending else "increasing"
        label = (f"{len(candidates)} candidates, occasion {occasion}, "
                 + (f"FORCE edge {offset} cycles after the last beat, next occasion in "
                    f"{order} CCE order" if offset is not None else "no FORCE"))
        if misread.payload_int == expected[-1].payload_int:
            raise ValueError(f"{label}: both occasions carry the same payload")

        bench.post(URGENT, forced)
        bench.post(URGENT, following)
        await bench.doorbell(URGENT)
        await ClockCycles(clock(), TAKE_WAIT)

        forced_cces = self.cces_of(candidates)
        next_cces = self.cces_of([last])
        if descending:
            next_cces.reverse()
        start = len(bench.llr_beats)
        bench.send_cces([(FORCED, cce, occasion, forced_llrs[cce]) for cce in forced_cces]
                        + [(FORCED, cce, occasion + 1, next_llrs[cce]) for cce in next_cces])
        count = 7 * len(forced_cces)
        while len(bench.llr_beats) < start + count:
            await RisingEdge(clock())
        final = bench.llr_beats[start + count - 1][0]

        taken = None
        if offset is not None:
            wait = final + offset - 1 - FORCE_LATENCY - bench.cycle
            if wait < 0:
                raise ValueError(f"{label}: the edge passed {-wait} cycles ago")
            if wait:
                await ClockCycles(clock(), wait)
            taken, _ = await self.trace.write("RELEASE", bench.map.encode(
                "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=FORCED)
            await self.require_occasion(label, FORCED, occasion + 1)

        records = await bench.collect(URGENT, 2, COLLECT_LIMIT)
        takes = self.core_trace.takes(final + 1, final + TAKE_SPAN)
        entry = dict(occasion=occasion, order=order, last_beat=final,
                     takes=[cycle - final for cycle in takes])
        if taken is None:
            forced.records = expected
            self.check_plain(label, forced, records[0])
        else:
            edge = taken + 1
            entry.update(edge=edge - final)
            self.require_inside(label, start + count, final, edge, window, len(candidates))
            choices = [[record, self.withdrawn_record()] for record in expected]
            chosen = self.check_records(label, forced, records[0], choices)
            seen = bench.candidate_records(forced)[-1]
            if chosen[-1] is None and self.same(misread, seen):
                self.failures.append((f"{label}: last candidate {last}", "never the next "
                                      "occasion's decode", "the next occasion's decode, "
                                      + self.describe(misread)))
            entry.update(last=self.describe(chosen[-1]) if chosen[-1] is not None
                         else self.describe_bytes(seen))
        self.check_plain(f"{label}: next occasion", following, records[1])
        await self.require_occasion(label, FORCED, occasion + 2)
        return entry

    def require_inside(self, label, held_from, final, edge, window, candidates):
        bench = self.bench
        held = [cycle for cycle, _, _ in bench.llr_beats[held_from:] if cycle <= edge]
        if len(held) != 2 or self.trace.ready.get(edge) != 0:
            self.failures.append((f"{label}: next occasion on the edge", "first two beats "
                                  "in the slice, tready low", f"{len(held)} beats taken, "
                                  f"tready {self.trace.ready.get(edge)}"))
        if not window[0] <= edge - final <= window[1]:
            self.failures.append((f"{label}: FORCE edge after the last beat",
                                  f"{window[0]} to {window[1]} cycles", edge - final))
        takes = self.core_trace.takes(final + 1, edge)
        if len(takes) >= candidates:
            self.failures.append((f"{label}: takes up to the edge", f"fewer than {candidates}",
                                  [cycle - final for cycle in takes]))
