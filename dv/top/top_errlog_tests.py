from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event

from gsk_tb.monitor import AxilMonitor, CycleMonitor, handshake
from gsk_tb.top_env import DESC_BYTES, NORMAL, URGENT, check_job
from top_encode_tests import EncodeTest
from top_fetch_tests import ReadLog
from top_tests import Candidate, Region

BEAT = 16
PAGE = 4096
WAIT_LIMIT = 20_000  # cycles for a held beat or a ring state to appear
RECORD_LIMIT = 200_000  # cycles for the job records of one doorbell
LOG_DEPTH = 8

# Error-log sources
HOST = 0
INGEST = 1
ENCODER = 4

# Descriptor rings away from the bench's data area, so INFO has high address bits set
DESC_BASES = {URGENT: 0x00E5_A5C0, NORMAL: 0x00F3_5A40}
FIRST_ENTRY = {URGENT: 13, NORMAL: 6}

# Port cycles between the two error responses beyond which the log must keep their order
ORDER_MARGIN = 4


@dataclass(frozen=True)
class Entry:
    code: int
    source: int
    seq_valid: int
    ring: int = None  # compared only when seq_valid
    seq: int = None
    info: int = 0

    def __repr__(self):
        job = f" ring {self.ring} seq {self.seq}" if self.seq_valid else ""
        return f"({self.code:#04x} source {self.source}{job} info {self.info:#010x})"


class BeatGate:
    """Holds the next beat that the memory model reads or writes in an armed range."""

    def __init__(self, interface, method):
        self.range = None
        self.holding = Event()
        self.released = Event()
        plain = getattr(interface, method)

        async def gated(address, payload):
            if self.range is not None and self.range[0] <= address < self.range[1]:
                self.range = None
                self.holding.set()
                await self.released.wait()
            return await plain(address, payload)

        setattr(interface, method, gated)

    def arm(self, start, length=BEAT):
        self.range = (start, start + length)
        self.holding.clear()
        self.released.clear()

    async def wait_holding(self, clock, label):
        for _ in range(WAIT_LIMIT):
            if self.holding.is_set():
                return
            await ClockCycles(clock, 1)
        raise TimeoutError(f"{label}: no beat held within {WAIT_LIMIT} cycles")

    def open(self):
        self.released.set()


class ErrorResponses(CycleMonitor):
    """Cycles of the R beats and B responses that carry SLVERR or DECERR on m_axi."""

    def __init__(self, bench):
        self.reads = []  # (cycle, id, last)
        self.writes = []  # (cycle, id)
        super().__init__(bench)

    def sample(self, cycle):
        dut = self.dut
        if handshake(dut, "m_axi_r") and int(dut.m_axi_rresp.value):
            self.reads.append((cycle, int(dut.m_axi_rid.value), int(dut.m_axi_rlast.value)))
        if handshake(dut, "m_axi_b") and int(dut.m_axi_bresp.value):
            self.writes.append((cycle, int(dut.m_axi_bid.value)))


