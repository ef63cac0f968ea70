import contextlib
from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from gsk_tb.top_env import NORMAL, URGENT, check_job
from top_encode_tests import CodewordMonitor, EncodeTest, with_garbage
from top_fetch_tests import ReadGate
from top_tests import RNTI, TopTest

from gsk_model import encoder

RING = NORMAL
PAGE = 4096
BEAT_BYTES = 16
ABORT_WAIT = 20_000
STOPPED_CYCLES = 200  # doorbell on the stopped ring before ENABLE
HOLD_AFTER_ABORT = 64  # tready stays low this long after the abort write
LATENCY_SLACK = 8  # cycles allowed for the abort to reach the encoder


# PORT LOG
class PortLog:
    """Cycle-stamped handshakes of the register, AXI4 read and codeword ports."""

    def __init__(self, dut, regmap):
        self.dut = dut
        self.map = regmap
        self.cycle = 0
        self.writes = []  # (cycle of the later handshake, address, data)
        self.reads = []  # (cycle, address, beats, id)
        self.data = []  # (cycle, id, last)
        self.valid = []  # (cycle, tag, abort flag, tlast, tready)
        self.accepted = {}  # tag -> beats accepted
        self._addresses = []
        self._payloads = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_ni.value):
                continue
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self._addresses.append((self.cycle, int(dut.s_axil_awaddr.value)))
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                self._payloads.append((self.cycle, int(dut.s_axil_wdata.value)))
            while self._addresses and self._payloads:
                cycle, data = self._payloads.pop(0)
                taken, address = self._addresses.pop(0)
                self.writes.append((max(cycle, taken), address, data))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads.append((self.cycle, int(dut.m_axi_araddr.value),
                                   int(dut.m_axi_arlen.value) + 1, int(dut.m_axi_arid.value)))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.data.append((self.cycle, int(dut.m_axi_rid.value),
                                  int(dut.m_axi_rlast.value)))
            if int(dut.m_axis_cw_tvalid.value):
                user = int(dut.m_axis_cw_tuser.value)
                ready = int(dut.m_axis_cw_tready.value)
                self.valid.append((self.cycle, user & 0xFFFF, user >> 16 & 1,
                                   int(dut.m_axis_cw_tlast.value), ready))
                if ready:
                    self.accepted[user & 0xFFFF] = self.accepted.get(user & 0xFFFF, 0) + 1

    def last_write(self, name, ring=None):
        address = self.map.offset(name, ring=ring)
        return next(c for c, a, _ in reversed(self.writes) if a & 0xFFC == address)

    def read_of(self, low, high, after):
        """First read burst that starts in [low, high) after the cycle."""
        return next((r for r in self.reads if r[0] > after and low <= r[1] < high), None)

    def end_of(self, read):
        """Cycle of the last data beat of a read burst. Bursts of one ID return in order."""
        if read is None:
            return None
        order = sum(1 for r in self.reads if r[3] == read[3] and r[0] < read[0])
        ends = [c for c, i, last in self.data if i == read[3] and last]
        return ends[order] if order < len(ends) else None

    def first_valid(self, tag, after, last=False):
        return next((c for c, t, _, tlast, _ in self.valid
                     if c > after and t == tag and (tlast or not last)), None)

    def waiting_beat(self, tag, cycle):
        """(beat index, tlast) of the job's beat valid and waiting at the cycle, or None."""
        for c, t, flag, tlast, ready in self.valid:
            if c == cycle and t == tag and not flag and not ready:
                before = sum(1 for c2, t2, _, _, r2 in self.valid if c2 < cycle and t2 == tag
                             and r2)
                return before, bool(tlast)
        return None


class ReadyGate:
    """Pause generator of the codeword sink: tready held low on request, or once a job has
    had a set number of beats accepted."""

    def __init__(self, log):
        self.log = log
        self.hold = False
        self.tag = None
        self.after = None

    def __iter__(self):
        return self

    def __next__(self):
        if self.hold:
            return True
        return self.after is not None and self.log.accepted.get(self.tag, 0) >= self.after


def within_page(read):
    _, address, beats, _ = read
    return address % PAGE + BEAT_BYTES * beats <= PAGE and beats <= 16


@dataclass
class Round:
    """One abort: the job, when the abort was written and what the ports showed."""

    job: object
    delay: int
    bell: int = 0
    abort: int = 0
    accepted: bool = None
    status: int = None
    packets: list = field(default_factory=list)
    events: dict = field(default_factory=dict)  # event -> cycle after the doorbell


