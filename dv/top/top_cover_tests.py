import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from gsk_tb.top_env import NORMAL, URGENT, check_job, occasion_llrs, ring_mask
from top_encode_tests import ENCODE_LIMIT, EncodeTest
from top_tests import LIMIT, RNTI, Candidate, Region, TopTest

from gsk_model import encoder

ABORT_WAIT = 20_000


async def wait_abort_end(bench, ring, failures, label):
    """Polls RING_CTRL until ENABLE and ABORT clear, then requires ABORTED."""
    for _ in range(ABORT_WAIT // 10):
        control = await bench.regs.read("RING_CTRL", ring=ring)
        if not control & 0x3:
            break
        await ClockCycles(cocotb.top.clk_i, 10)
    aborted = await bench.regs.read_field("RING_STATUS", "ABORTED", ring=ring)
    if control & 0x3 or not aborted:
        failures.append((label, "ENABLE 0, ABORT 0, ABORTED 1",
                         f"RING_CTRL {control:#x} ABORTED {aborted}"))


# ABORT DURING A DESCRIPTOR READ
@pyuvm.test()
class test_top_cover_fetch_abort(TopTest):
    """Abort while a descriptor read waits on slow memory; re-enable runs the descriptor.

    The region is on both rings. The abort closes only the urgent ring's part of occasion 0,
    so the occasion stays current for the descriptor run after re-enable (on the urgent ring
    alone the abort would release it, and the job would end STALE_OCCASION).
    """

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(16)}, ring_mask(URGENT, NORMAL)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        spec = self.spec(setup, 0, cands)
        spec.predict(llrs)
        await bench.stream(0, 0, llrs)

        ring = bench.rings[0]
        slot = ring.desc_base + 64 * (ring.prod % ring.size)
        bench.ram.slow_reads(slot, 64, 2000)
        bench.post(0, spec)
        await bench.doorbell(0)
        await ClockCycles(dut.clk_i, 300)
        await bench.regs.write_fields("RING_CTRL", ring=0, ABORT=1)
        await wait_abort_end(bench, 0, self.failures, "abort during a descriptor read")

        # The held read must return before the ring is enabled again, or it would be taken
        await ClockCycles(dut.clk_i, 10_000)
        bench.ram.slow_ranges.clear()

        seen = dict(desc_cons=await bench.regs.read("DESC_CONS", ring=0),
                    cpl_prod=await bench.regs.read("CPL_PROD", ring=0),
                    next_seq=await bench.regs.read("NEXT_SEQ", ring=0),
                    irq=int(dut.irq_o.value) & 1)
        want = dict(desc_cons=0, cpl_prod=0, next_seq=0, irq=0)
        if seen != want:
            self.failures.append(("descriptor discarded by the abort", want, seen))

        await bench.regs.write_fields("RING_CTRL", ring=0, ENABLE=1)
        for record in await bench.collect(0, 1, LIMIT):
            check_job(bench, spec, record, self.failures)


# FATAL STOP CLEARED BY W1C
@pyuvm.test()
class test_top_cover_fatal_clear(TopTest):
    """RING_STATUS.FATAL after a failed job-record write, cleared by a W1C write only."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(16)}, ring_mask(NORMAL)))[0]
        cands = [Candidate(0, 4)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        spec = self.spec(setup, 0, cands)
        spec.predict(llrs)
        ring = bench.rings[1]
        bench.ram.fail_writes(ring.cpl_base + 64 * (ring.cpl_cons % ring.size), 64, times=1)
        bench.post(1, spec)
        await bench.doorbell(1)
        await bench.stream(0, 0, llrs)
        try:
            await bench.wait_irq(1, LIMIT)
        except TimeoutError:
            self.failures.append(("failed job-record write", "irq_o[1] raised", "no interrupt"))
            return
        await ClockCycles(dut.clk_i, 20)

        async def state():
            status = await bench.regs.read("RING_STATUS", ring=1)
            control = await bench.regs.read("RING_CTRL", ring=1)
            await ClockCycles(dut.clk_i, 4)
            return dict(fatal=bench.map.decode("RING_STATUS", status, "FATAL"),
                        enable=control & 1, irq=(int(dut.irq_o.value) >> 1) & 1)

        # Every bit but FATAL written as one leaves the stop in place
        await bench.regs.write("RING_STATUS", 0xFFFFFFFF & ~bench.map.value(
            "RING_STATUS_FATAL_MASK"), ring=1)
        seen = await state()
        if seen != dict(fatal=1, enable=0, irq=1):
            self.failures.append(("RING_STATUS written with FATAL 0", "FATAL 1, ENABLE 0, irq 1",
                                  seen))
        await bench.regs.write_fields("RING_STATUS", ring=1, FATAL=1)
        seen = await state()
        if seen != dict(fatal=0, enable=0, irq=0):
            self.failures.append(("RING_STATUS written with FATAL 1", "FATAL 0, ENABLE 0, irq 0",
                                  seen))


# ENCODE ABORT AT EVERY STEP
@pyuvm.test()
class test_top_cover_encode_abort_sweep(EncodeTest):
    """Ring aborts at a range of delays after an encode doorbell, with tready free or held."""

    DELAYS = tuple(range(0, 64, 2)) + (90, 130, 180, 250, 350)

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        aborted = 0
        outcomes = []
        for index, delay in enumerate(self.DELAYS):
            hold = index % 2 == 1
            spec = self.encode_spec(40, 1200)
            self.post_encode(1, spec)
            self.ready.hold = hold
            await bench.doorbell(1)
            await ClockCycles(dut.clk_i, delay)
            await bench.regs.write_fields("RING_CTRL", ring=1, ABORT=1)
            await ClockCycles(dut.clk_i, 50)
            self.ready.hold = False
            label = f"abort {delay} cycles after the doorbell, tready held {hold}"

            # A descriptor still in its read is discarded and runs once the ring is enabled
            await wait_abort_end(bench, 1, self.failures, label)
            await bench.regs.write_fields("RING_CTRL", ring=1, ENABLE=1)
            records = await self.records(1, [spec])
            if not records:
                continue
            record = records[0]
            outcomes.append((delay, hold, record["status"], len(self.monitor.packets_of(spec.tag))))
            if record["status"] == code("JOB_ABORTED"):
                aborted += 1
                spec.expect_status = code("JOB_ABORTED")
                check_job(bench, spec, record, self.failures)
                packets = self.monitor.packets_of(spec.tag)
                if len(packets) > 1:
                    self.failures.append((label, "at most one packet", f"{len(packets)}"))
                elif packets:
                    reason = encoder.check_packet(packets[0], spec.bits, spec.tag,
                                                  may_abort=True)
                    if reason:
                        self.failures.append((label, "the stream or a prefix closed by the "
                                              "abort beat", reason))
            else:
                self.check_encode_record(spec, record)
                await self.wait_packet(spec.tag, ENCODE_LIMIT)
                self.check_packets([spec])
        self.figures.update(aborted=aborted, outcomes=outcomes)
        if not aborted:
            self.failures.append(("encode abort sweep", "some jobs aborted", "none"))
        fresh = self.encode_spec(40, 200)
        self.post_encode(1, fresh)
        await bench.doorbell(1)
        for record in await self.records(1, [fresh]):
            self.check_encode_record(fresh, record)
        await self.wait_packet(fresh.tag)
        self.check_packets([fresh])
        for _ in range(10):
            await RisingEdge(dut.clk_i)
