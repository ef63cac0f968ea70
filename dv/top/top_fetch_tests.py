import itertools
import zlib

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge

from gsk_tb.monitor import AxilMonitor, CycleMonitor, handshake
from gsk_tb.top_env import (DESC_BYTES, NORMAL, URGENT, check_job, occasion_llrs, pause_pattern,
                            ring_mask)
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


class ReadLog(CycleMonitor):
    """Read bursts seen on m_axi as (cycle, id, address), and the R beats of each id."""

    def __init__(self, bench):
        self.bursts = []
        self.waiting = None  # address of a read held by arready in the latest cycle
        self.beats = {}  # id -> [(cycle, last)]
        super().__init__(bench)

    def sample(self, cycle):
        dut = self.dut
        self.waiting = None
        if handshake(dut, "m_axi_ar"):
            self.bursts.append((cycle, int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value)))
        elif int(dut.m_axi_arvalid.value):
            self.waiting = int(dut.m_axi_araddr.value)
        if handshake(dut, "m_axi_r"):
            self.beats.setdefault(int(dut.m_axi_rid.value), []).append(
                (cycle, int(dut.m_axi_rlast.value)))

    async def burst_at(self, address, since=0):
        """Waits for a read burst from the since-th on that starts at address; returns its id
        and beat count so far."""
        for _ in range(WAIT_LIMIT):
            for _, ident, start in self.bursts[since:]:
                if start == address:
                    return ident, len(self.beats.get(ident, []))
            await ClockCycles(self.bench.dut.clk_i, 1)
        raise TimeoutError(f"no read burst at {address:#x} within {WAIT_LIMIT} cycles")

    def address_waiting_now(self, address):
        return self.waiting == address

    async def address_waiting(self, address):
        for _ in range(WAIT_LIMIT):
            if self.waiting == address:
                return
            await ClockCycles(self.bench.dut.clk_i, 1)
        raise TimeoutError(f"no read at {address:#x} waiting on arready within {WAIT_LIMIT} "
                           "cycles")

    async def beats_of(self, ident, count):
        for _ in range(WAIT_LIMIT):
            if len(self.beats.get(ident, [])) >= count:
                return
            await ClockCycles(self.bench.dut.clk_i, 1)
        raise TimeoutError(f"read id {ident} did not deliver {count} beats")


class FetchTest(TopTest):
    """Urgent ring with one 8-CCE region whose LLRs are in the buffer before any fetch."""

    async def prepare(self, rings=ring_mask(RING)):
        setup = (await self.regions({0: Region(8)}, rings))[0]
        self.cands = [Candidate(0, 4), Candidate(4, 2), Candidate(6, 2)]
        self.llrs = occasion_llrs(setup.region, [
            (self.cands[0], self.payload(40), RNTI, 8.0, 9),
            (self.cands[2], self.payload(24), RNTI, 8.0, 9)], self.rng)
        self.setup = setup
        self.log = ReadLog(self.bench)
        await self.bench.stream(0, 0, self.llrs)
        return self.bench.rings[RING]

    def job(self, index, closing):
        spec = self.spec(self.setup, 0, [self.cands[index % 3]], sizes=(40, 24),
                         last_of_occasion=closing)
        spec.predict(self.llrs)
        return spec

    def decoy(self):
        """A job that must never run, with its result area left at FILL."""
        return self.spec(self.setup, 0, [self.cands[1]], sizes=(24,), last_of_occasion=True)

    def post_decoys(self, ring, count):
        decoys = [self.decoy() for _ in range(count)]
        for spec in decoys:
            self.bench.post(RING, spec)
        self.forget(ring, count)
        return decoys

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

    async def post_held(self, specs, address=None):
        """Posts the jobs behind a gate on the entry at address (DESC_BASE by default), rings
        the doorbell and waits for the entry's read. Returns the gate, the read's id and the
        beats of that id seen before it."""
        bench = self.bench
        if address is None:
            address = bench.rings[RING].desc_base
        gate = ReadGate(bench.ram, address, DESC_BYTES)
        for spec in specs:
            bench.post(RING, spec)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(address)
        return gate, ident, before

    async def disable_under_read(self, specs, address=None):
        """As post_held, and ENABLE cleared under the held read."""
        held = await self.post_held(specs, address)
        await self.set_enable(0)
        return held

    async def release(self, gate, specs):
        """ENABLE set, the held read let through and the jobs checked."""
        await self.set_enable(1)
        gate.open()
        await self.finish(specs)


