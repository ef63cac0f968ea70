import random

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, URGENT, CheckJobsSequence, EncodeSpec, check_job,
                            encode_descriptor, job_record, occasion_llrs, ring_mask)
from top_tests import LIMIT, RNTI, TopTest

from gsk_model import encoder

Candidate = model.blind.Candidate
Region = model.coreset.Region
STRONG_LLR = 100
ENCODE_LIMIT = 100_000


def with_garbage(payload, size, rng):
    """Payload bytes padded to whole beats with random bits past a_A, which must be ignored."""
    data = bytearray(rng.integers(0, 256, size, dtype=np.uint8).tobytes())
    packed = encoder.payload_bytes(payload)
    data[:len(packed)] = packed
    if len(payload) % 8:
        data[len(packed) - 1] |= int(rng.integers(0, 256)) & (0xFF << (len(payload) % 8)) & 0xFF
    return bytes(data)


# CODEWORD PORT MONITOR
class CodewordMonitor:
    """Every beat taken on m_axis_cw, and any beat that changed while it waited for tready."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = []  # (cycle, tdata, tkeep, tlast, tuser)
        self.unstable = []
        self.broken = []  # cycles with tvalid low inside a packet
        self.open = False
        self.cycle = 0
        cocotb.start_soon(self._run())

    def failures(self):
        """Failures of the stream rules seen so far: (stimulus, expected, seen)."""
        found = []
        if self.unstable:
            found.append(("m_axis_cw beat waiting for tready", "held unchanged",
                          self.unstable[:3]))
        if self.broken:
            found.append(("m_axis_cw inside a packet", "tvalid high to the last beat",
                          f"low at cycles {self.broken[:4]}"))
        return found

    async def _run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_ni.value):
                waiting = None
                self.open = False
                continue
            if not int(dut.m_axis_cw_tvalid.value):
                if self.open:
                    self.broken.append(self.cycle)
                waiting = None
                continue
            self.open = True
            beat = (int(dut.m_axis_cw_tdata.value), int(dut.m_axis_cw_tkeep.value),
                    bool(int(dut.m_axis_cw_tlast.value)), int(dut.m_axis_cw_tuser.value))
            if waiting is not None and beat != waiting:
                self.unstable.append((self.cycle, waiting, beat))
            if int(dut.m_axis_cw_tready.value):
                self.beats.append((self.cycle,) + beat)
                self.open = not beat[2]
                waiting = None
            else:
                waiting = beat

    def packets(self):
        """Closed packets as lists of (tdata, tkeep, tlast, tuser), and the open remainder."""
        closed, current = [], []
        for beat in self.beats:
            current.append(beat[1:])
            if beat[3]:
                closed.append(current)
                current = []
        return closed, current

    def packets_of(self, tag):
        closed, _ = self.packets()
        return [p for p in closed if p[0][3] & 0xFFFF == tag]


class HoldReady:
    """Pause generator for the codeword sink: random backpressure, or tready held low."""

    def __init__(self, seed, busy=0.3):
        self.rng = random.Random(seed)
        self.busy = busy
        self.hold = False

    def __iter__(self):
        return self

    def __next__(self):
        return self.hold or self.rng.random() < self.busy


# BASE
class EncodeTest(TopTest):
    """Top-level bench with a codeword monitor and encode job helpers."""

    async def run_phase(self):
        self.monitor = CodewordMonitor(cocotb.top)
        self.ready = HoldReady(int(self.rng.integers(1 << 30)))
        self.bench.cw.set_pause_generator(self.ready)
        await super().run_phase()

    def check_phase(self):
        self.failures += self.monitor.failures()
        super().check_phase()

    def encode_spec(self, a, e, mode=encoder.UPLINK, bit_interleave=0, rnti=0, **fields):
        """An encode job with its payload in memory and what it must produce."""
        bench = self.bench
        payload = self.payload(a)
        address = fields.pop("payload_addr", None)
        if address is None:
            size = 16 * ((a + 127) // 128)
            address = bench.allocate(size, 16)
            bench.ram.write(address, with_garbage(payload, size, self.rng))
        spec = EncodeSpec(a, e, mode=mode, bit_interleave=bit_interleave, rnti=rnti,
                          tag=self.next_tag(), payload_addr=address, **fields)
        job = encoder.EncodeJob(a, e, mode, bit_interleave, rnti, address, spec.opcode, spec.tag)
        spec.payload = payload
        spec.rejection = job.check(self.build.n_max_log2)
        spec.bits = job.bits(payload) if spec.rejection is None else None
        if spec.rejection is not None:
            name, word = spec.rejection
            spec.expect_status = bench.map.code(name)
            spec.expect_info = word or 0
            spec.info_mask = 0xFFFFFFFF
        return spec

    def post_encode(self, ring, spec):
        self.bench.post(ring, spec, encode_descriptor(self.bench.map, spec))
        spec.rung = self.monitor.cycle

    async def records(self, ring, specs, limit=LIMIT):
        """Job records of the ring for specs; on a time-out the jobs left without one fail."""
        bench = self.bench
        state = bench.rings[ring]
        records = []
        waited = 0
        while len(records) < len(specs) and waited < limit:
            await RisingEdge(cocotb.top.clk_i)
            waited += 1
            if not (int(cocotb.top.irq_o.value) >> ring) & 1:
                continue
            prod = await bench.regs.read("CPL_PROD", ring=ring)
            while state.cpl_cons != prod % state.size and len(records) < len(specs):
                address = state.cpl_base + 64 * (state.cpl_cons % state.size)
                records.append(job_record(bench.map, bench.ram.read(address, 64)))
                state.cpl_cons = (state.cpl_cons + 1) % state.size
            await bench.regs.write("CPL_CONS", state.cpl_cons, ring=ring)
        for spec in specs[len(records):]:
            self.failures.append((f"ring {ring} seq {spec.seq} tag {spec.tag:#x}", "a job record",
                                  f"none within {limit} cycles"))
        return records

    async def wait_packet(self, tag, limit=ENCODE_LIMIT):
        for _ in range(limit):
            packets = self.monitor.packets_of(tag)
            if packets:
                return packets[0]
            await RisingEdge(cocotb.top.clk_i)
        return None

    def check_encode_record(self, spec, record, fields=True):
        """Record fields, CYCLES in INFO, and for OK a packet complete before the record."""
        label = f"encode A={spec.a} E={spec.e} mode {spec.mode} tag {spec.tag:#x}"
        code = self.bench.map.code
        if fields:
            check_job(self.bench, spec, record, self.failures)
        if record["opcode"] != spec.opcode:
            self.failures.append((label, f"job record OPCODE {spec.opcode:#x}",
                                  hex(record["opcode"])))
        counts = (record["failed_writes"], record["cand_records"], record["detected"],
                  record["cand_errors"])
        if any(counts):
            self.failures.append((label, "record counts 0", counts))
        if spec.expect_status in (0, code("PAYLOAD_READ_ERROR")):
            cycles = record["info"] & 0xFFFF
            least = (spec.e + 63) // 64 if spec.expect_status == 0 else 1
            most = self.monitor.cycle - getattr(spec, "rung", 0)
            if record["info"] >> 16 or not least <= cycles <= most:
                self.failures.append((label, f"INFO = CYCLES from {least} to {most}",
                                      hex(record["info"])))
        if spec.expect_status == 0 and not self.monitor.packets_of(spec.tag):
            self.failures.append((label, "job record after the last beat", "record first"))

    def check_packets(self, specs):
        """Each job that runs sends exactly its packet, and a rejected job sends nothing."""
        for spec in specs:
            label = f"encode A={spec.a} E={spec.e} mode {spec.mode} tag {spec.tag:#x}"
            packets = self.monitor.packets_of(spec.tag)
            if spec.bits is None or spec.expect_status:
                if packets:
                    self.failures.append((label, "no codeword packet", f"{len(packets)} packets"))
                continue
            if len(packets) != 1:
                self.failures.append((label, "one codeword packet", f"{len(packets)} packets"))
                continue
            reason = encoder.check_packet(packets[0], spec.bits, spec.tag)
            if reason:
                self.failures.append((label, "packet of the model's bits", reason))

    def check_ring_order(self, ring, specs):
        closed, _ = self.monitor.packets()
        tags = [spec.tag for spec in specs if spec.bits is not None and not spec.expect_status]
        seen = [p[0][3] & 0xFFFF for p in closed if p[0][3] & 0xFFFF in tags]
        if seen != tags:
            self.failures.append((f"ring {ring} packets", f"dispatch order {tags}", seen))


# MIXED TRAFFIC
@pyuvm.test()
class test_top_encode_mixed(EncodeTest):
    """Encode jobs on both rings among decode jobs; records and packets in ring order."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(8)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        llrs = occasion_llrs(setup.region, [(cands[1], self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        decode = self.spec(setup, 0, cands)
        decode.predict(llrs)
        urgent = [self.encode_spec(19, 300, bit_interleave=1), decode,
                  self.encode_spec(12, 32)]
        normal = [self.encode_spec(40, 864, mode=encoder.LOOPBACK, rnti=RNTI),
                  self.encode_spec(100, 400),
                  self.encode_spec(64, 216, mode=encoder.LOOPBACK, rnti=0xFFFF)]
        for spec in urgent:
            if isinstance(spec, EncodeSpec):
                self.post_encode(0, spec)
            else:
                bench.post(0, spec)
        for spec in normal:
            self.post_encode(1, spec)
        await bench.doorbell(1)
        await bench.doorbell(0)
        cocotb.start_soon(bench.stream(0, 0, llrs))
        jobs = [(0, spec) for spec in urgent] + [(1, spec) for spec in normal]
        check = CheckJobsSequence("check", bench, jobs, self.failures, LIMIT)
        await check.start()
        for ring, spec in jobs:
            if isinstance(spec, EncodeSpec):
                self.check_encode_record(spec, check.records[(ring, spec.seq)], fields=False)
        encodes = [spec for _, spec in jobs if isinstance(spec, EncodeSpec)]
        self.check_packets(encodes)
        self.check_ring_order(0, [s for s in urgent if isinstance(s, EncodeSpec)])
        self.check_ring_order(1, normal)
        self.figures["encode_jobs"] = len(encodes)


