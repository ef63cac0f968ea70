from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly

from gsk_tb.top_env import DESC_BYTES, NORMAL, URGENT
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


class ErrorResponses:
    """Cycles of the R beats and B responses that carry SLVERR or DECERR on m_axi."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = []  # (cycle, id, last)
        self.writes = []  # (cycle, id)
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) \
                    and int(dut.m_axi_rresp.value):
                self.reads.append((self.bench.cycle, int(dut.m_axi_rid.value),
                                   int(dut.m_axi_rlast.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) \
                    and int(dut.m_axi_bresp.value):
                self.writes.append((self.bench.cycle, int(dut.m_axi_bid.value)))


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
            good = self.encode_spec(100, 400)
            self.post_encode(ring, good)
            await self.run_jobs(ring, specs + [good], labels + ["good"])
            await self.wait_packet(good.tag)
            self.check_packets(specs + [good])
            await self.expect_log(f"ring {ring} descriptor read errors",
                                  [self.expected_entry(spec) for spec in specs])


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
            good = self.encode_spec(100, 400)
            self.post_encode(ring, good)
            await self.run_jobs(ring, specs + [good], labels + ["good"])
            await self.wait_packet(good.tag)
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
            await self.expect_log(f"ring {ring} table read errors",
                                  [self.expected_entry(spec) for spec in specs])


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
            good = self.encode_spec(300, 400)
            self.post_encode(ring, good)
            await self.run_jobs(ring, specs + [good], labels + ["good"])
            await self.wait_packet(good.tag)
            self.check_packets(specs + [good])
            await self.expect_log(f"ring {ring} payload read errors",
                                  [self.expected_entry(spec) for spec in specs])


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
        state = bench.rings[write_ring]

        # Record write of the other ring held at its last beat
        cpl_prod = await regs.read("CPL_PROD", ring=write_ring)
        slot = state.cpl_base + 64 * (cpl_prod % state.size)
        bench.ram.fail_writes(slot, 64, times=1)
        self.write_gate.arm(slot + 3 * BEAT)
        victim = self.encode_spec(100, 400)
        self.post_encode(write_ring, victim)
        await bench.doorbell(write_ring)
        await self.write_gate.wait_holding(clock, f"{label}: record write")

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
        write_error = Entry(bench.map.code("JOB_WRITE_ERROR"), HOST, 1, write_ring, victim.seq,
                            cpl_prod)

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