# ENABLE CLEARED UNDER A DESCRIPTOR READ
@pyuvm.test()
class test_top_fetch_disable_held_read(FetchTest):
    """A descriptor whose last beat arrives with ENABLE clear is not accepted and runs once
    after ENABLE is set."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        specs = [self.job(0, False), self.job(2, True)]
        gate, ident, before = await self.disable_under_read(specs)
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
        ring = await self.prepare()
        bench = self.bench
        regs = bench.regs
        specs = [self.job(0, False), self.job(1, False), self.job(2, True)]
        gate, _, _ = await self.post_held(specs)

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
        await self.release(gate, specs)


@pyuvm.test()
class test_top_fetch_reenable_before_last_beat(FetchTest):
    """ENABLE cleared before the first beat of a held descriptor read and set again before
    its last beat leaves every job run exactly once in ring order."""

    async def body(self):
        await self.prepare()
        bench = self.bench
        specs = [self.job(0, False), self.job(2, True)]
        gate, ident, before = await self.disable_under_read(specs)
        gate.open(DESC_BYTES // 16 - 1)
        await self.log.beats_of(ident, before + DESC_BYTES // 16 - 1)
        await ClockCycles(bench.dut.clk_i, 50)
        await self.release(gate, specs)


# RING MOVED UNDER A DESCRIPTOR READ
@pyuvm.test()
class test_top_fetch_cons_moved_held_read(FetchTest):
    """DESC_CONS rewritten while ENABLE is clear under a held descriptor read, with ENABLE set
    only after its last beat, restarts fetch at the new index, and the skipped entries never
    run."""

    async def body(self):
        ring = await self.prepare()
        bench = self.bench
        regs = bench.regs
        decoys = self.post_decoys(ring, 2)
        specs = [self.job(0, False), self.job(2, True)]
        gate, ident, before = await self.disable_under_read(specs)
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
        ring = await self.prepare()
        bench = self.bench
        regs = bench.regs
        old_base = ring.desc_base
        decoys = self.post_decoys(ring, 2)
        new_base = bench.allocate(DESC_BYTES * ring.size, 64)
        bench.ram.write(new_base, bytes(DESC_BYTES * ring.size))
        ring.desc_base = new_base
        ring.prod = 0
        specs = [self.job(0, False), self.job(2, True)]
        gate, ident, before = await self.disable_under_read(specs, old_base)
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


# DISCARDED READS
FETCH_PENDING = 4  # RING_STATUS bit
BEATS = DESC_BYTES // 16
OPEN = 1 << 30


class AddressHold:
    """Holds m_axi_arready low until released."""

    def __init__(self, bench, test):
        self.channel = bench.ram.read_if.ar_channel
        self.seed = zlib.crc32(type(test).__name__.encode()) + 3
        self.backpressure = test.backpressure

    def hold(self):
        self.channel.set_pause_generator(itertools.repeat(True))

    def release(self):
        self.channel.clear_pause_generator()
        self.channel.pause = False
        if self.backpressure:
            self.channel.set_pause_generator(pause_pattern(self.seed))


class DiscardTest(FetchTest):
    """Eight-entry rings, so four descriptors fit with DESC_CONS 0 and DESC_PROD 4."""

    ring_log2 = 3

    async def log_count(self):
        return await self.bench.regs.read_field("ERRLOG_STATUS", "COUNT")

    async def pending(self, ring):
        return (await self.bench.regs.read("RING_STATUS", ring=ring) >> FETCH_PENDING) & 1

    def reads_of(self, address):
        return sum(1 for _, _, start in self.log.bursts if start == address)

    def check_reads(self, label, address, count):
        seen = self.reads_of(address)
        if seen != count:
            self.failures.append((label, f"{count} reads at {address:#x}", seen))

    def check_untouched(self, areas):
        """No write burst may start inside a decoy's result area."""
        for spec in areas:
            hits = [address for _, address in self.bench.aw_log
                    if spec.result_addr <= address < spec.result_addr + 64]
            if hits:
                self.failures.append((f"decoy tag {spec.tag:#x}", "no write to its result area",
                                      [hex(address) for address in hits]))

    async def moved_under_read(self, hold, move_base):
        """Entries 0 and 1 must not run and 2 and 3 must. ENABLE is cleared, DESC_CONS set to
        2 (and DESC_BASE moved to a second ring) and ENABLE set again, all while the read of
        entry 0 is held at its address or its data."""
        ring = await self.prepare()
        bench = self.bench
        regs = bench.regs
        old_base = ring.desc_base
        gate = ReadGate(bench.ram, old_base, DESC_BYTES)
        address = AddressHold(bench, self)
        decoys = self.post_decoys(ring, 4 if move_base else 2)
        if move_base:
            ring.desc_base = bench.allocate(DESC_BYTES * ring.size, 64)
            bench.ram.write(ring.desc_base, bytes(DESC_BYTES * ring.size))
            ring.prod = 0
            decoys += self.post_decoys(ring, 2)
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        log_before = await self.log_count()

        if hold == "address":
            address.hold()
            gate.open()
        await bench.doorbell(RING)
        if hold == "address":
            await self.log.address_waiting(old_base)
        else:
            await self.log.burst_at(old_base)

        await self.set_enable(0)
        await self.expect_state("ENABLE cleared under the read of entry 0", busy=0)
        if move_base:
            await regs.write("DESC_BASE_LO", ring.desc_base, ring=RING)
        await regs.write("DESC_CONS", 2, ring=RING)
        await self.set_enable(1)
        if hold == "address":
            if self.reads_of(old_base) or not self.log.address_waiting_now(old_base):
                self.failures.append(("arready held across the ENABLE and DESC_CONS writes",
                                      "entry 0 read waiting on m_axi", self.log.bursts))
            address.release()
        else:
            gate.open()

        await self.finish(specs, decoys)
        self.check_untouched(decoys)
        reads = {old_base: 1, old_base + DESC_BYTES: 0}
        if move_base:
            reads.update({old_base + DESC_BYTES * 2: 0, old_base + DESC_BYTES * 3: 0,
                          ring.desc_base: 0, ring.desc_base + DESC_BYTES: 0})
        reads.update({ring.desc_base + DESC_BYTES * 2: 1, ring.desc_base + DESC_BYTES * 3: 1})
        for entry_address, count in reads.items():
            self.check_reads("entry read after the move", entry_address, count)
        log_after = await self.log_count()
        if log_after != log_before:
            self.failures.append(("discarded read of entry 0", f"error log count {log_before}",
                                  log_after))