# LOOPBACK
@pyuvm.test()
class test_top_encode_loopback(EncodeTest):
    """A DCI encoded by the block is mapped to LLRs, streamed back in and decoded."""

    async def body(self):
        bench = self.bench
        region = Region(16, duration=2, interleaved=True, bundle_size=2, interleaver_size=2,
                        shift_index=3)
        setup = (await self.regions({0: region}, ring_mask(NORMAL)))[0]
        target = Candidate(4, 4)
        spec = self.encode_spec(40, target.e, mode=encoder.LOOPBACK, rnti=RNTI)
        self.post_encode(1, spec)
        await bench.doorbell(1)
        packet = await self.wait_packet(spec.tag)
        for record in await self.records(1, [spec]):
            self.check_encode_record(spec, record)
        self.check_packets([spec])
        if packet is None:
            self.failures.append(("loopback encode", "a codeword packet", "none"))
            return
        bits = []
        for data, _, _, _ in packet:
            bits += [(data >> j) & 1 for j in range(64)]
        bits = np.array(bits[:target.e])
        llrs8 = np.where(bits == 0, STRONG_LLR, -STRONG_LLR)
        cce_llrs = occasion_llrs(setup.region, [], self.rng)
        model.stimulus.candidate_streams(setup.region, target.start_cce, target.aggregation,
                                         llrs8, cce_llrs)
        decode = self.spec(setup, 0, [target, Candidate(8, 4)], sizes=(40,))
        await self.occasion([(1, decode)], 0, 0, cce_llrs)
        want = decode.records[0]
        if not want.detected or list(want.payload) != list(spec.payload):
            self.failures.append(("loopback, model decode", "detected, encoded payload",
                                  f"detected {want.detected}"))
        seen = bench.candidate_records(decode)[0]
        if not (seen[1] & 1) or seen[16:21] != encoder.payload_bytes(spec.payload):
            self.failures.append(("loopback, block decode", encoder.payload_bytes(
                spec.payload).hex(), f"word 0 {seen[0:4].hex()} payload {seen[16:21].hex()}"))