# BASE
class ErrlogTest(EncodeTest):
    """Both rings restarted at their own bases and entries, and one region for table jobs."""

    async def run_phase(self):
        self.responses = ErrorResponses(self.bench)
        await super().run_phase()

    async def prepare(self):
        self.setup = (await self.regions({0: Region(16)}))[0]
        self.reads = ReadLog(self.bench)
        for ring in (URGENT, NORMAL):
            await self.restart_ring(ring, DESC_BASES[ring], FIRST_ENTRY[ring])

    async def restart_ring(self, index, desc_base, entry):
        bench = self.bench
        regs = bench.regs
        ring = bench.rings[index]
        await regs.write_fields("RING_CTRL", ring=index, ENABLE=0)
        bench.ram.write(desc_base, bytes(DESC_BYTES * ring.size))
        await regs.write("DESC_BASE_LO", desc_base & 0xFFFFFFFF, ring=index)
        await regs.write("DESC_BASE_HI", desc_base >> 32, ring=index)
        for name in ("DESC_CONS", "DESC_PROD", "CPL_PROD", "CPL_CONS"):
            await regs.write(name, entry, ring=index)
        await regs.write_fields("RING_CTRL", ring=index, ENABLE=1)
        ring.desc_base = desc_base
        ring.prod = entry
        ring.cpl_cons = entry
        seen = dict(desc_cons=await regs.read("DESC_CONS", ring=index),
                    cpl_prod=await regs.read("CPL_PROD", ring=index))
        if seen != dict(desc_cons=entry, cpl_prod=entry):
            raise RuntimeError(f"ring {index} restart at entry {entry}: read back {seen}")

    # JOBS
    def desc_address(self, ring_index):
        """Address of the descriptor that the next post on the ring writes."""
        ring = self.bench.rings[ring_index]
        return ring.desc_base + DESC_BYTES * (ring.prod % ring.size)

    def table_job(self, count, table_addr=None):
        """A decode job that passes validation, with its table at table_addr if given."""
        spec = self.spec(self.setup, 0, [Candidate(i, 1) for i in range(count)],
                         last_of_occasion=False)
        if table_addr is not None:
            spec.table_addr = table_addr
        self.bench.place_decode(spec)
        return spec

    def straddling(self, before):
        """An address with `before` beats below the next 4 KiB boundary of the data area."""
        bench = self.bench
        boundary = (bench.next_data + 64 + PAGE - 1) // PAGE * PAGE
        bench.next_data = boundary + PAGE // 2
        return boundary - BEAT * before

    def post_desc_error(self, ring, beats):
        """An encode descriptor whose read gets SLVERR on the given beats (0 to 3)."""
        address = self.desc_address(ring)
        for beat in beats:
            self.bench.ram.fail_reads(address + BEAT * beat, BEAT, times=1)
        spec = self.encode_spec(100, 400)
        self.post_encode(ring, spec)
        spec.kind = "DESC_READ_ERROR"
        spec.read_addr = address
        spec.bits = None
        return spec

    def post_table_error(self, ring, count, beats, table_addr=None):
        spec = self.table_job(count, table_addr)
        for beat in beats:
            self.bench.ram.fail_reads(spec.table_addr + BEAT * beat, BEAT, times=1)
        self.bench.post(ring, spec)
        spec.kind = "TABLE_READ_ERROR"
        spec.read_addr = spec.table_addr
        return spec

    def post_payload_error(self, ring, a, beats, payload_addr=None):
        fields = {} if payload_addr is None else dict(payload_addr=payload_addr)
        spec = self.encode_spec(a, 400, **fields)
        if payload_addr is not None:
            size = BEAT * ((a + 127) // 128)
            self.bench.ram.write(payload_addr, bytes(self.rng.integers(0, 256, size).tolist()))
        for beat in beats:
            self.bench.ram.fail_reads(spec.payload_addr + BEAT * beat, BEAT, times=1)
        self.post_encode(ring, spec)
        spec.kind = "PAYLOAD_READ_ERROR"
        spec.read_addr = spec.payload_addr
        spec.bits = None
        return spec

    def expected_entry(self, spec):
        source = ENCODER if spec.kind == "PAYLOAD_READ_ERROR" else HOST
        return Entry(self.bench.map.code(spec.kind), source, 1, spec.ring, spec.seq,
                     spec.read_addr & 0xFFFFFFFF)

    # RECORDS
    def check_record(self, spec, record, label):
        """Every field of a read-error job record that the specification fixes."""
        kind = spec.kind
        descriptor_seen = kind != "DESC_READ_ERROR"
        want = dict(seq=spec.seq, tag=spec.tag if descriptor_seen else 0,
                    status=self.bench.map.code(kind),
                    opcode=spec.opcode if descriptor_seen else 0,
                    failed_writes=0, cand_records=0, detected=0, cand_errors=0)
        seen = {key: record[key] for key in want}
        if seen != want:
            self.failures.append((f"{label}: job record", want, seen))
        if any(record["rest"]):
            self.failures.append((f"{label}: job record", "words 4 to 15 zero", record["rest"]))
        if kind == "PAYLOAD_READ_ERROR":
            cycles = record["info"] & 0xFFFF
            most = self.monitor.cycle - spec.rung
            if record["info"] >> 16 or not 1 <= cycles <= most:
                self.failures.append((f"{label}: job record", f"INFO = CYCLES from 1 to {most}",
                                      hex(record["info"])))

    async def run_before_good(self, ring, specs, labels, payload_bits):
        """The jobs and a good encode job behind them run and checked, and the good job's
        packet awaited; returns the good job."""
        good = self.encode_spec(payload_bits, 400)
        self.post_encode(ring, good)
        await self.run_jobs(ring, specs + [good], labels + ["good"])
        await self.wait_packet(good.tag)
        return good

    async def hold_record_write(self, ring, label):
        """An encode job whose job-record write gets SLVERR, held at its last beat by the
        write gate. Returns the job and its JOB_WRITE_ERROR entry."""
        bench = self.bench
        state = bench.rings[ring]
        cpl_prod = await bench.regs.read("CPL_PROD", ring=ring)
        slot = state.cpl_base + 64 * (cpl_prod % state.size)
        bench.ram.fail_writes(slot, 64, times=1)
        self.write_gate.arm(slot + 3 * BEAT)
        victim = self.encode_spec(100, 400)
        self.post_encode(ring, victim)
        await bench.doorbell(ring)
        await self.write_gate.wait_holding(bench.dut.clk_i, f"{label}: record write")
        entry = Entry(bench.map.code("JOB_WRITE_ERROR"), HOST, 1, ring, victim.seq, cpl_prod)
        return victim, entry

    async def run_jobs(self, ring, specs, labels):
        """Doorbell, then every job record of the ring checked in ring order."""
        await self.bench.doorbell(ring)
        records = await self.records(ring, specs, RECORD_LIMIT)
        for spec, record, label in zip(specs, records, labels):
            if getattr(spec, "kind", None):
                self.check_record(spec, record, label)
            else:
                self.check_encode_record(spec, record)

    # ERROR LOG
    async def log_status(self):
        bench = self.bench
        word = await bench.regs.read("ERRLOG_STATUS")
        return (bench.map.decode("ERRLOG_STATUS", word, "COUNT"),
                bench.map.decode("ERRLOG_STATUS", word, "OVERFLOW"))

    async def clear_overflow(self):
        await self.bench.regs.write_fields("ERRLOG_STATUS", OVERFLOW=1)

    async def pop(self):
        bench = self.bench
        word = await bench.regs.read("ERRLOG_CODE")
        info = await bench.regs.read("ERRLOG_INFO")
        await bench.regs.write_fields("ERRLOG_POP", POP=1)

        def field(name):
            return bench.map.decode("ERRLOG_CODE", word, name)

        return Entry(field("CODE"), field("SOURCE"), field("SEQ_VALID"), field("RING"),
                     field("SEQ"), info)

    @staticmethod
    def comparable(entry):
        if entry.seq_valid:
            return entry
        return Entry(entry.code, entry.source, 0, None, None, entry.info)

    async def expect_entries(self, label, specs, overflow=0):
        """The log must hold exactly the entries of the jobs, in order."""
        await self.expect_log(label, [self.expected_entry(spec) for spec in specs], overflow)

    async def expect_log(self, label, want, overflow=0):
        """Count and OVERFLOW, then every entry popped and compared in order."""
        count, flag = await self.log_status()
        if (count, flag) != (len(want), overflow):
            self.failures.append((f"{label}: ERRLOG_STATUS",
                                  f"COUNT {len(want)} OVERFLOW {overflow}",
                                  f"COUNT {count} OVERFLOW {flag}"))
        seen = [self.comparable(await self.pop()) for _ in range(count)]
        if seen != [self.comparable(entry) for entry in want]:
            self.failures.append((f"{label}: error log entries", want, seen))
        count, _ = await self.log_status()
        head = await self.bench.regs.read_field("ERRLOG_CODE", "CODE")
        if (count, head) != (0, 0):
            self.failures.append((f"{label}: log after every pop", "COUNT 0, CODE 0",
                                  f"COUNT {count}, CODE {head:#x}"))
        return seen

    async def wait_count(self, count, label):
        for _ in range(WAIT_LIMIT // 50):
            if (await self.log_status())[0] >= count:
                return
            await ClockCycles(self.bench.dut.clk_i, 50)
        self.failures.append((label, f"ERRLOG_STATUS.COUNT {count}",
                              f"{(await self.log_status())[0]}"))

    def table_reads(self, spec):
        end = spec.table_addr + 4 * len(spec.candidates)
        return [address for _, _, address in self.reads.bursts
                if spec.table_addr <= address < end]


# DESCRIPTOR READ ERRORS
@pyuvm.test()
class test_top_errlog_desc_read_error(ErrlogTest):
    """SLVERR on one beat of a descriptor read, at each beat, and on every beat, on each
    ring. One DESC_READ_ERROR entry per job, then a good job that logs nothing."""

    async def body(self):
        await self.prepare()
        for ring in (URGENT, NORMAL):
            patterns = [[0], [1], [2], [3], [0, 1, 2, 3]]
            specs, labels = [], []
            for beats in patterns:
                specs.append(self.post_desc_error(ring, beats))
                labels.append(f"ring {ring} descriptor SLVERR on beats {beats}")
            good = await self.run_before_good(ring, specs, labels, 100)
            self.check_packets(specs + [good])
            await self.expect_entries(f"ring {ring} descriptor read errors", specs)


# TABLE READ ERRORS
@pyuvm.test()
class test_top_errlog_table_read_error(ErrlogTest):
    """SLVERR on candidate-table reads of one beat, of three beats at one beat and at every
    beat, and on a table split at a 4 KiB boundary at either burst or both. One
    TABLE_READ_ERROR entry per job whose INFO is TABLE_ADDR."""

    async def body(self):
        await self.prepare()
        cases = [
            ("one-beat table", 3, [0], None),
            ("three-beat table, middle beat", 10, [1], None),
            ("three-beat table, every beat", 10, [0, 1, 2], None),
            ("table split 2+2, first burst", 16, [0], 2),
            ("table split 2+2, second burst", 16, [3], 2),
            ("table split 2+2, both bursts", 16, [1, 2], 2),
            ("table split 1+3, every beat", 16, [0, 1, 2, 3], 1),
        ]
        for ring in (URGENT, NORMAL):
            specs, labels = [], []
            for label, count, beats, before in cases:
                address = self.straddling(before) if before is not None else None
                specs.append(self.post_table_error(ring, count, beats, address))
                labels.append(f"ring {ring} {label}")
            good = await self.run_before_good(ring, specs, labels, 100)
            self.check_packets([good])
            for spec, label, (_, _, _, before) in zip(specs, labels, cases):
                if before is None:
                    continue
                boundary = spec.table_addr + BEAT * before
                bursts = sorted(self.table_reads(spec))
                if bursts != [spec.table_addr, boundary]:
                    self.failures.append((f"{label}: table bursts",
                                          [hex(spec.table_addr), hex(boundary)],
                                          [hex(a) for a in bursts]))
            await self.expect_entries(f"ring {ring} table read errors", specs)


# PAYLOAD READ ERRORS
@pyuvm.test()
class test_top_errlog_payload_read_error(ErrlogTest):
    """SLVERR on encode payload reads: one beat, one of three beats, every beat, and a
    payload split at a 4 KiB boundary with an error in both bursts. One PAYLOAD_READ_ERROR
    entry per job from the encoder, no packet, and a good job after them."""

    async def body(self):
        await self.prepare()
        for ring in (URGENT, NORMAL):
            specs = [self.post_payload_error(ring, 100, [0]),
                     self.post_payload_error(ring, 300, [2]),
                     self.post_payload_error(ring, 300, [0, 1, 2]),
                     self.post_payload_error(ring, 300, [0, 2], self.straddling(2))]
            labels = [f"ring {ring} payload {name}" for name in
                      ("one beat", "third of three beats", "every beat", "split, both bursts")]
            good = await self.run_before_good(ring, specs, labels, 300)
            self.check_packets(specs + [good])
            await self.expect_entries(f"ring {ring} payload read errors", specs)


# FULL LOG
@pyuvm.test()
class test_top_errlog_full(ErrlogTest):
    """Read errors of every kind against a log filled by malformed CCEs: dropped with
    OVERFLOW set and the entries unchanged, then logged after pops, and logged alone once the
    log is empty."""

    async def fill(self, cces):
        """Malformed CCEs (six beats) of region 0; returns their entries."""
        bench = self.bench
        junk = self.rng.integers(-100, 100, 108)
        entries = []
        for cce in cces:
            await bench.llr.send(bench.cce_frame(0, cce, 0, junk, beats=6))
            entries.append(Entry(bench.map.code("MALFORMED_CCE"), INGEST, 0,
                                 info=bench.tuser(0, cce, 0) | (6 << 16)))
        await bench.llr.wait()
        return entries

    async def one(self, spec, label):
        """Runs one posted read-error job to its record."""
        await self.run_jobs(spec.ring, [spec], [label])

    async def expect_status(self, label, count, overflow):
        seen = await self.log_status()
        if seen != (count, overflow):
            self.failures.append((label, f"COUNT {count} OVERFLOW {overflow}",
                                  f"COUNT {seen[0]} OVERFLOW {seen[1]}"))

    async def body(self):
        await self.prepare()
        fillers = await self.fill(range(LOG_DEPTH))
        await self.wait_count(LOG_DEPTH, "eight malformed CCEs")
        await self.expect_status("eight malformed CCEs", LOG_DEPTH, 0)

        await self.one(self.post_desc_error(URGENT, [0, 1, 2, 3]), "descriptor, log full")
        await self.expect_status("descriptor read error on a full log", LOG_DEPTH, 1)
        await self.clear_overflow()
        await self.expect_status("OVERFLOW cleared", LOG_DEPTH, 0)
        await self.one(self.post_table_error(NORMAL, 4, [0]), "table, log full")
        await self.expect_status("table read error on a full log", LOG_DEPTH, 1)
        await self.clear_overflow()
        await self.one(self.post_payload_error(URGENT, 100, [0]), "payload, log full")
        await self.expect_status("payload read error on a full log", LOG_DEPTH, 1)

        # Two pops make room for two of the next three
        seen = [self.comparable(await self.pop()) for _ in range(2)]
        if seen != fillers[:2]:
            self.failures.append(("two pops of a full log", fillers[:2], seen))
        await self.clear_overflow()
        await self.expect_status("two pops", LOG_DEPTH - 2, 0)
        logged = [self.post_desc_error(NORMAL, [2]), self.post_payload_error(NORMAL, 300, [1])]
        for spec in logged:
            await self.one(spec, f"{spec.kind} after two pops")
        await self.expect_status("two read errors after two pops", LOG_DEPTH, 0)
        await self.one(self.post_table_error(URGENT, 10, [2]), "table, log full again")
        await self.expect_log("full log after two pops", fillers[2:] + [
            self.expected_entry(spec) for spec in logged], overflow=1)

        await self.clear_overflow()
        last = self.post_desc_error(URGENT, [3])
        await self.one(last, "descriptor, empty log")
        await self.expect_log("read error on the emptied log", [self.expected_entry(last)])


# A READ ERROR AGAINST A JOB-RECORD WRITE ERROR
@pyuvm.test()
class test_top_errlog_meets_write_error(ErrlogTest):
    """A read error of one ring and the SLVERR of a job-record write of the other ring,
    released by the memory model from 48 cycles apart to the same cycle. Both are
    logged every time, with every field, and in port order when their responses are more
    than ORDER_MARGIN cycles apart."""

    backpressure = False
    OFFSETS = (-48,) + tuple(range(-12, 13)) + (48,)  # write release minus read release
    KINDS = (("DESC_READ_ERROR", URGENT), ("TABLE_READ_ERROR", NORMAL),
             ("PAYLOAD_READ_ERROR", URGENT))

    async def body(self):
        await self.prepare()
        bench = self.bench
        self.read_gate = BeatGate(bench.ram.read_if, "_read")
        self.write_gate = BeatGate(bench.ram.write_if, "_write")
        encode_jobs = []
        outcomes = []
        for kind, read_ring in self.KINDS:
            for offset in self.OFFSETS:
                label = f"{kind} on ring {read_ring}, record write released {offset:+d}"
                victim, spec, order = await self.meet(kind, read_ring, offset, label)
                encode_jobs.append(victim)
                if kind != "TABLE_READ_ERROR":
                    encode_jobs.append(spec)
                outcomes.append((kind, offset) + order)
        self.check_packets(encode_jobs)
        self.figures["outcomes (kind, offset, response gap, log order)"] = outcomes

    def post_read_job(self, kind, ring):
        """A job whose last read beat gets SLVERR and is held; returns it and that beat."""
        if kind == "DESC_READ_ERROR":
            spec = self.post_desc_error(ring, [3])
            return spec, spec.read_addr + 3 * BEAT
        if kind == "TABLE_READ_ERROR":
            spec = self.post_table_error(ring, 8, [1])
            return spec, spec.read_addr + BEAT
        spec = self.post_payload_error(ring, 200, [1])
        return spec, spec.read_addr + BEAT

    async def meet(self, kind, read_ring, offset, label):
        bench = self.bench
        clock = bench.dut.clk_i
        regs = bench.regs
        write_ring = 1 - read_ring

        # Record write of the other ring held at its last beat
        victim, write_error = await self.hold_record_write(write_ring, label)

        # Read with the error on its held last beat
        reads, writes = len(self.responses.reads), len(self.responses.writes)
        spec, beat = self.post_read_job(kind, read_ring)
        self.read_gate.arm(beat)
        await bench.doorbell(read_ring)
        await self.read_gate.wait_holding(clock, f"{label}: read")
        await ClockCycles(clock, 4)

        first, second = ((self.read_gate, self.write_gate) if offset >= 0
                         else (self.write_gate, self.read_gate))
        first.open()
        if offset:
            await ClockCycles(clock, abs(offset))
        second.open()

        records = await self.records(read_ring, [spec], RECORD_LIMIT)
        if records:
            self.check_record(spec, records[0], label)
        await self.wait_fatal(write_ring, label)
        read_error = self.expected_entry(spec)

        gap = None
        read_cycles = [c for c, _, _ in self.responses.reads[reads:]]
        write_cycles = [c for c, _ in self.responses.writes[writes:]]
        if len(read_cycles) == 1 and len(write_cycles) == 1:
            gap = read_cycles[0] - write_cycles[0]
        else:
            self.failures.append((f"{label}: error responses on m_axi", "one R and one B",
                                  f"R at {read_cycles}, B at {write_cycles}"))

        count, overflow = await self.log_status()
        seen = [await self.pop() for _ in range(count)]
        order = tuple(entry.code for entry in seen)
        if sorted(seen, key=repr) != sorted([read_error, write_error], key=repr) or overflow:
            self.failures.append((f"{label}: error log", [write_error, read_error],
                                  f"{seen}, OVERFLOW {overflow}"))
        elif gap is not None and abs(gap) > ORDER_MARGIN:
            want = [write_error, read_error] if gap > 0 else [read_error, write_error]
            if seen != want:
                self.failures.append((f"{label}: log order, R error {gap} cycles after B",
                                      want, seen))

        await regs.write_fields("RING_CTRL", ring=write_ring, ENABLE=1)
        fatal = await regs.read_field("RING_STATUS", "FATAL", ring=write_ring)
        if fatal:
            self.failures.append((f"{label}: ENABLE set after the fatal stop", "FATAL 0",
                                  "FATAL 1"))
        return victim, spec, (gap, order)

    async def wait_fatal(self, ring, label):
        """Waits for the fatal stop to end (FATAL set, ABORT and ENABLE clear)."""
        regs = self.bench.regs
        for _ in range(WAIT_LIMIT // 20):
            fatal = await regs.read_field("RING_STATUS", "FATAL", ring=ring)
            control = await regs.read("RING_CTRL", ring=ring)
            if fatal and not control & 0b11:
                return
            await ClockCycles(self.bench.dut.clk_i, 20)
        self.failures.append((f"{label}: record write SLVERR", "FATAL set, ENABLE and ABORT clear",
                              f"FATAL {fatal}, RING_CTRL {control:#x}"))


# READ ERRORS MEETING A SECOND EVENT
SWEEP = (-8, 8)  # second event's port cycle minus the read's last beat
MEET_WINDOW = 4  # the specification's window for a read error and a withdrawal
SETTLE = 48  # cycles after both port events before the log is read
FIRST_LAG = 3  # first guess of the cycles from an action to its port event


class MeetPorts(CycleMonitor):
    """Handshakes on s_axil and m_axi, stamped with the bench's cycle."""

    def __init__(self, bench):
        self.axil = AxilMonitor(bench)
        self.bursts = []  # (cycle, id, address, beats)
        self.beats = []  # (cycle, id, last, resp)
        self.responses = []  # (cycle, id, resp)
        super().__init__(bench)

    def sample(self, cycle):
        dut = self.dut
        if handshake(dut, "m_axi_ar"):
            self.bursts.append((cycle, int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                                int(dut.m_axi_arlen.value) + 1))
        if handshake(dut, "m_axi_r"):
            self.beats.append((cycle, int(dut.m_axi_rid.value), int(dut.m_axi_rlast.value),
                               int(dut.m_axi_rresp.value)))
        if handshake(dut, "m_axi_b"):
            self.responses.append((cycle, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))

    def burst_holding(self, address):
        """ID of the latest read burst that covers the address."""
        for _, ident, start, beats in reversed(self.bursts):
            if start <= address < start + BEAT * beats:
                return ident
        return None

    def last_beat(self, ident, since):
        return next((c for c, i, last, _ in self.beats if c >= since and i == ident and last),
                    None)

    def error_response(self, since):
        return next((c for c, _, resp in self.responses if c >= since and resp), None)


class Action:
    """One event of a meeting: what starts it, and where its port cycle is found."""

    def __init__(self, name, start, port):
        self.name = name
        self.start = start  # callable, may return a task to await
        self.port = port  # callable(since) -> port cycle or None


class MeetTest(ErrlogTest):
    """A read error held at its last beat and a second event placed around it on the ports.

    Without backpressure the cycles from an action to its port event do not change from
    round to round, so each round places its actions with the lags seen in the last one.
    """

    backpressure = False

    async def run_phase(self):
        self.lags = {}
        self.outcomes = {}
        self.victims = []
        await EncodeTest.run_phase(self)

    def check_phase(self):
        self.figures["outcomes (offset: outcome)"] = self.outcomes
        super().check_phase()

    async def prepare(self):
        # Port monitors of the base are left out to save simulation time
        self.setup = (await self.regions({0: Region(16)}))[0]
        for ring in (URGENT, NORMAL):
            await self.restart_ring(ring, DESC_BASES[ring], FIRST_ENTRY[ring])
        self.ports = MeetPorts(self.bench)
        self.read_gate = BeatGate(self.bench.ram.read_if, "_read")
        self.write_gate = BeatGate(self.bench.ram.write_if, "_write")

    # PLACING EVENTS
    def read_action(self, address):
        """The held read beat at address, released by the gate."""
        ident = self.ports.burst_holding(address)
        return Action("read", self.read_gate.open,
                      lambda since: self.ports.last_beat(ident, since))

    def write_action(self):
        return Action("write", self.write_gate.open, self.ports.error_response)

    def register_action(self, name, register, ring=None, **fields):
        regs = self.bench.regs
        address = self.bench.map.offset(register, ring=ring)
        return Action(name, lambda: cocotb.start_soon(regs.write_fields(register, ring=ring,
                                                                         **fields)),
                      lambda since: self.ports.axil.write_at(address, since))

    def cce_action(self, cce):
        bench = self.bench
        user = bench.tuser(0, cce, 0)
        frame = bench.cce_frame(0, cce, 0, self.rng.integers(-100, 100, 108), beats=6)

        def port(since):
            return next((c for c, u, last in bench.llr_beats
                         if c >= since and last and u == user), None)

        return Action("cce", lambda: bench.llr.send_nowait(frame), port), \
            Entry(bench.map.code("MALFORMED_CCE"), INGEST, 0, info=user | (6 << 16))

    async def place(self, context, actions, targets, label):
        """Starts the actions so that their port events land at the target cycles relative
        to the read's last beat; returns the cycles seen, relative to that beat."""
        clock = self.bench.dut.clk_i
        starts = {a.name: targets[a.name] - self.lags.get((context, a.name), FIRST_LAG)
                  for a in actions}
        base = min(starts.values())
        since = self.bench.cycle
        started, tasks, now = {}, [], base
        for action in sorted(actions, key=lambda a: starts[a.name]):
            if starts[action.name] > now:
                await ClockCycles(clock, starts[action.name] - now)
                now = starts[action.name]
            started[action.name] = self.bench.cycle
            task = action.start()
            if task is not None:
                tasks.append(task)
        for task in tasks:
            await task

        seen = {}
        for _ in range(WAIT_LIMIT):
            seen = {a.name: a.port(since) for a in actions}
            if None not in seen.values():
                break
            await ClockCycles(clock, 1)
        else:
            missing = [name for name, cycle in seen.items() if cycle is None]
            raise TimeoutError(f"{label}: no port event of {missing} within {WAIT_LIMIT} cycles")
        for action in actions:
            self.lags[(context, action.name)] = seen[action.name] - started[action.name]
        return {name: cycle - seen["read"] for name, cycle in seen.items()}

    async def sweep(self, label, run_round, low=SWEEP[0], high=SWEEP[1]):
        """Runs rounds until the second event has landed at every offset of the sweep."""
        covered = set()
        for _ in range(2 * (high - low + 1) + 4):
            remaining = [t for t in range(low, high + 1) if t not in covered]
            if not remaining:
                break
            offset, outcome = await run_round(remaining[0], f"{label}, {remaining[0]:+d}")
            if offset is not None:
                covered.add(offset)
                self.outcomes.setdefault(label, {})[offset] = outcome
        missed = [t for t in range(low, high + 1) if t not in covered]
        if missed:
            self.failures.append((f"{label} sweep", f"every offset {low} to {high}",
                                  f"missed {missed}"))

    # RING AND LOG STATE
    async def ring_state(self, ring):
        bench = self.bench
        regs = bench.regs
        control = await regs.read("RING_CTRL", ring=ring)
        status = await regs.read("RING_STATUS", ring=ring)

        def field(name):
            return bench.map.decode("RING_STATUS", status, name)

        return dict(enable=control & 1, abort=control >> 1 & 1, busy=field("BUSY"),
                    aborted=field("ABORTED"), fatal=field("FATAL"), in_flight=field("IN_FLIGHT"),
                    desc_cons=await regs.read("DESC_CONS", ring=ring) % bench.rings[ring].size,
                    next_seq=await regs.read("NEXT_SEQ", ring=ring),
                    cpl_prod=await regs.read("CPL_PROD", ring=ring))

    async def wait_ring(self, ring, done, label):
        """Polls the ring until done(state) holds; returns the last state read."""
        for _ in range(WAIT_LIMIT // 20):
            state = await self.ring_state(ring)
            if done(state):
                return state
            await ClockCycles(self.bench.dut.clk_i, 20)
        self.failures.append((label, "ring state settles", state))
        return state

    async def wait_engine(self, label):
        """Waits for the end of the engine soft reset. The buffer zero fill that follows is
        not awaited, since these rounds send no LLRs."""
        regs = self.bench.regs
        for _ in range(WAIT_LIMIT // 20):
            busy = await regs.read_field("STATUS", "ENGINE_RESET_BUSY")
            if not busy:
                return
            await ClockCycles(self.bench.dut.clk_i, 20)
        self.failures.append((label, "ENGINE_RESET_BUSY clear", busy))

    async def take_log(self):
        """COUNT and OVERFLOW, then every entry popped; OVERFLOW is cleared after."""
        count, overflow = await self.log_status()
        entries = [self.comparable(await self.pop()) for _ in range(count)]
        if overflow:
            await self.clear_overflow()
        return count, overflow, entries

    def expect_state(self, label, state, **want):
        seen = {key: state[key] for key in want}
        if seen != want:
            self.failures.append((f"{label}: ring registers", want, seen))

    def check_withdrawn_record(self, spec, record, status, label):
        spec.expect_status = self.bench.map.code(status)
        spec.expect_info = 0
        check_job(self.bench, spec, record, self.failures)
        counts = (record["failed_writes"], record["detected"], record["cand_errors"])
        if any(counts):
            self.failures.append((f"{label}: {status} record", "FAILED_WRITES, DETECTED and "
                                  "CAND_ERRORS 0", counts))

    def check_no_beats(self, tag, label):
        beats = [b for b in self.monitor.beats if b[4] & 0xFFFF == tag]
        if beats:
            self.failures.append((f"{label}: codeword stream", "no beat of the job",
                                  f"{len(beats)} beats"))

    def judge_logged(self, offset, logged, label):
        """Outside the window the read error is logged when the read came first, and not when
        the second event came first."""
        if offset > MEET_WINDOW and not logged:
            self.failures.append((label, "read error logged, the read ended first", "not logged"))
        if offset < -MEET_WINDOW and logged:
            self.failures.append((label, "nothing logged, the job was withdrawn first",
                                  "read error logged"))

    # ROUNDS
    async def hold_read(self, ring, spec, beat, label):
        """Arms the gate at the beat, rings the doorbell and waits until the beat is held."""
        clock = self.bench.dut.clk_i
        self.read_gate.arm(beat)
        await self.bench.doorbell(ring)
        await self.read_gate.wait_holding(clock, f"{label}: read")
        await ClockCycles(clock, 4)
        return self.read_action(beat)

    async def hold_record_write(self, ring, label):
        victim, entry = await super().hold_record_write(ring, label)
        self.victims.append(victim)
        return victim, entry

    async def current_table_error(self, ring, label):
        """A decode job of the region's current occasion whose two-beat table read gets SLVERR
        on its last beat, held there."""
        occasion = await self.bench.regs.read("OCCASION", region=0)
        spec = self.spec(self.setup, occasion, [Candidate(i, 1) for i in range(8)],
                         last_of_occasion=False)
        self.bench.place_decode(spec)
        self.bench.ram.fail_reads(spec.table_addr + BEAT, BEAT, times=1)
        self.bench.post(ring, spec)
        spec.kind = "TABLE_READ_ERROR"
        spec.read_addr = spec.table_addr
        action = await self.hold_read(ring, spec, spec.table_addr + BEAT, label)
        return spec, action

    async def payload_error(self, ring, label):
        """An encode job whose two-beat payload read gets SLVERR on its last beat, held there."""
        spec = self.post_payload_error(ring, 200, [1])
        action = await self.hold_read(ring, spec, spec.read_addr + BEAT, label)
        return spec, action

    async def sweep_withdrawals(self, kind, name):
        """The read error of the kind swept against an abort of its ring and against
        ENGINE_RESET.START."""
        for event in ("abort", "engine reset"):
            await self.sweep(f"{name}, {event}",
                             lambda target, label, event=event: self.withdraw_round(
                                 kind, event, target, label))

    async def withdraw_round(self, kind, event, target, label):
        """A table or payload read error against an abort of its ring or ENGINE_RESET.START."""
        ring = NORMAL if kind == "TABLE_READ_ERROR" else URGENT
        bench = self.bench
        if kind == "TABLE_READ_ERROR":
            spec, read = await self.current_table_error(ring, label)
        else:
            spec, read = await self.payload_error(ring, label)
        if event == "abort":
            second = self.register_action("event", "RING_CTRL", ring=ring, ENABLE=1, ABORT=1)
        else:
            second = self.register_action("event", "ENGINE_RESET", START=1)
        offset = (await self.place((kind, event), [read, second],
                                   dict(read=0, event=target), label))["event"]
        label = f"{kind} on ring {ring}, {event} {offset:+d} cycles from the last beat"

        if event == "abort":
            state = await self.wait_ring(ring, lambda s: not s["enable"] and not s["abort"],
                                         label)
            self.expect_state(label, state, busy=0, aborted=1, fatal=0, in_flight=0,
                              desc_cons=bench.rings[ring].prod % bench.rings[ring].size,
                              next_seq=bench.rings[ring].next_seq)
            withdrawn = "JOB_ABORTED"
        else:
            await self.wait_engine(label)
            withdrawn = "ENGINE_RESET"
        records = await self.records(ring, [spec], RECORD_LIMIT)
        if event != "abort":
            self.expect_state(label, await self.ring_state(ring), enable=1, abort=0, busy=0,
                              aborted=0, fatal=0, in_flight=0,
                              desc_cons=bench.rings[ring].prod % bench.rings[ring].size,
                              next_seq=bench.rings[ring].next_seq)
        await ClockCycles(bench.dut.clk_i, SETTLE)
        count, overflow, entries = await self.take_log()
        logged = entries == [self.expected_entry(spec)]
        if overflow or not (logged or count == 0):
            self.failures.append((f"{label}: error log", f"{self.expected_entry(spec)} or empty",
                                  f"{entries}, OVERFLOW {overflow}"))
        status = None
        if records:
            status = records[0]["status"]
            if status == bench.map.code(kind):
                self.check_record(spec, records[0], label)
                if not logged:
                    self.failures.append((label, f"{kind} record only with its log entry",
                                          "no entry"))
            elif status == bench.map.code(withdrawn):
                self.check_withdrawn_record(spec, records[0], withdrawn, label)
            else:
                self.failures.append((f"{label}: job record STATUS", f"{kind} or {withdrawn}",
                                      hex(status)))
        self.judge_logged(offset, logged, label)
        if kind == "PAYLOAD_READ_ERROR":
            self.check_no_beats(spec.tag, label)

        if event == "abort":
            await bench.regs.write_fields("RING_CTRL", ring=ring, ENABLE=1)
            state = await self.ring_state(ring)
            self.expect_state(f"{label}, re-enabled", state, enable=1, aborted=0)
        name = next((n for n in (kind, withdrawn) if status == bench.map.code(n)), status)
        return offset, f"{'logged' if logged else 'not logged'}, {name}"

    async def fatal_round(self, kind, target, label):
        """A read of one job against the failed record write of an earlier job of its ring.
        kind is TABLE_READ_ERROR, DESC_READ_ERROR or DESC (a descriptor read without error)."""
        ring = NORMAL
        bench = self.bench
        state = bench.rings[ring]
        before = await self.ring_state(ring)
        victim, write_error = await self.hold_record_write(ring, label)
        if kind == "TABLE_READ_ERROR":
            spec, read = await self.current_table_error(ring, label)
        else:
            address = self.desc_address(ring)
            spec = self.encode_spec(100, 400)
            if kind == "DESC_READ_ERROR":
                bench.ram.fail_reads(address + 3 * BEAT, BEAT, times=1)
            self.post_encode(ring, spec)
            spec.kind = kind
            spec.read_addr = address
            read = await self.hold_read(ring, spec, address + 3 * BEAT, label)
        offset = (await self.place(("fatal", kind), [read, self.write_action()],
                                   dict(read=0, write=target), label))["write"]
        label = f"{kind} on ring {ring}, record-write SLVERR {offset:+d} cycles from the last beat"

        stopped = await self.wait_ring(ring, lambda s: s["fatal"] and not s["enable"]
                                       and not s["abort"] and not s["busy"], label)
        await ClockCycles(bench.dut.clk_i, SETTLE)
        count, overflow, entries = await self.take_log()
        accepted = stopped["desc_cons"] == state.prod % state.size
        if kind == "TABLE_READ_ERROR" or accepted:
            want_state = dict(desc_cons=state.prod % state.size, next_seq=state.next_seq)
        else:
            want_state = dict(desc_cons=(state.prod - 1) % state.size,
                              next_seq=(state.next_seq - 1) & 0xFFFF)
        self.expect_state(label, stopped, aborted=0, in_flight=0, cpl_prod=before["cpl_prod"],
                          **want_state)
        if kind != "TABLE_READ_ERROR":
            if offset > MEET_WINDOW and not accepted:
                self.failures.append((label, "descriptor accepted, its last beat came first",
                                      "discarded"))
            if offset < -MEET_WINDOW and accepted:
                self.failures.append((label, "descriptor discarded, the fatal stop came first",
                                      "accepted"))

        read_error = self.expected_entry(spec) if kind != "DESC" else None
        logged = read_error in entries
        may_log = read_error is not None and (kind == "TABLE_READ_ERROR" or accepted)
        want = [write_error] + ([read_error] if logged and may_log else [])
        if overflow or sorted(entries, key=repr) != sorted(want, key=repr):
            self.failures.append((f"{label}: error log", want, f"{entries}, OVERFLOW {overflow}"))
        elif logged and abs(offset) > MEET_WINDOW:
            order = [read_error, write_error] if offset > 0 else [write_error, read_error]
            if entries != order:
                self.failures.append((f"{label}: log order", order, entries))
        if kind == "TABLE_READ_ERROR":
            self.judge_logged(offset, logged, label)
        for packet in self.monitor.packets_of(spec.tag):
            if not packet[-1][3] >> 16 & 1:
                self.failures.append((f"{label}: codeword stream",
                                      "no packet of a withdrawn job but one closed by the abort "
                                      "flag", "a whole packet"))

        # Restart, and a discarded descriptor is read again
        await bench.regs.write_fields("RING_CTRL", ring=ring, ENABLE=1)
        restarted = await self.ring_state(ring)
        self.expect_state(f"{label}, re-enabled", restarted, enable=1, fatal=0)
        if kind != "TABLE_READ_ERROR" and not accepted:
            spec.kind = None
            for record in await self.records(ring, [spec], RECORD_LIMIT):
                self.check_encode_record(spec, record)
            await self.wait_packet(spec.tag)
            self.check_packets([spec])
        outcome = "accepted" if kind == "TABLE_READ_ERROR" or accepted else "discarded"
        return offset, f"{outcome}, {[hex(e.code) for e in entries]}"


# READ ERRORS WITHDRAWN BY AN ABORT OR THE ENGINE SOFT RESET
@pyuvm.test()
class test_top_errlog_payload_error_withdrawn(MeetTest):
    """A payload read with SLVERR on its last beat against an abort of its ring and against
    ENGINE_RESET.START, placed from 8 cycles before to 8 cycles after the beat."""

    async def body(self):
        await self.prepare()
        await self.sweep_withdrawals("PAYLOAD_READ_ERROR", "payload read error")
        self.check_packets(self.victims)


@pyuvm.test()
class test_top_errlog_table_error_withdrawn(MeetTest):
    """A candidate-table read with SLVERR on its last beat against an abort of its ring,
    ENGINE_RESET.START, and the fatal stop made by a failed job-record write of an earlier
    job of the ring."""

    async def body(self):
        await self.prepare()
        await self.sweep_withdrawals("TABLE_READ_ERROR", "table read error")
        await self.sweep("table read error, fatal stop",
                         lambda target, label: self.fatal_round("TABLE_READ_ERROR", target,
                                                                label))
        self.check_packets(self.victims)


# DESCRIPTOR READ AGAINST A FATAL STOP
@pyuvm.test()
class test_top_errlog_desc_fatal_on_last_beat(MeetTest):
    """A descriptor read, with SLVERR on its last beat and without, against the SLVERR of the
    job-record write of an earlier job of its ring."""

    async def body(self):
        await self.prepare()
        for kind in ("DESC_READ_ERROR", "DESC"):
            await self.sweep(f"{kind} read, fatal stop",
                             lambda target, label, kind=kind: self.fatal_round(kind, target,
                                                                               label))
        self.check_packets(self.victims)


# POP AGAINST A READ ERROR
@pyuvm.test()
class test_top_errlog_pop_meets_event(MeetTest):
    """ERRLOG_POP written from 8 cycles before to 8 cycles after the last beat of a
    descriptor read with SLVERR, on an empty log and on a full one."""

    async def body(self):
        await self.prepare()
        for full in (False, True):
            await self.sweep(f"pop, {'full' if full else 'empty'} log",
                             lambda target, label, full=full: self.pop_round(full, target,
                                                                             label))

    async def fill(self):
        bench = self.bench
        entries = []
        for cce in range(LOG_DEPTH):
            action, entry = self.cce_action(cce)
            action.start()
            entries.append(entry)
        await bench.llr.wait()
        await self.wait_count(LOG_DEPTH, "log filled by malformed CCEs")
        return entries

    async def pop_round(self, full, target, label):
        ring = URGENT
        fillers = await self.fill() if full else []
        spec = self.post_desc_error(ring, [3])
        read = await self.hold_read(ring, spec, spec.read_addr + 3 * BEAT, label)
        pop = self.register_action("pop", "ERRLOG_POP", POP=1)
        offset = (await self.place(("pop", full), [read, pop], dict(read=0, pop=target),
                                   label))["pop"]
        label = f"pop {offset:+d} cycles from the last beat, {'full' if full else 'empty'} log"
        for record in await self.records(ring, [spec], RECORD_LIMIT):
            self.check_record(spec, record, label)
        await ClockCycles(self.bench.dut.clk_i, SETTLE)
        count, overflow, entries = await self.take_log()
        read_error = self.expected_entry(spec)
        if full:
            outcomes = {"pop first": (LOG_DEPTH, 0, fillers[1:] + [read_error]),
                        "entry dropped": (LOG_DEPTH - 1, 1, fillers[1:])}
        else:
            outcomes = {"pop ignored": (1, 0, [read_error]), "entry popped": (0, 0, [])}
        seen = (count, overflow, entries)
        outcome = next((name for name, want in outcomes.items() if want == seen), None)
        if outcome is None:
            self.failures.append((f"{label}: COUNT, OVERFLOW and entries",
                                  " or ".join(f"{want}" for want in outcomes.values()), seen))
        return offset, outcome


# LOG ORDER BY SOURCE
@pyuvm.test()
class test_top_errlog_order_by_source(MeetTest):
    """A JOB_WRITE_ERROR of the normal ring, a payload read error of the urgent ring and a
    malformed CCE whose port events are placed close together. All three are logged, and the
    two host and encoder entries keep their port order outside the window."""

    async def body(self):
        await self.prepare()
        await self.sweep("record write against the read, CCE with the read",
                         lambda target, label: self.order_round(dict(write=target, cce=0),
                                                                "write", label))
        await self.sweep("CCE against the read, record write with the read",
                         lambda target, label: self.order_round(dict(write=0, cce=target),
                                                                "cce", label))
        self.check_packets(self.victims)

    async def order_round(self, targets, swept, label):
        bench = self.bench
        self.cce_index = (getattr(self, "cce_index", -1) + 1) % 16
        victim, write_error = await self.hold_record_write(NORMAL, label)
        spec, read = await self.payload_error(URGENT, label)
        cce, cce_entry = self.cce_action(self.cce_index)
        seen = await self.place("order", [read, self.write_action(), cce],
                                dict(read=0, **targets), label)
        label = f"B {seen['write']:+d}, CCE {seen['cce']:+d} cycles from the payload's last beat"

        for record in await self.records(URGENT, [spec], RECORD_LIMIT):
            self.check_record(spec, record, label)
        stopped = await self.wait_ring(NORMAL, lambda s: s["fatal"] and not s["enable"]
                                       and not s["abort"], label)
        self.expect_state(label, stopped, aborted=0, busy=0, in_flight=0)
        await ClockCycles(bench.dut.clk_i, SETTLE)
        count, overflow, entries = await self.take_log()
        read_error = self.expected_entry(spec)
        want = [write_error, read_error, cce_entry]
        if overflow or sorted(entries, key=repr) != sorted(want, key=repr):
            self.failures.append((f"{label}: error log", want, f"{entries}, OVERFLOW {overflow}"))
        elif abs(seen["write"]) > MEET_WINDOW:
            pair = [e for e in entries if e != cce_entry]
            order = [write_error, read_error] if seen["write"] < 0 else [read_error, write_error]
            if pair != order:
                self.failures.append((f"{label}: log order of the m_axi pair", order, pair))
        await bench.regs.write_fields("RING_CTRL", ring=NORMAL, ENABLE=1)
        self.expect_state(f"{label}, re-enabled", await self.ring_state(NORMAL), fatal=0)
        # A round whose other event missed its cycle still counts as a check, not as a cycle
        names = {write_error: "write", read_error: "read", cce_entry: "cce"}
        placed = all(seen[name] == target for name, target in targets.items() if name != swept)
        return (seen[swept] if placed else None), " ".join(names.get(e, "?") for e in entries)