# BASE
class AbortTest(EncodeTest):
    """Encode jobs on the normal ring aborted at chosen cycles, with no random backpressure so
    that every round repeats the timing of the calibration job."""

    backpressure = False

    async def run_phase(self):
        self.monitor = CodewordMonitor(cocotb.top)
        self.log = PortLog(cocotb.top, self.bench.map)
        self.ready = ReadyGate(self.log)
        self.bench.cw.set_pause_generator(self.ready)
        self.outcomes = {}
        await TopTest.run_phase(self)

    def check_phase(self):
        for read in self.log.reads:
            if not within_page(read):
                self.failures.append(("AXI4 read burst", "inside one 4 KiB page, 16 beats at "
                                      "most", f"{read[2]} beats at {read[1]:#x}"))
        ends = sum(1 for _, _, last in self.log.data if last)
        if ends != len(self.log.reads):
            self.failures.append(("AXI4 reads at the end of the test", "every burst drained",
                                  f"{len(self.log.reads)} bursts, {ends} last beats"))
        self.figures["outcomes"] = dict(sorted(self.outcomes.items()))
        super().check_phase()

    def events(self, job, bell, beats=None):
        """Port events of a job after its doorbell, as cycles after the doorbell."""
        log = self.log
        ring = self.bench.rings[RING]
        slot = ring.desc_base + 64 * (job.seq % ring.size)
        found = {}
        descriptor = log.read_of(slot, slot + 64, bell)
        if descriptor:
            found["descriptor_read"] = descriptor[0]
            found["descriptor_end"] = log.end_of(descriptor)
        beats = beats or (job.a + 127) // 128
        first = log.read_of(job.payload_addr, job.payload_addr + BEAT_BYTES * beats, bell)
        if first:
            found["payload_read"] = first[0]
            ends = [log.end_of(r) for r in log.reads if r[0] >= first[0]
                    and job.payload_addr <= r[1] < job.payload_addr + BEAT_BYTES * beats]
            if None not in ends:
                found["payload_end"] = max(ends)
        found["first_valid"] = log.first_valid(job.tag, bell)
        found["last_valid"] = log.first_valid(job.tag, bell, last=True)
        return {k: v - bell for k, v in found.items() if v is not None}

    async def calibrate(self, job):
        """Runs the job with no abort; returns its events and checks its record and packet."""
        bench = self.bench
        self.post_encode(RING, job)
        await bench.doorbell(RING)
        bell = self.log.last_write("DESC_PROD", ring=RING)
        for record in await self.records(RING, [job]):
            self.check_encode_record(job, record)
        await self.wait_packet(job.tag)
        self.check_good(job)
        events = self.events(job, bell)
        self.figures.setdefault("calibration", []).append(events)
        return events

    def check_good(self, job):
        """One packet equal to the model's stream, and the model equal to py3gpp."""
        label = f"encode A={job.a} E={job.e} mode {job.mode} tag {job.tag:#x}"
        reference = encoder.py3gpp_encode(job.mode, job.payload, job.e, job.rnti,
                                          bool(job.bit_interleave))
        if list(reference) != list(job.bits):
            self.failures.append((label, "model bits equal to py3gpp", "they differ"))
        packets = self.monitor.packets_of(job.tag)
        if len(packets) != 1:
            self.failures.append((label, "one codeword packet", f"{len(packets)} packets"))
            return
        reason = encoder.check_packet(packets[0], reference, job.tag)
        if reason:
            self.failures.append((label, "packet of the py3gpp bits", reason))

    async def wait_stopped(self, label):
        """Waits for the abort to end and checks that the ring stays stopped."""
        bench = self.bench
        for _ in range(ABORT_WAIT // 10):
            control = await bench.regs.read("RING_CTRL", ring=RING)
            if not control & 0x3:
                break
            await ClockCycles(cocotb.top.clk_i, 10)
        status = await bench.regs.read("RING_STATUS", ring=RING)
        seen = dict(control=control & 0x3, busy=status & 1,
                    aborted=bench.map.decode("RING_STATUS", status, "ABORTED"),
                    in_flight=bench.map.decode("RING_STATUS", status, "IN_FLIGHT"))
        want = dict(control=0, busy=0, aborted=1, in_flight=0)
        if seen != want:
            self.failures.append((label, want, seen))

    async def abort_round(self, job, delay, probe, label, before_abort=None):
        """Posts the job, aborts `delay` cycles after its doorbell, checks the stopped ring,
        re-enables it with the probe job posted, and judges both jobs."""
        bench = self.bench
        dut = cocotb.top
        ring = bench.rings[RING]
        index = ring.prod % ring.size
        result = Round(job, delay)
        self.post_encode(RING, job)
        await bench.doorbell(RING)
        result.bell = self.log.last_write("DESC_PROD", ring=RING)
        if before_abort is not None:
            await before_abort(result)
        else:
            await ClockCycles(dut.clk_i, delay)
        await bench.regs.write_fields("RING_CTRL", ring=RING, ABORT=1)
        result.abort = self.log.last_write("RING_CTRL", ring=RING)
        await self.wait_stopped(label)
        consumed = await bench.regs.read("DESC_CONS", ring=RING)
        result.accepted = consumed % ring.size != index
        if consumed % ring.size not in (index, (index + 1) % ring.size):
            self.failures.append((label, f"DESC_CONS {index} or {index + 1}", consumed))

        # Doorbell on the stopped ring
        produced = await bench.regs.read("CPL_PROD", ring=RING)
        self.post_encode(RING, probe)
        await bench.doorbell(RING)
        quiet = self.log.cycle
        await ClockCycles(dut.clk_i, STOPPED_CYCLES)
        slots = [ring.desc_base + 64 * i for i in range(ring.size)]
        fetched = [r for r in self.log.reads if r[0] > quiet and r[1] in slots]
        beats = [v for v in self.log.valid if v[0] > quiet and v[1] == probe.tag]
        seen = dict(fetched=len(fetched), beats=len(beats),
                    desc_cons=await bench.regs.read("DESC_CONS", ring=RING),
                    cpl_prod=await bench.regs.read("CPL_PROD", ring=RING))
        want = dict(fetched=0, beats=0, desc_cons=consumed, cpl_prod=produced)
        if seen != want:
            self.failures.append((f"{label}, doorbell before ENABLE", want, seen))
        enabled = self.log.cycle
        await bench.regs.write_fields("RING_CTRL", ring=RING, ENABLE=1)

        records = await self.records(RING, [job, probe])
        if len(records) == 2:
            result.status = records[0]["status"]
            self.judge(result, records[0], enabled, label)
            self.check_encode_record(probe, records[1])
        await self.wait_packet(probe.tag)
        self.check_good(probe)
        for _ in range(20):
            await RisingEdge(dut.clk_i)
        result.packets = self.monitor.packets_of(job.tag)
        result.events = self.events(job, result.bell)
        return result

    def judge(self, result, record, enabled, label):
        """Record and packet of an aborted round against the interface specification."""
        job = result.job
        code = self.bench.map.code
        packets = self.monitor.packets_of(job.tag)
        closed = sum(len(p) for p in packets)
        sent = sum(1 for v in self.log.valid if v[1] == job.tag and v[4])
        if sent != closed:
            self.failures.append((label, "no beat after the closing beat",
                                  f"{sent} beats, {closed} in closed packets"))
        if record["status"] == code("JOB_ABORTED"):
            job.expect_status = code("JOB_ABORTED")
            job.expect_info = 0
            check_job(self.bench, job, record, self.failures)
            if not result.accepted:
                self.failures.append((label, "JOB_ABORTED only for an accepted job",
                                      "DESC_CONS not advanced"))
            if len(packets) > 1:
                self.failures.append((label, "at most one packet", f"{len(packets)}"))
            elif packets and encoder.check_packet(packets[0], job.bits, job.tag, True):
                self.failures.append((label, "the stream or a prefix closed by the abort beat",
                                      encoder.check_packet(packets[0], job.bits, job.tag, True)))
            kind = "aborted"
            if packets:
                kind += "_full" if packets[0][-1][2] and not packets[0][-1][3] >> 16 else "_cut"
        else:
            job.expect_status = 0
            self.check_encode_record(job, record)
            self.check_packets([job])
            kind = "completed"
            if not result.accepted:
                kind = "discarded"
                early = [v for v in self.log.valid if v[1] == job.tag and v[0] <= enabled]
                if early:
                    self.failures.append((label, "discarded descriptor runs after ENABLE",
                                          f"a beat at cycle {early[0][0]}"))
        result.kind = kind
        self.outcomes[kind] = self.outcomes.get(kind, 0) + 1

    def require(self, result, kinds, label, why):
        if getattr(result, "kind", None) not in kinds:
            self.failures.append((f"{label} ({why})", " or ".join(kinds),
                                  getattr(result, "kind", "no record")))

    def check_timing(self, result, reference, label):
        """Events before the abort must repeat the calibration, or the sweep is not certain."""
        offset = result.abort - result.bell
        for name, cycle in reference.items():
            if cycle < offset and result.events.get(name) != cycle:
                self.failures.append((f"{label}, {name}", f"cycle {cycle} after the doorbell",
                                      result.events.get(name)))

    async def sweep(self, make_job, window, reference, judge_round, label, around=None):
        """Aborts at every cycle of the window, counted from the doorbell's write handshake.

        The delay that lands an abort on a given cycle is learned from the previous round.
        around, when given, is an async context factory run around every round.
        """
        low, high = window
        covered, unreachable = set(), set()
        lag = 4
        for _ in range(2 * (high - low + 1) + 4):
            remaining = [t for t in range(low, high + 1) if t not in covered | unreachable]
            if not remaining:
                break
            target = remaining[0]
            delay = max(0, target - lag)
            job, probe = make_job(), make_job()
            name = f"{label}, abort {target} cycles after the doorbell"
            if around is None:
                result = await self.abort_round(job, delay, probe, name)
            else:
                async with around(name):
                    result = await self.abort_round(job, delay, probe, name)
            offset = result.abort - result.bell
            lag = offset - delay
            covered.add(offset)
            if delay == 0 and offset > target:
                unreachable.update(range(target, offset))
            self.check_timing(result, reference, name)
            judge_round(result, offset, name)
        missed = [t for t in range(low, high + 1) if t not in covered]
        if missed:
            self.failures.append((f"{label} sweep", f"an abort at every cycle {low} to {high}",
                                  f"missed {missed[:10]}"))
        self.figures[f"{label} window"] = window
        self.figures[f"{label} rounds"] = len(covered)


# ABORT AT THE HAND-OVER TO THE ENCODER
@pyuvm.test()
class test_top_abort_encode_handover(AbortTest):
    """Aborts at every cycle from the end of an uplink descriptor's read to the payload read.

    The encoder takes the job between the two, so one round aborts in its hand-over cycle.
    """

    async def body(self):
        reference = await self.calibrate(self.encode_spec(40, 200))
        start = reference["descriptor_end"]
        window = (start - 3, reference["payload_read"] + 3)
        quiet_until = reference["first_valid"] - LATENCY_SLACK

        def judge(result, offset, label):
            if offset <= start - 2:
                self.require(result, ("discarded",), label, "abort before the descriptor ended")
            elif start + 2 <= offset <= quiet_until:
                self.require(result, ("aborted",), label, "accepted, no beat valid yet")

        await self.sweep(lambda: self.encode_spec(40, 200), window, reference, judge,
                         "hand-over")


# HAND-OVER WHILE THE OTHER RING HOLDS THE ENCODER
@pyuvm.test()
class test_top_abort_encode_handover_busy(AbortTest):
    """An urgent-ring job whose payload read is held keeps the encoder busy while a normal-ring
    job waits in its dispatch stage. The normal ring is aborted at every cycle around the
    hand-over of its job, and the urgent job must run on and send its whole packet."""

    HELD = 200

    def urgent_job(self):
        job = self.encode_spec(40, 1200)
        self.bench.ram.slow_reads(job.payload_addr, BEAT_BYTES, self.HELD)
        return job

    @contextlib.asynccontextmanager
    async def busy(self, label):
        urgent = self.urgent_job()
        self.post_encode(URGENT, urgent)
        await self.bench.doorbell(URGENT)
        yield
        for record in await self.records(URGENT, [urgent]):
            self.check_encode_record(urgent, record)
        self.check_good(urgent)

    async def body(self):
        async with self.busy("calibration"):
            reference = await self.calibrate(self.encode_spec(40, 200))
        start = reference["payload_read"]
        window = (start - 12, start + 2)
        quiet_until = reference["first_valid"] - LATENCY_SLACK

        def judge(result, offset, label):
            if offset <= quiet_until:
                self.require(result, ("aborted",), label, "accepted, no beat valid yet")

        await self.sweep(lambda: self.encode_spec(40, 200), window, reference, judge,
                         "busy hand-over", around=self.busy)


# ABORT DURING INPUT INTERLEAVING
@pyuvm.test()
class test_top_abort_encode_interleave(AbortTest):
    """Aborts a loopback job (CRC24C, RNTI scrambling, input interleaving) at every cycle from
    its payload read to its first codeword beat."""

    def loopback(self):
        return self.encode_spec(140, 864, mode=encoder.LOOPBACK, rnti=RNTI)

    async def body(self):
        reference = await self.calibrate(self.loopback())
        window = (reference["payload_read"] - 2, reference["first_valid"] + 2)
        quiet_until = reference["first_valid"] - LATENCY_SLACK

        def judge(result, offset, label):
            if offset <= quiet_until:
                self.require(result, ("aborted",), label, "accepted, no beat valid yet")

        await self.sweep(self.loopback, window, reference, judge, "interleave")


# ABORT WITH THE LAST BEATS IN FLIGHT
@pyuvm.test()
class test_top_abort_encode_last_beats(AbortTest):
    """tready held low with each of the last eight beats of a packet waiting, and an abort
    while it is held; then aborts at every cycle around the end of a packet that flows
    freely."""

    E = 1200
    LEFT = range(1, 10)  # the sink takes one more beat after the gate closes
    WAITS = (0, 1, 2, 3, 5, 8, 13, 30)

    async def body(self):
        dut = cocotb.top
        beats = (self.E + 63) // 64
        reference = await self.calibrate(self.encode_spec(40, self.E))
        left_seen = set()

        # Held tready
        for left in self.LEFT:
            for wait in self.WAITS:
                job, probe = self.encode_spec(40, self.E), self.encode_spec(40, self.E)
                label = f"tready held with {left} beats left, abort {wait} cycles later"

                async def hold(result, job=job, left=left, wait=wait):
                    self.ready.tag = job.tag
                    self.ready.after = beats - left
                    for _ in range(20_000):
                        await RisingEdge(dut.clk_i)
                        if self.log.accepted.get(job.tag, 0) >= beats - left:
                            break
                    await ClockCycles(dut.clk_i, wait)
                    self.ready.hold = True

                task = cocotb.start_soon(self._release_after_abort())
                result = await self.abort_round(job, 0, probe, label, before_abort=hold)
                task.cancel()
                waiting = self.log.waiting_beat(job.tag, result.abort)
                if waiting is None:
                    self.require(result, ("completed", "aborted_full"), label,
                                 "no beat waiting at the abort")
                    continue
                index, last = waiting
                left_seen.add(beats - 1 - index)
                if result.status != self.bench.map.code("JOB_ABORTED"):
                    self.failures.append((label, "JOB_ABORTED, the record was not started",
                                          result.status))
                want = encoder.aborted_packet(job.bits, job.tag, index)
                if result.packets != [want]:
                    self.failures.append((label, f"beats 0 to {index} then "
                                          f"{'nothing' if last else 'the abort beat'}",
                                          f"{[len(p) for p in result.packets]} beats, last "
                                          f"{result.packets[-1][-1] if result.packets else None}"))
        missing = [n for n in range(8) if n not in left_seen]
        if missing:
            self.failures.append(("held tready", "an abort with 0 to 7 beats after the "
                                  "waiting one", f"missing {missing}"))
        self.figures["beats left at the abort"] = sorted(left_seen)

        # Free tready
        end = reference["last_valid"]

        def judge(result, offset, label):
            if offset >= end:
                self.require(result, ("completed", "aborted_full"), label,
                             "last beat valid before the abort")

        await self.sweep(lambda: self.encode_spec(40, self.E), (end - 10, end + 4), reference,
                         judge, "packet end")

    async def _release_after_abort(self):
        """Keeps tready low for HOLD_AFTER_ABORT cycles after the abort write."""
        start = len(self.log.writes)
        offset = self.bench.map.offset("RING_CTRL", ring=RING)
        while not any(a & 0xFFC == offset for _, a, _ in self.log.writes[start:]):
            await RisingEdge(cocotb.top.clk_i)
        await ClockCycles(cocotb.top.clk_i, HOLD_AFTER_ABORT)
        self.ready.hold = False
        self.ready.after = None


# ABORT WITH A PAYLOAD READ SPLIT AT A 4 KIB BOUNDARY
@pyuvm.test()
class test_top_abort_split_read(AbortTest):
    """An uplink payload of three beats laid across a 4 KiB boundary, read as two bursts,
    aborted at every cycle from the first burst's address to the last data beat. The next
    job's payload crosses a boundary too and must stream its own codeword."""

    A = 300
    E = 400
    BEATS = 3
    # Beats before the boundary, and the cycles each data beat of the first or the second
    # burst is held
    VARIANTS = ((1, 0, 0), (2, 0, 0), (1, 24, 0), (2, 0, 24))

    def split_job(self, before, slow_first=0, slow=0):
        bench = self.bench
        boundary = (bench.next_data + 64 + PAGE - 1) // PAGE * PAGE
        address = boundary - BEAT_BYTES * before
        bench.next_data = boundary + PAGE // 2
        job = self.encode_spec(self.A, self.E, payload_addr=address)
        bench.ram.write(address, with_garbage(job.payload, BEAT_BYTES * self.BEATS, self.rng))
        if slow_first:
            bench.ram.slow_reads(address, BEAT_BYTES * before, slow_first)
        if slow:
            bench.ram.slow_reads(boundary, BEAT_BYTES * (self.BEATS - before), slow)
        job.boundary = boundary
        job.before = before
        return job

    def check_bursts(self, job, bell, label):
        log = self.log
        end = job.payload_addr + BEAT_BYTES * self.BEATS
        seen = sorted((r[1], r[2]) for r in log.reads if r[0] > bell
                      and job.payload_addr <= r[1] < end)
        want = [(job.payload_addr, job.before), (job.boundary, self.BEATS - job.before)]
        if seen != want:
            self.failures.append((label, f"bursts {want}", seen))
        ids = {r[3] for r in log.reads if r[0] > bell and job.payload_addr <= r[1] < end}
        self.figures.setdefault("payload bursts", []).append(
            [(r[0] - bell, r[1] - job.boundary, r[2], r[3]) for r in log.reads if r[0] > bell
             and job.payload_addr <= r[1] < end]
            + [(c - bell, i, last) for c, i, last in log.data if c > bell and i in ids])

    async def body(self):
        for before, slow_first, slow in self.VARIANTS:
            label = (f"split {before}+{self.BEATS - before}, data held {slow_first} and "
                     f"{slow} cycles a beat")
            job = self.split_job(before, slow_first, slow)
            reference = await self.calibrate(job)
            self.check_bursts(job, self.log.last_write("DESC_PROD", ring=RING), label)
            window = (reference["descriptor_end"] + 1, reference["payload_end"] + 3)
            quiet_until = reference["first_valid"] - LATENCY_SLACK

            def judge(result, offset, name):
                if reference["descriptor_end"] + 2 <= offset <= quiet_until:
                    self.require(result, ("aborted",), name, "accepted, no beat valid yet")

            await self.sweep(lambda: self.split_job(before, slow_first, slow), window,
                             reference, judge, label)
        self.bench.ram.slow_ranges.clear()


# ABORT UNDER A HELD PAYLOAD READ
@pyuvm.test()
class test_top_abort_payload_held(EncodeTest):
    """An uplink job aborted on each ring while the second and third beats of its payload read
    are held. The job gets one JOB_ABORTED record and no beat, and the ring registers, irq_o
    and the descriptor reads agree with that."""

    A = 300
    E = 400
    HELD = 300  # cycles the payload beats stay held after the abort write

    async def state(self, ring):
        return await self.bench.ring_state(ring)

    def ring_reads(self, after):
        found = []
        for cycle, address, _, _ in self.log.reads:
            for index, ring in self.bench.rings.items():
                if cycle > after and ring.desc_base <= address < ring.desc_base + 64 * ring.size:
                    found.append((index, (address - ring.desc_base) // 64))
        return found

    async def run_phase(self):
        self.log = PortLog(cocotb.top, self.bench.map)
        await super().run_phase()

    async def body(self):
        for ring in (URGENT, NORMAL):
            await self.abort_held(ring)
        ends = sum(1 for _, _, last in self.log.data if last)
        if ends != len(self.log.reads):
            self.failures.append(("AXI4 reads at the end of the test", "every burst drained",
                                  f"{len(self.log.reads)} bursts, {ends} last beats"))

    async def abort_held(self, ring):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        state = bench.rings[ring]
        index = state.prod
        entry = index % state.size
        label = f"ring {ring} abort with payload beats 1 and 2 held"
        job = self.encode_spec(self.A, self.E)
        gate = ReadGate(bench.ram, job.payload_addr + BEAT_BYTES, 2 * BEAT_BYTES)
        self.post_encode(ring, job)
        before = await self.state(ring)
        start = self.log.cycle

        # Abort with the payload read open
        await bench.doorbell(ring)
        for _ in range(ABORT_WAIT):
            read = self.log.read_of(job.payload_addr, job.payload_addr + 3 * BEAT_BYTES, start)
            if read:
                break
            await RisingEdge(dut.clk_i)
        else:
            self.failures.append((label, "a payload read", "none"))
            return
        await ClockCycles(dut.clk_i, 20)
        await bench.regs.write_fields("RING_CTRL", ring=ring, ENABLE=1, ABORT=1)
        await ClockCycles(dut.clk_i, self.HELD)
        held = await self.state(ring)
        arrived = sum(1 for cycle, ident, _ in self.log.data if cycle > read[0]
                      and ident == read[3])
        if arrived != 1:
            self.failures.append((f"{label}, payload beats before the release", 1, arrived))
        self.figures[f"ring {ring} while held"] = dict(control=held["control"],
                                                       cpl_prod=held["cpl_prod"])
        seen = {key: held[key] for key in ("desc_cons", "next_seq", "fetch_pending", "fatal")}
        want = dict(desc_cons=(index + 1) % 4096, next_seq=(job.seq + 1) & 0xFFFF,
                    fetch_pending=0, fatal=0)
        if seen != want:
            self.failures.append((f"{label}, while held", want, seen))

        # Stopped ring
        gate.open()
        for _ in range(ABORT_WAIT // 10):
            if not await bench.regs.read("RING_CTRL", ring=ring) & 0x3:
                break
            await ClockCycles(dut.clk_i, 10)
        await ClockCycles(dut.clk_i, 20)
        seen = await self.state(ring)
        want = dict(desc_cons=(index + 1) % 4096, next_seq=(job.seq + 1) & 0xFFFF,
                    cpl_prod=(index + 1) % 4096, control=0, busy=0, aborted=1, fatal=0,
                    fetch_pending=0, in_flight=0, log=before["log"], irq=1)
        if seen != want:
            self.failures.append((f"{label}, abort ended", want, seen))
        records = await self.records(ring, [job])
        if records:
            job.expect_status = code("JOB_ABORTED")
            job.expect_info = 0
            check_job(bench, job, records[0], self.failures)
        await ClockCycles(dut.clk_i, 4)
        if (int(dut.irq_o.value) >> ring) & 1:
            self.failures.append((f"{label}, CPL_CONS written", "irq_o low", 1))

        # Probe after ENABLE
        probe = self.encode_spec(40, 200)
        self.post_encode(ring, probe)
        quiet = self.log.cycle
        await bench.doorbell(ring)
        await ClockCycles(dut.clk_i, STOPPED_CYCLES)
        if self.ring_reads(quiet):
            self.failures.append((f"{label}, doorbell before ENABLE", "no descriptor read",
                                  self.ring_reads(quiet)))
        await bench.regs.write_fields("RING_CTRL", ring=ring, ENABLE=1)
        for record in await self.records(ring, [probe]):
            self.check_encode_record(probe, record)
        await self.wait_packet(probe.tag)
        self.check_packets([probe])
        await ClockCycles(dut.clk_i, 20)
        beats = [v for v in self.log.valid if v[1] == job.tag]
        if beats:
            self.failures.append((label, "no codeword beat of the aborted job",
                                  f"{len(beats)} cycles with a beat valid"))
        want = [(ring, entry), (ring, (entry + 1) % state.size)]
        if self.ring_reads(start) != want:
            self.failures.append((f"{label}, descriptor reads", want, self.ring_reads(start)))
        seen = await self.state(ring)
        seen = {key: seen[key] for key in ("desc_cons", "cpl_prod", "in_flight", "busy",
                                           "irq", "log")}
        want = dict(desc_cons=(index + 2) % 4096, cpl_prod=(index + 2) % 4096, in_flight=0,
                    busy=0, irq=0, log=before["log"])
        if seen != want:
            self.failures.append((f"{label}, after the probe", want, seen))