# ENGINE SOFT RESET
@pyuvm.test()
class test_top_encode_engine_reset(EncodeTest):
    """Engine soft reset mid-packet with tready low closes the packet; a new job runs clean."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        long_job = self.encode_spec(50, 4000)
        self.post_encode(1, long_job)
        await bench.doorbell(1)
        for _ in range(ENCODE_LIMIT):
            await RisingEdge(dut.clk_i)
            if sum(b[4] & 0xFFFF == long_job.tag for b in self.monitor.beats) >= 3:
                break
        else:
            self.failures.append(("long encode job", "three beats sent", "fewer"))
        self.ready.hold = True
        await ClockCycles(dut.clk_i, 8)
        if not int(dut.m_axis_cw_tvalid.value):
            self.failures.append(("mid-packet", "a beat waiting on tready", "tvalid low"))
        await bench.regs.write_fields("ENGINE_RESET", START=1)
        for _ in range(200):
            if not await bench.regs.read_field("STATUS", "ENGINE_RESET_BUSY"):
                break
        else:
            self.failures.append(("ENGINE_RESET.START", "busy clears", "still busy"))
        self.ready.hold = False
        long_job.expect_status = code("ENGINE_RESET")
        for record in await self.records(1, [long_job]):
            check_job(bench, long_job, record, self.failures)
        packet = await self.wait_packet(long_job.tag, 2000)
        if packet is None:
            self.failures.append(("packet cut by the engine reset", "closed with tlast",
                                  "still open"))
        else:
            if packet[-1] != encoder.abort_beat(long_job.tag):
                self.failures.append(("packet cut by the engine reset", "abort beat last",
                                      packet[-1]))
            reason = encoder.check_packet(packet, long_job.bits, long_job.tag, may_abort=True)
            if reason:
                self.failures.append(("packet cut by the engine reset", "prefix of the stream",
                                      reason))
        await bench.wait_buffer_init()
        fresh = self.encode_spec(19, 300, bit_interleave=1)
        self.post_encode(1, fresh)
        await bench.doorbell(1)
        for record in await self.records(1, [fresh]):
            self.check_encode_record(fresh, record)
        await self.wait_packet(fresh.tag)
        self.check_packets([fresh])
        self.figures["beats_before_reset"] = len(packet) - 1 if packet else None


# ABORT WITH A PAYLOAD READ OUTSTANDING
@pyuvm.test()
class test_top_encode_abort_slow_read(EncodeTest):
    """Ring abort while the payload read waits on slow memory; its data never feeds a job."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        held = self.encode_spec(40, 200)
        bench.ram.slow_reads(held.payload_addr, 16, 3000)
        reads = []
        watcher = cocotb.start_soon(self._watch_reads(reads))
        self.post_encode(1, held)
        await bench.doorbell(1)
        for _ in range(ENCODE_LIMIT):
            await RisingEdge(dut.clk_i)
            if held.payload_addr in reads:
                break
        else:
            self.failures.append(("held encode job", "payload read issued", "never"))
        await ClockCycles(dut.clk_i, 20)
        await bench.regs.write_fields("RING_CTRL", ring=1, ABORT=1)
        held.expect_status = code("JOB_ABORTED")
        for record in await self.records(1, [held]):
            check_job(bench, held, record, self.failures)
        for _ in range(200):
            if not await bench.regs.read("RING_CTRL", ring=1) & 0x3:
                break
        await bench.regs.write_fields("RING_CTRL", ring=1, ENABLE=1)
        fresh = self.encode_spec(40, 200)
        self.post_encode(1, fresh)
        await bench.doorbell(1)
        for record in await self.records(1, [fresh]):
            self.check_encode_record(fresh, record)
        await self.wait_packet(fresh.tag)
        watcher.cancel()
        if self.monitor.packets_of(held.tag):
            self.failures.append(("aborted before its payload arrived", "no packet",
                                  self.monitor.packets_of(held.tag)))
        held.bits = None
        self.check_packets([held, fresh])

    async def _watch_reads(self, reads):
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                reads.append(int(dut.m_axi_araddr.value))