class MovedUnderReadTest(DiscardTest):
    hold = "data"  # where the read of entry 0 is held (its address or its data)
    move_base = False

    async def body(self):
        await self.moved_under_read(self.hold, self.move_base)


@pyuvm.test()
class test_top_fetch_cons_moved_reenabled(MovedUnderReadTest):
    """DESC_CONS moved from 0 to 2 and ENABLE set again before the held data of entry 0
    arrives runs entries 2 and 3 only, with SEQ 0 and 1."""


@pyuvm.test()
class test_top_fetch_base_moved_reenabled(MovedUnderReadTest):
    """As above with DESC_BASE also moved to a second ring, whose entries 2 and 3 run."""

    move_base = True


@pyuvm.test()
class test_top_fetch_cons_moved_address_held(MovedUnderReadTest):
    """DESC_CONS moved and ENABLE set again while arready holds back the address of the read
    of entry 0 runs entries 2 and 3 only."""

    hold = "address"


@pyuvm.test()
class test_top_fetch_base_moved_address_held(MovedUnderReadTest):
    """As above with DESC_BASE also moved to a second ring."""

    hold = "address"
    move_base = True


@pyuvm.test()
class test_top_fetch_reenable_reads_twice(DiscardTest):
    """ENABLE cleared and set again under the held read of entry 0, DESC_CONS unchanged: entry
    0 is read twice and accepted once, with SEQ 0."""

    async def body(self):
        ring = await self.prepare()
        bench = self.bench
        specs = [self.job(0, False), self.job(2, True)]
        gate, _, _ = await self.disable_under_read(specs)
        await ClockCycles(bench.dut.clk_i, 20)
        await self.release(gate, specs)
        self.check_reads("entry 0 after ENABLE cleared and set", ring.desc_base, 2)
        self.check_reads("entry 1", ring.desc_base + DESC_BYTES, 1)


