import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly

from gsk_tb.top_env import DESC_BYTES, URGENT, check_job, occasion_llrs, ring_mask
from top_tests import LIMIT, RNTI, Candidate, Region, TopTest

WAIT_LIMIT = 20_000  # cycles for a read to start or finish
QUIET = 3_000  # cycles in which no further record may appear
RING = URGENT
FILL = 0xA5  # result areas before any write


class ReadGate:
    """Holds the beats read from one address range; open(n) lets the first n through."""

    def __init__(self, ram, start, length):
        self.start = start
        self.end = start + length
        self.allowed = 0
        self.changed = Event()
        plain = ram.read_if._read

        async def read(address, size):
            if self.start <= address < self.end:
                while self.allowed <= 0:
                    self.changed.clear()
                    await self.changed.wait()
                self.allowed -= 1
            return await plain(address, size)

        ram.read_if._read = read

    def open(self, beats=1 << 30):
        self.allowed += beats
        self.changed.set()


class ReadLog:
    """Read bursts seen on m_axi as (cycle, id, address), and the R beats of each id."""

    def __init__(self, bench):
        self.bench = bench
        self.bursts = []
        self.beats = {}  # id -> [(cycle, last)]
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.bursts.append((self.bench.cycle, int(dut.m_axi_arid.value),
                                    int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.beats.setdefault(int(dut.m_axi_rid.value), []).append(
                    (self.bench.cycle, int(dut.m_axi_rlast.value)))

    async def burst_at(self, address):
        """Waits for a read burst that starts at address; returns its id and beat count so far."""
        for _ in range(WAIT_LIMIT):
            for _, ident, start in self.bursts:
                if start == address:
                    return ident, len(self.beats.get(ident, []))
            await ClockCycles(self.bench.dut.clk_i, 1)
        raise TimeoutError(f"no read burst at {address:#x} within {WAIT_LIMIT} cycles")

    async def beats_of(self, ident, count):
        for _ in range(WAIT_LIMIT):
            if len(self.beats.get(ident, [])) >= count:
                return
            await ClockCycles(self.bench.dut.clk_i, 1)
        raise TimeoutError(f"read id {ident} did not deliver {count} beats")


class FetchTest(TopTest):
    """Urgent ring with one 8-CCE region whose LLRs are in the buffer before any fetch."""

    async def prepare(self):
        setup = (await self.regions({0: Region(8)}, ring_mask(RING)))[0]
        self.cands = [Candidate(0, 4), Candidate(4, 2), Candidate(6, 2)]
        self.llrs = occasion_llrs(setup.region, [
            (self.cands[0], self.payload(40), RNTI, 8.0, 9),
            (self.cands[2], self.payload(24), RNTI, 8.0, 9)], self.rng)
        self.setup = setup
        self.log = ReadLog(self.bench)
        await self.bench.stream(0, 0, self.llrs)

    def job(self, index, closing):
        spec = self.spec(self.setup, 0, [self.cands[index % 3]], sizes=(40, 24),
                         last_of_occasion=closing)
        spec.predict(self.llrs)
        return spec

    def decoy(self):
        """A job that must never run, with its result area left at FILL."""
        return self.spec(self.setup, 0, [self.cands[1]], sizes=(24,), last_of_occasion=True)

    def forget(self, ring, count):
        """Takes the last count posted specs off the host view, so later posts reuse their
        sequence numbers."""
        del ring.posted[-count:]
        ring.next_seq = (ring.next_seq - count) & 0xFFFF

    async def ring_state(self):
        regs = self.bench.regs
        return dict(desc_cons=await regs.read("DESC_CONS", ring=RING),
                    next_seq=await regs.read("NEXT_SEQ", ring=RING),
                    cpl_prod=await regs.read("CPL_PROD", ring=RING),
                    in_flight=await regs.read_field("RING_STATUS", "IN_FLIGHT", ring=RING),
                    busy=await regs.read_field("RING_STATUS", "BUSY", ring=RING))

    async def expect_state(self, label, **want):
        seen = await self.ring_state()
        seen = {key: seen[key] for key in want}
        if seen != want:
            self.failures.append((label, want, seen))

    async def finish(self, specs, decoys=()):
        bench = self.bench
        for spec, record in zip(specs, await bench.collect(RING, len(specs), LIMIT)):
            check_job(bench, spec, record, self.failures)
        await ClockCycles(bench.dut.clk_i, QUIET)
        await self.expect_state("after the last record", desc_cons=bench.rings[RING].prod,
                                next_seq=len(specs), cpl_prod=len(specs), in_flight=0)
        for spec in decoys:
            area = bench.read_mem(spec.result_addr, 64)
            if area != bytes([FILL]) * 64:
                self.failures.append((f"decoy tag {spec.tag:#x}", "result area untouched",
                                      area.hex()))

    async def set_enable(self, value):
        await self.bench.regs.write_fields("RING_CTRL", ring=RING, ENABLE=value)


# ENABLE CLEARED UNDER A DESCRIPTOR READ
@pyuvm.test()
class test_top_fetch_disable_held_read(FetchTest):
    """A descriptor whose last beat arrives with ENABLE clear is not accepted and runs once
    after ENABLE is set."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        ring = bench.rings[RING]
        gate = ReadGate(bench.ram, ring.desc_base, DESC_BYTES)
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(ring.desc_base)

        await self.set_enable(0)
        gate.open()
        await self.log.beats_of(ident, before + DESC_BYTES // 16)
        await ClockCycles(bench.dut.clk_i, 200)
        await self.expect_state("held descriptor arrived with ENABLE clear", desc_cons=0,
                                next_seq=0, cpl_prod=0, in_flight=0, busy=0)

        await self.set_enable(1)
        await self.finish(specs)


@pyuvm.test()
class test_top_fetch_reenable_before_data(FetchTest):
    """ENABLE cleared and set again before any beat of a held descriptor read leaves every job
    run exactly once in ring order, and index and base writes made while ENABLE is set are
    ignored."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        regs = bench.regs
        ring = bench.rings[RING]
        gate = ReadGate(bench.ram, ring.desc_base, DESC_BYTES)
        specs = [self.job(0, False), self.job(1, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        await self.log.burst_at(ring.desc_base)

        await regs.write("DESC_CONS", 2, ring=RING)
        await regs.write("DESC_BASE_LO", ring.desc_base + 0x1000, ring=RING)
        seen = dict(desc_cons=await regs.read("DESC_CONS", ring=RING),
                    desc_base=await regs.read("DESC_BASE_LO", ring=RING))
        want = dict(desc_cons=0, desc_base=ring.desc_base)
        if seen != want:
            self.failures.append(("DESC_CONS and DESC_BASE_LO written with ENABLE set", want,
                                  seen))

        await self.set_enable(0)
        await ClockCycles(bench.dut.clk_i, 20)
        await self.set_enable(1)
        gate.open()
        await self.finish(specs)


@pyuvm.test()
class test_top_fetch_reenable_before_last_beat(FetchTest):
    """ENABLE cleared before the first beat of a held descriptor read and set again before
    its last beat leaves every job run exactly once in ring order."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        ring = bench.rings[RING]
        gate = ReadGate(bench.ram, ring.desc_base, DESC_BYTES)
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(ring.desc_base)

        await self.set_enable(0)
        gate.open(DESC_BYTES // 16 - 1)
        await self.log.beats_of(ident, before + DESC_BYTES // 16 - 1)
        await ClockCycles(bench.dut.clk_i, 50)
        await self.set_enable(1)
        gate.open()
        await self.finish(specs)


# RING MOVED UNDER A DESCRIPTOR READ
@pyuvm.test()
class test_top_fetch_cons_moved_held_read(FetchTest):
    """DESC_CONS rewritten while ENABLE is clear under a held descriptor read, with ENABLE set
    only after its last beat, restarts fetch at the new index, and the skipped entries never
    run."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        regs = bench.regs
        ring = bench.rings[RING]
        gate = ReadGate(bench.ram, ring.desc_base, DESC_BYTES)
        decoys = [self.decoy(), self.decoy()]
        for spec in decoys:
            bench.post(RING, spec)
        self.forget(ring, len(decoys))
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(ring.desc_base)

        await self.set_enable(0)
        await regs.write("DESC_CONS", len(decoys), ring=RING)
        await self.expect_state("DESC_CONS written with ENABLE and BUSY clear",
                                desc_cons=len(decoys), busy=0)
        gate.open()
        await self.log.beats_of(ident, before + DESC_BYTES // 16)
        await ClockCycles(bench.dut.clk_i, 200)
        await self.expect_state("held descriptor arrived after the index moved",
                                desc_cons=len(decoys), next_seq=0, cpl_prod=0, in_flight=0)

        await self.set_enable(1)
        await self.finish(specs, decoys)


@pyuvm.test()
class test_top_fetch_base_moved_held_read(FetchTest):
    """DESC_BASE rewritten while ENABLE is clear under a held descriptor read, with ENABLE set
    only after its last beat, fetches from the new base, and the old ring never runs."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        regs = bench.regs
        ring = bench.rings[RING]
        old_base = ring.desc_base
        gate = ReadGate(bench.ram, old_base, DESC_BYTES)
        decoys = [self.decoy(), self.decoy()]
        for spec in decoys:
            bench.post(RING, spec)
        self.forget(ring, len(decoys))
        new_base = bench.allocate(DESC_BYTES * ring.size, 64)
        bench.ram.write(new_base, bytes(DESC_BYTES * ring.size))
        ring.desc_base = new_base
        ring.prod = 0
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(old_base)

        await self.set_enable(0)
        await regs.write("DESC_BASE_LO", new_base, ring=RING)
        seen = await regs.read("DESC_BASE_LO", ring=RING)
        if seen != new_base:
            self.failures.append(("DESC_BASE_LO written with ENABLE clear", hex(new_base),
                                  hex(seen)))
        gate.open()
        await self.log.beats_of(ident, before + DESC_BYTES // 16)
        await ClockCycles(bench.dut.clk_i, 200)
        await self.expect_state("held descriptor arrived after the base moved", desc_cons=0,
                                next_seq=0, cpl_prod=0, in_flight=0)

        await self.set_enable(1)
        await self.finish(specs, decoys)