# PAYLOAD READ ERROR
@pyuvm.test()
class test_top_encode_payload_error(EncodeTest):
    """SLVERR on the payload read: PAYLOAD_READ_ERROR, a log entry, no packet, then a good job."""

    async def body(self):
        bench = self.bench
        code = bench.map.code
        bad = self.encode_spec(100, 400)
        bench.ram.fail_reads(bad.payload_addr, 16, times=1)
        good = self.encode_spec(100, 400)
        bad.expect_status = code("PAYLOAD_READ_ERROR")
        bad.info_mask = 0
        self.post_encode(1, bad)
        self.post_encode(1, good)
        await bench.doorbell(1)
        for spec, record in zip((bad, good), await self.records(1, [bad, good])):
            self.check_encode_record(spec, record)
        await self.wait_packet(good.tag)
        bad.bits = None
        self.check_packets([bad, good])
        logged = []
        for _ in range(await bench.regs.read_field("ERRLOG_STATUS", "COUNT")):
            word = await bench.regs.read("ERRLOG_CODE")
            info = await bench.regs.read("ERRLOG_INFO")
            logged.append((bench.map.decode("ERRLOG_CODE", word, "CODE"), info))
            await bench.regs.write("ERRLOG_POP", 1)
        want = (code("PAYLOAD_READ_ERROR"), bad.payload_addr & 0xFFFFFFFF)
        if want not in logged:
            self.failures.append(("payload read error log", want, logged))