class LastBeatTest(DiscardTest):
    """ENABLE = 0 is written so that its AXI-Lite write has address and data a given number of
    cycles after the last beat of a descriptor read (before it if negative)."""

    backpressure = False  # the beat and write timing must be exact

    async def calibrate(self, gate, ident, before, writes):
        """Cycles from a rising edge to the handshake of one released beat, and to the
        handshake of an AXI-Lite write started there."""
        clock = self.bench.dut.clk_i
        beat = []
        for count in range(1, BEATS):
            await RisingEdge(clock)
            start = self.bench.cycle
            gate.open(1)
            await self.log.beats_of(ident, before + count)
            beat.append(self.log.beats[ident][before + count - 1][0] - start)
        await RisingEdge(clock)
        start = self.bench.cycle
        await self.bench.doorbell(RING)
        return beat, writes.last_write() - start

    def check_placement(self, ident, beat, offset, writes, entry, write):
        """The beat of the read id must carry rlast, and the latest register write must land
        offset cycles after it."""
        last = self.log.beats[ident][beat]
        if not last[1]:
            self.failures.append((f"fourth beat of {entry}", "rlast", last))
        if writes.last_write() != last[0] + offset:
            self.failures.append((f"{write} write against the last beat",
                                  f"{offset} cycles after it",
                                  f"write in cycle {writes.last_write()}, last beat {last[0]}"))

    async def disable_against_last_beat(self, entry, offset, writes):
        """Doorbell for the posted entry, then ENABLE = 0 with its handshake offset cycles
        after the last beat of the entry's read."""
        bench = self.bench
        clock = bench.dut.clk_i
        ring = bench.rings[RING]
        address = ring.desc_base + DESC_BYTES * (entry % ring.size)
        gate = ReadGate(bench.ram, address, DESC_BYTES)
        since = len(self.log.bursts)
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(address, since)

        beat, write = await self.calibrate(gate, ident, before, writes)
        if len(set(beat)) != 1:
            raise RuntimeError(f"beat latency not constant: {beat}")
        shift = offset + beat[0] - write  # write start minus last beat release
        await RisingEdge(clock)
        if shift >= 0:
            gate.open()
            if shift:
                await ClockCycles(clock, shift)
            clear = cocotb.start_soon(self.set_enable(0))
        else:
            clear = cocotb.start_soon(self.set_enable(0))
            await ClockCycles(clock, -shift)
            gate.open()
        await self.log.beats_of(ident, before + BEATS)
        await clear
        await ClockCycles(clock, 20)

        self.check_placement(ident, before + BEATS - 1, offset, writes, f"entry {entry}",
                             "ENABLE = 0")
        return address, since


@pyuvm.test()
class test_top_fetch_disable_on_last_beat(LastBeatTest):
    """ENABLE = 0 written from 6 cycles before to 6 cycles after the last beat of a descriptor,
    one entry per offset. Earlier than 3 cycles before it the descriptor is discarded and read
    again, later than 3 cycles after it accepted at once, and in between either, with the job
    run exactly once."""

    offsets = range(-6, 7)
    window = 3  # cycles either side in which the outcome is free

    async def body(self):
        await self.prepare()
        bench = self.bench
        writes = AxilMonitor(bench)
        specs = []
        outcomes = {}

        for entry, offset in enumerate(self.offsets):
            spec = self.job(0, False)
            bench.post(RING, spec)
            specs.append(spec)
            address, since = await self.disable_against_last_beat(entry, offset, writes)
            await ClockCycles(bench.dut.clk_i, 200)

            # Outcome with ENABLE clear
            state = await self.ring_state()
            label = f"ENABLE = 0 {offset:+d} cycles from the last beat of entry {entry}"
            if (state["desc_cons"], state["next_seq"]) == (entry + 1, entry + 1):
                outcome = "accepted"
            elif (state["desc_cons"], state["next_seq"], state["cpl_prod"], state["in_flight"],
                  state["busy"]) == (entry, entry, entry, 0, 0):
                outcome = "discarded"
            else:
                outcome = "inconsistent"
                self.failures.append((label, "DESC_CONS and NEXT_SEQ both at "
                                      f"{entry} (discarded) or {entry + 1} (accepted), CPL_PROD "
                                      f"{entry}", state))
            outcomes[offset] = outcome
            self.logger.info(f"offset {offset:+d}: descriptor {outcome}")
            if offset < -self.window and outcome != "discarded":
                self.failures.append((label, "discarded", outcome))
            if offset > self.window and outcome != "accepted":
                self.failures.append((label, "accepted", outcome))

            # Job runs once
            await self.set_enable(1)
            record = (await bench.collect(RING, 1, LIMIT))[0]
            check_job(bench, spec, record, self.failures)
            await ClockCycles(bench.dut.clk_i, 100)
            reads = sum(1 for _, _, start in self.log.bursts[since:] if start == address)
            want = 2 if outcome == "discarded" else 1
            if reads != want:
                self.failures.append((label, f"{want} reads of the entry after ENABLE is set",
                                      reads))
            await self.expect_state(f"{label}, after its record", desc_cons=entry + 1,
                                    next_seq=entry + 1, cpl_prod=entry + 1, in_flight=0)

        self.logger.info(f"outcome per offset: {outcomes}")
        closing = self.job(2, True)
        bench.post(RING, closing)
        specs.append(closing)
        await bench.doorbell(RING)
        check_job(bench, closing, (await bench.collect(RING, 1, LIMIT))[0], self.failures)
        await ClockCycles(bench.dut.clk_i, QUIET)
        await self.expect_state("after the last record", desc_cons=len(specs),
                                next_seq=len(specs), cpl_prod=len(specs), in_flight=0)