# DESCRIPTOR REJECTIONS
@pyuvm.test()
class test_top_encode_rejections(EncodeTest):
    """Every rejection code of the encode descriptor, in ring order, then a good job."""

    async def body(self):
        bench = self.bench
        aligned = bench.allocate(256, 16)
        cases = [
            dict(a=11, e=200), dict(a=1013, e=2000), dict(a=141, e=864, mode=encoder.LOOPBACK),
            dict(a=40, e=0), dict(a=40, e=8193),
            dict(a=40, e=432, mode=encoder.LOOPBACK, bit_interleave=1),
            dict(a=360, e=1088), dict(a=1012, e=8192),
            dict(a=40, e=200, payload_addr=aligned + 8),
            dict(a=40, e=200, payload_addr=1 << 40),
            dict(a=200, e=432, payload_addr=(1 << 40) - 16),
            dict(a=12, e=20), dict(a=19, e=27), dict(a=20, e=30),
            dict(a=40, e=63, mode=encoder.LOOPBACK),
            dict(a=11, e=0, payload_addr=aligned + 4),
            dict(a=40, e=0, mode=encoder.LOOPBACK, bit_interleave=1),
            dict(a=360, e=1088, payload_addr=aligned + 8),
            dict(a=12, e=20, payload_addr=aligned + 8),
            dict(a=40, e=432, opcode=0x03),
            dict(a=200, e=2000), dict(a=64, e=600),
            dict(a=12, e=21), dict(a=20, e=31), dict(a=40, e=64, mode=encoder.LOOPBACK),
        ]
        specs = []
        for fields in cases:
            fields = dict(fields)
            opcode = fields.pop("opcode", encoder.OPCODE_ENCODE)
            specs.append(self.encode_spec(opcode=opcode, **fields))
        names = {spec.rejection[0] for spec in specs if spec.rejection}
        wanted = {"BAD_OPCODE", "BAD_PAYLOAD_SIZE", "BAD_E", "BAD_ENC_CONFIG", "BAD_SEGMENTATION",
                  "BAD_ALIGNMENT", "BAD_ADDRESS", "BAD_K_E"}
        if self.build.n_max_log2 < 10:
            wanted.add("BAD_N")
        if not wanted <= names:
            self.failures.append(("rejection cases", sorted(wanted), sorted(names)))
        for start in range(0, len(specs), 6):
            batch = specs[start:start + 6]
            for spec in batch:
                self.post_encode(1, spec)
            await bench.doorbell(1)
            for spec, record in zip(batch, await self.records(1, batch)):
                self.check_encode_record(spec, record)
        good = [s for s in specs if not s.expect_status]
        for spec in good:
            await self.wait_packet(spec.tag)
        self.check_packets(specs)
        self.figures["rejections"] = sum(1 for s in specs if s.expect_status)
        self.figures["codes"] = sorted(names)


# FIRST CYCLE AFTER RESET
@pyuvm.test()
class test_top_encode_first_cycle(EncodeTest):
    """Ring set-up held from the release of rst_ni, then an encode job at once."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 4)
        bench.rings = {}
        early = []
        # A codeword beat counts whether or not tready is high.
        pairs = [("s_axil_awvalid", "s_axil_awready"), ("s_axil_wvalid", "s_axil_wready"),
                 ("s_axil_arvalid", "s_axil_arready"), ("m_axis_cw_tvalid", "m_axis_cw_tvalid")]
        watcher = cocotb.start_soon(self._watch_early(early, pairs))
        setup = cocotb.start_soon(bench.setup_ring(0))
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await setup
        watcher.cancel()
        if early:
            self.failures.append(("transfers while rst_ni low", "none", early[:4]))
        if self.monitor.beats:
            self.failures.append(("m_axis_cw after rst_ni", "idle", self.monitor.beats[:2]))
        spec = self.encode_spec(30, 100, bit_interleave=1)
        self.post_encode(0, spec)
        await bench.doorbell(0)
        for record in await self.records(0, [spec]):
            self.check_encode_record(spec, record)
        await self.wait_packet(spec.tag)
        self.check_packets([spec])


# RECORD HELD BEHIND A DECODE JOB
class HeldRecordTest(EncodeTest):
    """An encode job whose packet has gone out while its record waits for an earlier decode
    job of its ring, which waits for LLRs that never come. The ring is then cut off by
    cut_off(), and both records must carry its status with INFO 0."""

    status = None

    async def cut_off(self):
        raise NotImplementedError

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(8)}, ring_mask(NORMAL)))[0]
        decode = self.spec(setup, 0, [Candidate(0, 4)])
        bench.post(1, decode)
        encode = self.encode_spec(19, 300, bit_interleave=1)
        self.post_encode(1, encode)
        await bench.doorbell(1)
        packet = await self.wait_packet(encode.tag)
        if packet is None:
            self.failures.append(("encode behind a waiting decode job", "its packet sent",
                                  "none"))
            return
        reason = encoder.check_packet(packet, encode.bits, encode.tag)
        if reason:
            self.failures.append(("encode behind a waiting decode job",
                                  "packet of the model's bits", reason))
        await ClockCycles(dut.clk_i, 300)
        if int(dut.irq_o.value) >> 1 & 1:
            self.failures.append(("decode job without LLRs", "no record yet", "irq_o[1] set"))
        await self.cut_off()
        for spec in (decode, encode):
            spec.expect_status = bench.map.code(self.status)
            spec.expect_info = 0
        for spec, record in zip((decode, encode), await self.records(1, [decode, encode])):
            check_job(bench, spec, record, self.failures)
        if len(self.monitor.packets_of(encode.tag)) != 1:
            self.failures.append(("encode behind a waiting decode job", "one packet",
                                  f"{len(self.monitor.packets_of(encode.tag))} packets"))


@pyuvm.test()
class test_top_encode_abort_held_record(HeldRecordTest):
    """Ring abort after the packet of an encode job whose record is still held."""

    status = "JOB_ABORTED"

    async def cut_off(self):
        await self.bench.regs.write_fields("RING_CTRL", ring=1, ABORT=1)


@pyuvm.test()
class test_top_encode_reset_held_record(HeldRecordTest):
    """Engine soft reset after the packet of an encode job whose record is still held."""

    status = "ENGINE_RESET"

    async def cut_off(self):
        bench = self.bench
        await bench.regs.write_fields("ENGINE_RESET", START=1)
        for _ in range(200):
            if not await bench.regs.read_field("STATUS", "ENGINE_RESET_BUSY"):
                return
        self.failures.append(("ENGINE_RESET.START", "busy clears", "still busy"))