@pyuvm.test()
class test_top_fetch_discarded_read_error(DiscardTest):
    """SLVERR on every beat of a discarded read writes no record and logs nothing."""

    async def body(self):
        ring = await self.prepare()
        bench = self.bench
        bench.ram.fail_reads(ring.desc_base, DESC_BYTES, times=BEATS)
        gate = ReadGate(bench.ram, ring.desc_base, DESC_BYTES)
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(RING, spec)
        log_before = await self.log_count()
        await bench.doorbell(RING)
        ident, before = await self.log.burst_at(ring.desc_base)

        await self.set_enable(0)
        gate.open()
        await self.log.beats_of(ident, before + BEATS)
        await ClockCycles(bench.dut.clk_i, 200)
        await self.expect_state("SLVERR on the discarded read", desc_cons=0, next_seq=0,
                                cpl_prod=0, in_flight=0, busy=0)
        fatal = await bench.regs.read_field("RING_STATUS", "FATAL", ring=RING)
        log_after = await self.log_count()
        if (log_after, fatal) != (log_before, 0):
            self.failures.append(("SLVERR on the discarded read",
                                  f"error log count {log_before}, FATAL 0",
                                  f"count {log_after}, FATAL {fatal}"))

        await self.set_enable(1)
        await self.finish(specs)
        log_after = await self.log_count()
        if log_after != log_before:
            self.failures.append(("jobs after the discarded read", f"error log count {log_before}",
                                  log_after))


@pyuvm.test()
class test_top_fetch_pending(DiscardTest):
    """FETCH_PENDING follows the held read of its own ring, and the other ring is not read
    until the discarded read has its last beat."""

    async def body(self):
        await self.prepare(ring_mask(URGENT, NORMAL))
        bench = self.bench
        urgent = bench.rings[URGENT]
        normal = bench.rings[NORMAL]
        gate = ReadGate(bench.ram, urgent.desc_base, DESC_BYTES)
        specs = [self.job(0, False), self.job(2, True)]
        for spec in specs:
            bench.post(URGENT, spec)
        other = self.job(1, True)
        bench.post(NORMAL, other)
        seen = [(await self.pending(URGENT), await self.pending(NORMAL))]
        await bench.doorbell(URGENT)
        ident, before = await self.log.burst_at(urgent.desc_base)
        seen.append((await self.pending(URGENT), await self.pending(NORMAL)))

        await self.set_enable(0)
        await bench.doorbell(NORMAL)
        await ClockCycles(bench.dut.clk_i, 500)
        seen.append((await self.pending(URGENT), await self.pending(NORMAL)))
        if self.reads_of(normal.desc_base):
            self.failures.append(("normal doorbell under a discarded urgent read",
                                  "no normal-ring read before its last beat", self.log.bursts))

        gate.open(BEATS - 1)
        await self.log.beats_of(ident, before + BEATS - 1)
        await ClockCycles(bench.dut.clk_i, 50)
        seen.append((await self.pending(URGENT), await self.pending(NORMAL)))
        gate.open()
        await self.log.beats_of(ident, before + BEATS)
        await ClockCycles(bench.dut.clk_i, 2)
        seen.append((await self.pending(URGENT), None))
        want = [(0, 0), (1, 0), (1, 0), (1, 0), (0, None)]
        if seen != want:
            self.failures.append(("FETCH_PENDING (urgent, normal): idle, held, ENABLE clear, "
                                  "three beats, after the last beat", want, seen))

        record = (await bench.collect(NORMAL, 1, LIMIT))[0]
        check_job(bench, other, record, self.failures)
        await self.set_enable(1)
        await self.finish(specs)


# ABORT AGAINST THE LAST BEAT
ABORT_WAIT = 20_000  # cycles for an abort to end
STOPPED = 200  # cycles a doorbell waits on the stopped ring
HELD = 300  # cycles the last beat is held under an abort


class AbortLastBeatTest(LastBeatTest):
    """RING_CTRL is written with ABORT = 1 and ENABLE = 1 against the last beat of a descriptor
    read, so that the abort alone can discard the descriptor.

    Region 0 is carried by both rings. An abort then closes only its own ring's part of
    occasion 0, which stays current for the ring's later jobs. Each ring is swept after its
    own reset, because an abort of the second ring would otherwise release the occasion.
    """

    offsets = range(-6, 7)
    window = 3  # cycles either side in which the outcome is free
    control = dict(ENABLE=1, ABORT=1)

    def entry_address(self, ring_index, index):
        ring = self.bench.rings[ring_index]
        return ring.desc_base + DESC_BYTES * (index % ring.size)

    def ring_reads(self, since):
        """Descriptor-ring reads of either ring from the since-th burst on, as (ring, entry)."""
        found = []
        for _, _, start in self.log.bursts[since:]:
            for index, ring in self.bench.rings.items():
                if ring.desc_base <= start < ring.desc_base + DESC_BYTES * ring.size:
                    found.append((index, (start - ring.desc_base) // DESC_BYTES))
        return found

    async def irq(self, ring_index):
        await FallingEdge(self.bench.dut.clk_i)
        return int(self.bench.dut.irq_o.value) >> ring_index & 1

    async def state(self, ring_index):
        return await self.bench.ring_state(ring_index)

    async def wait_abort_end(self, ring_index, label):
        regs = self.bench.regs
        mask = (self.bench.map.value("RING_CTRL_ENABLE_MASK")
                | self.bench.map.value("RING_CTRL_ABORT_MASK"))
        for _ in range(ABORT_WAIT // 10):
            if not await regs.read("RING_CTRL", ring=ring_index) & mask:
                return
            await ClockCycles(self.bench.dut.clk_i, 10)
        self.failures.append((label, "ENABLE and ABORT clear when the abort ends",
                              f"still set after {ABORT_WAIT} cycles"))

    def outcome(self, label, state, index, seq, log):
        """accepted, discarded or inconsistent, from the stopped ring's registers and irq_o."""
        common = dict(control=0, busy=0, aborted=1, fatal=0, fetch_pending=0, in_flight=0,
                      log=log)
        accepted = dict(common, desc_cons=(index + 1) % 4096, next_seq=(seq + 1) & 0xFFFF,
                        cpl_prod=(index + 1) % 4096, irq=1)
        discarded = dict(common, desc_cons=index, next_seq=seq, cpl_prod=index, irq=0)
        if state == accepted:
            return "accepted"
        if state == discarded:
            return "discarded"
        self.failures.append((label, f"accepted {accepted} or discarded {discarded}", state))
        return "inconsistent"

    def check_aborted(self, spec, record, label):
        want = dict(seq=spec.seq, tag=spec.tag, status=self.bench.map.code("JOB_ABORTED"),
                    opcode=spec.opcode, info=0)
        seen = {key: record[key] for key in want}
        if seen != want:
            self.failures.append((f"{label}, job record", want, seen))
        if any(record["rest"]):
            self.failures.append((f"{label}, job record", "words 4 to 15 zero", record["rest"]))

    async def abort_against_last_beat(self, ring_index, address, offset, writes):
        """Doorbell for the entry at address, then the abort write with its handshake offset
        cycles after the last beat of the entry's read. Returns the burst count before the
        read."""
        bench = self.bench
        clock = bench.dut.clk_i
        gate = ReadGate(bench.ram, address, DESC_BYTES)
        since = len(self.log.bursts)
        await bench.doorbell(ring_index)
        ident, before = await self.log.burst_at(address, since)

        # Beat and write latency
        beat = []
        for count in range(1, BEATS):
            await RisingEdge(clock)
            start = bench.cycle
            gate.open(1)
            await self.log.beats_of(ident, before + count)
            beat.append(self.log.beats[ident][before + count - 1][0] - start)
        await RisingEdge(clock)
        start = bench.cycle
        await bench.doorbell(ring_index)
        write = writes.last_write() - start
        if len(set(beat)) != 1:
            raise RuntimeError(f"beat latency not constant: {beat}")

        # Abort placed against the last beat
        shift = offset + beat[0] - write
        await RisingEdge(clock)
        if shift >= 0:
            gate.open()
            if shift:
                await ClockCycles(clock, shift)
            abort = cocotb.start_soon(bench.regs.write_fields("RING_CTRL", ring=ring_index,
                                                              **self.control))
        else:
            abort = cocotb.start_soon(bench.regs.write_fields("RING_CTRL", ring=ring_index,
                                                              **self.control))
            await ClockCycles(clock, -shift)
            gate.open()
        await self.log.beats_of(ident, before + BEATS)
        await abort
        self.check_placement(ident, before + BEATS - 1, offset, writes, f"{address:#x}",
                             "abort")
        return since

    async def restart(self, ring_index, label, expect_stopped):
        """Posts a probe on the stopped ring, checks that nothing is fetched, sets ENABLE and
        returns the probe."""
        bench = self.bench
        probe = self.job(2, False)
        bench.post(ring_index, probe)
        since = len(self.log.bursts)
        await bench.doorbell(ring_index)
        await ClockCycles(bench.dut.clk_i, STOPPED)
        seen = dict(reads=self.ring_reads(since),
                    desc_cons=await bench.regs.read("DESC_CONS", ring=ring_index))
        want = dict(reads=[], desc_cons=expect_stopped)
        if seen != want:
            self.failures.append((f"{label}, doorbell on the stopped ring", want, seen))
        await bench.regs.write_fields("RING_CTRL", ring=ring_index, ENABLE=1)
        aborted = await bench.regs.read_field("RING_STATUS", "ABORTED", ring=ring_index)
        if aborted:
            self.failures.append((f"{label}, ENABLE set", "ABORTED 0", aborted))
        return probe

    async def post_next(self, ring_index):
        """Posts one job at the ring's next index; returns the ring, that index, the job and
        the error log count before it."""
        ring = self.bench.rings[ring_index]
        index = ring.prod
        spec = self.job(0, False)
        self.bench.post(ring_index, spec)
        return ring, index, spec, await self.log_count()

    async def abort_round(self, ring_index, offset, writes):
        """One job aborted against its last beat, judged, and followed by a probe job."""
        bench = self.bench
        ring, index, spec, log = await self.post_next(ring_index)
        entry = index % ring.size
        address = self.entry_address(ring_index, index)
        label = f"ring {ring_index} ABORT {offset:+d} cycles from the last beat of entry {entry}"

        since = await self.abort_against_last_beat(ring_index, address, offset, writes)
        await self.wait_abort_end(ring_index, label)
        await ClockCycles(bench.dut.clk_i, 20)
        outcome = self.outcome(label, await self.state(ring_index), index, spec.seq, log)
        if offset < -self.window and outcome != "discarded":
            self.failures.append((label, "discarded", outcome))
        if offset > self.window and outcome != "accepted":
            self.failures.append((label, "accepted", outcome))

        # Record of an accepted job
        if outcome == "accepted":
            record = (await bench.collect(ring_index, 1, LIMIT))[0]
            self.check_aborted(spec, record, label)
            await ClockCycles(bench.dut.clk_i, 4)
            if await self.irq(ring_index):
                self.failures.append((f"{label}, CPL_CONS written", "irq_o low", 1))

        # Re-enable and probe
        stopped = (index + int(outcome == "accepted")) % 4096
        probe = await self.restart(ring_index, label, stopped)
        specs = [probe] if outcome == "accepted" else [spec, probe]
        for job, record in zip(specs, await bench.collect(ring_index, len(specs), LIMIT)):
            check_job(bench, job, record, self.failures)
        await ClockCycles(bench.dut.clk_i, 100)
        want = [(ring_index, entry)] * (1 if outcome == "accepted" else 2)
        want.append((ring_index, (entry + 1) % ring.size))
        seen = self.ring_reads(since)
        if seen != want:
            self.failures.append((f"{label}, descriptor reads from its doorbell on", want, seen))
        end = await self.state(ring_index)
        seen = {key: end[key] for key in ("desc_cons", "next_seq", "cpl_prod", "in_flight",
                                          "busy", "fetch_pending", "irq", "log")}
        want = dict(desc_cons=(index + 2) % 4096, next_seq=(spec.seq + 2) & 0xFFFF,
                    cpl_prod=(index + 2) % 4096, in_flight=0, busy=0, fetch_pending=0, irq=0,
                    log=log)
        if seen != want:
            self.failures.append((f"{label}, after the probe record", want, seen))
        return outcome

    async def held_round(self, ring_index):
        """The abort ends while the last beat of a descriptor is held. The read stays pending
        and holds the reader, so the other ring's doorbell is fetched only after that beat."""
        bench = self.bench
        clock = bench.dut.clk_i
        other = NORMAL if ring_index == URGENT else URGENT
        ring, index, spec, log = await self.post_next(ring_index)
        entry = index % ring.size
        address = self.entry_address(ring_index, index)
        label = f"ring {ring_index} ABORT with the last beat of entry {entry} held"

        gate = ReadGate(bench.ram, address, DESC_BYTES)
        since = len(self.log.bursts)
        await bench.doorbell(ring_index)
        ident, before = await self.log.burst_at(address, since)
        gate.open(BEATS - 1)
        await self.log.beats_of(ident, before + BEATS - 1)
        await bench.regs.write_fields("RING_CTRL", ring=ring_index, **self.control)
        neighbour = self.job(1, False)
        bench.post(other, neighbour)
        await bench.doorbell(other)
        await ClockCycles(clock, HELD)
        # The abort may end before the held beat or wait for it
        both = (bench.map.value("RING_CTRL_ENABLE_MASK")
                | bench.map.value("RING_CTRL_ABORT_MASK"))
        held = await self.state(ring_index)
        running = held["control"] == both
        self.figures[f"ring {ring_index} abort still running with the beat held"] = running
        seen = dict(held, reads=self.ring_reads(since))
        want = dict(desc_cons=index, next_seq=spec.seq, cpl_prod=index,
                    control=both if running else 0, busy=int(running), aborted=int(not running),
                    fatal=0, fetch_pending=1, in_flight=0, irq=0, log=log,
                    reads=[(ring_index, entry)])
        if seen != want:
            self.failures.append((f"{label}, while held", want, seen))

        gate.open()
        await self.log.beats_of(ident, before + BEATS)
        last = self.log.beats[ident][before + BEATS - 1][0]
        await self.wait_abort_end(ring_index, label)
        await ClockCycles(clock, 20)
        if self.outcome(label, await self.state(ring_index), index, spec.seq, log) != "discarded":
            self.failures.append((label, "discarded", "not discarded"))
        neighbour_reads = [cycle for cycle, _, start in self.log.bursts[since:]
                           if start == self.entry_address(other, bench.rings[other].prod - 1)]
        if not neighbour_reads or neighbour_reads[0] <= last:
            self.failures.append((f"{label}, ring {other} doorbell while held",
                                  f"its descriptor read after the last beat in cycle {last}",
                                  neighbour_reads))
        check_job(bench, neighbour, (await bench.collect(other, 1, LIMIT))[0], self.failures)

        probe = await self.restart(ring_index, label, index)
        for job, record in zip([spec, probe], await bench.collect(ring_index, 2, LIMIT)):
            check_job(bench, job, record, self.failures)
        await ClockCycles(clock, 100)
        want = [(ring_index, entry), (other, (bench.rings[other].prod - 1) % ring.size),
                (ring_index, entry), (ring_index, (entry + 1) % ring.size)]
        seen = self.ring_reads(since)
        if seen != want:
            self.failures.append((f"{label}, descriptor reads from its doorbell on", want, seen))


@pyuvm.test()
class test_top_fetch_abort_on_last_beat(AbortLastBeatTest):
    """RING_CTRL.ABORT = 1 written from 6 cycles before to 6 cycles after the last beat of a
    descriptor, one job per offset, on each ring. Earlier than 3 cycles before it the
    descriptor is discarded and read again after ENABLE is set, later than 3 cycles after it
    accepted and given one JOB_ABORTED record, and in between either, with registers, irq_o
    and descriptor reads agreeing with the outcome."""

    async def body(self):
        bench = self.bench
        writes = AxilMonitor(bench)
        outcomes = {}
        for ring_index in (URGENT, NORMAL):
            if ring_index != URGENT:
                await bench.bring_up(log2=self.ring_log2)
            await self.prepare(ring_mask(URGENT, NORMAL))
            await self.held_round(ring_index)
            for offset in self.offsets:
                outcome = await self.abort_round(ring_index, offset, writes)
                outcomes[f"ring {ring_index} {offset:+d}"] = outcome
                self.logger.info(f"ring {ring_index} offset {offset:+d}: descriptor {outcome}")
        self.figures["outcomes"] = outcomes
