import os
import zlib

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from pyuvm import uvm_test

from gsk_tb import model
from gsk_tb.clock import power_on_reset, start_clock
from gsk_tb.pkg import build as get_build
from gsk_tb.runner import write_figures
from gsk_tb.top_env import (BOTH_RINGS, NORMAL, URGENT, CheckJobsSequence, DecodeSpec,
                            EncodeSpec, PostJobsSequence, ProgramRegionsSequence,
                            StreamOccasionSequence, TopBench, check_job, decode_descriptor,
                            encode_descriptor, find_cores, masked_record, occasion_llrs,
                            ring_mask)

Candidate = model.blind.Candidate
Region = model.coreset.Region
LONG = os.environ.get("GSK_LONG", "0") == "1"
RNTI = 0x4A3C
LATENCY_TARGET = {"large": 900, "small": 1500}
BUSY_TARGET = 0.85
LIMIT = int(os.environ.get("GSK_TOP_LIMIT", "2000000"))
FULL_ES_N0 = 20.0


def blind_set():
    """The mixed 64-candidate blind set over a 64-CCE region: 24 AL1, 16 AL2, 12 AL4, 8 AL8
    and 4 AL16 candidates."""
    return ([Candidate(i, 1) for i in range(24)] + [Candidate(2 * i, 2) for i in range(16)]
            + [Candidate(4 * i, 4) for i in range(12)] + [Candidate(8 * i, 8) for i in range(8)]
            + [Candidate(16 * i, 16) for i in range(4)])


def recommended():
    """LIMIT_ENABLE, BASE_FACTOR, SLOPE_FACTOR and GATE_FACTOR of the recommended setting, one
    for every level, code length and payload size."""
    setting = model.bler_setting()
    return dict(limit_enable=True, base_factor=setting["limit"].base_factor,
                slope_factor=setting["limit"].slope_factor, gate_factor=setting["gate_factor"])


class TopTest(uvm_test):
    """Base: clock, bench, reset with both rings up; failures are checked at the end.

    Backpressure is on every AXI4 channel, the codeword sink and the LLR source, except in
    the tests that measure cycles or need a full stream.
    """

    backpressure = True
    ring_log2 = 4

    def build_phase(self):
        dut = cocotb.top
        cocotb.start_soon(power_on_reset(dut))
        start_clock(dut)
        self.build = get_build(os.environ.get("GSK_BUILD", "large"))
        self.bench = TopBench(dut, self.build)
        if self.backpressure:
            self.bench.backpressure(True, seed=zlib.crc32(type(self).__name__.encode()))
        self.failures = []
        self.figures = {"build": self.build.name}
        self.rng = np.random.default_rng(zlib.crc32(type(self).__name__.encode()))
        self.tag = 0x100

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.bench.bring_up(log2=self.ring_log2)
            await self.body()
        except Exception as error:  # noqa: BLE001 (recorded and raised in check_phase)
            self.failures.append((type(self).__name__, "test body completes", repr(error)))
        finally:
            self.drop_objection()

    def check_phase(self):
        write_figures(self.figures)
        for stimulus, expected, seen in self.failures:
            self.logger.error(f"FAIL stimulus: {stimulus} | expected: {expected} | seen: {seen}")
        assert not self.failures, f"{len(self.failures)} failing checks"

    # HELPERS
    EARLY_PAIRS = [("s_axil_arvalid", "s_axil_arready"), ("s_axil_awvalid", "s_axil_awready"),
                   ("s_axil_wvalid", "s_axil_wready"), ("s_axis_llr_tvalid", "s_axis_llr_tready")]

    async def _watch_early(self, early, pairs=EARLY_PAIRS):
        """Records every handshake of the given (valid, ready) pairs seen while rst_ni is low."""
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.rst_ni.value):
                continue
            for valid, ready in pairs:
                if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
                    early.append(valid)

    def next_tag(self):
        self.tag += 1
        return self.tag

    def spec(self, region, occasion, candidates, sizes=(40,), rnti=(RNTI,), **kwargs):
        kwargs.setdefault("list_size", self.build.num_paths)
        return DecodeSpec(region, occasion, list(candidates), list(sizes), list(rnti),
                          tag=self.next_tag(), **kwargs)

    def closing(self, region, occasion):
        """A closing job with no candidate, for a ring of the mask that has no other job of
        the occasion."""
        return self.spec(region, occasion, [], last_of_occasion=True)

    def payload(self, a):
        return self.rng.integers(0, 2, a)

    async def regions(self, regions, rings=BOTH_RINGS):
        await ProgramRegionsSequence("regions", self.bench, regions, rings).start()
        return {index: self.bench.regions[index] for index in regions}

    async def occasion(self, jobs, region_index, occasion, cce_llrs):
        """Predict, post, stream, collect and compare one occasion's jobs."""
        for _, spec in jobs:
            spec.predict(cce_llrs)
        stream = StreamOccasionSequence("stream", self.bench, region_index, occasion, cce_llrs)
        await PostJobsSequence("post", self.bench, jobs).start()
        cocotb.start_soon(stream.start())
        check = CheckJobsSequence("check", self.bench, jobs, self.failures, LIMIT)
        await check.start()
        return check.records


# ONE CANDIDATE, CODE SIZES, LIST SIZES, RNTIS
@pyuvm.test()
class test_top_aggregation_levels(TopTest):
    """One candidate at each aggregation level, one occasion each."""

    async def body(self):
        setup = (await self.regions({0: Region(16)}, ring_mask(NORMAL)))[0]
        for occasion, level in enumerate((1, 2, 4, 8, 16)):
            a = 40 if level > 1 else 12
            cand = Candidate(0, level)
            llrs = occasion_llrs(setup.region, [(cand, self.payload(a), RNTI, 8.0, 9)], self.rng)
            spec = self.spec(setup, occasion, [cand], sizes=(a,))
            await self.occasion([(1, spec)], 0, occasion, llrs)
            if not spec.records[0].detected:
                self.failures.append((f"AL{level}", "model detects a clean candidate",
                                      "model miss"))


@pyuvm.test()
class test_top_coreset_mappings(TopTest):
    """Candidates in 1-, 2- and 3-symbol regions, interleaved and not."""

    async def body(self):
        regions = {0: Region(12, duration=2, base_slot=0),
                   1: Region(12, duration=3, interleaved=True, bundle_size=3,
                             interleaver_size=2, shift_index=5, base_slot=12),
                   2: Region(16, duration=1, interleaved=True, bundle_size=2,
                             interleaver_size=6, shift_index=3, base_slot=24),
                   3: Region(16, duration=2, interleaved=True, bundle_size=6,
                             interleaver_size=2, shift_index=1, base_slot=40)}
        setups = await self.regions(regions, ring_mask(URGENT))
        for index, setup in setups.items():
            cands = [Candidate(0, 2), Candidate(4, 4), Candidate(8, 4)]
            sent = [(cands[0], self.payload(40), RNTI, 6.0, 9), (cands[1], self.payload(40), RNTI,
                                                                 6.0, 9)]
            llrs = occasion_llrs(setup.region, sent, self.rng)
            await self.occasion([(0, self.spec(setup, 0, cands))], index, 0, llrs)


@pyuvm.test()
class test_top_largest_n(TopTest):
    """The build's largest code: N=1,024 (n_max 10, AL16, A=140) or N=512."""

    async def body(self):
        setup = (await self.regions({0: Region(16)}, ring_mask(URGENT)))[0]
        n_max_log2 = self.build.n_max_log2
        plan = model.dci_plan(140, 1728, n_max_log2)
        if plan.n != self.build.n_max:
            self.failures.append(("A=140 AL16", f"N={self.build.n_max}", f"N={plan.n}"))
        cand = Candidate(0, 16)
        llrs = occasion_llrs(setup.region, [(cand, self.payload(140), RNTI, 4.0, n_max_log2)],
                             self.rng)
        spec = self.spec(setup, 0, [cand], sizes=(140,), n_max_log2=n_max_log2)
        await self.occasion([(0, spec)], 0, 0, llrs)
        self.figures["largest_n"] = plan.n


@pyuvm.test()
class test_top_list_sizes(TopTest):
    """Every list size up to the build's L, one occasion each."""

    async def body(self):
        setup = (await self.regions({0: Region(8)}, ring_mask(NORMAL)))[0]
        sizes = [s for s in (1, 2, 4, 8) if s <= self.build.num_paths]
        for occasion, size in enumerate(sizes):
            cands = [Candidate(0, 4), Candidate(4, 4)]
            llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 1.5, 9)],
                                 self.rng)
            spec = self.spec(setup, occasion, cands, list_size=size)
            await self.occasion([(1, spec)], 0, occasion, llrs)


@pyuvm.test()
class test_top_rntis(TopTest):
    """Four RNTIs, a sparse RNTI mask, and payload sizes searched in order.

    The region is carried by both rings, so the ring without a job of an occasion closes its
    part with a job that has no candidate.
    """

    async def body(self):
        setup = (await self.regions({0: Region(16)}))[0]
        rntis = (0x0001, 0x4A3C, 0xFFFE, 0x8000)
        cands = [Candidate(0, 4), Candidate(4, 2), Candidate(8, 4), Candidate(12, 4)]
        sent = [(cands[0], self.payload(40), rntis[2], 8.0, 9),
                (cands[1], self.payload(24), rntis[3], 8.0, 9),
                (cands[3], self.payload(40), 0x1111, 8.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        spec = self.spec(setup, 0, cands, sizes=(24, 40), rnti=rntis, **recommended())
        await self.occasion([(URGENT, spec), (NORMAL, self.closing(setup, 0))], 0, 0, llrs)
        sparse = self.spec(setup, 1, cands, sizes=(40, 24), rnti=rntis, rnti_valid=0b1010)
        llrs = occasion_llrs(setup.region, sent, self.rng)
        await self.occasion([(NORMAL, sparse), (URGENT, self.closing(setup, 1))], 0, 1, llrs)


# ILLEGAL DESCRIPTORS
@pyuvm.test()
class test_top_illegal_descriptors(TopTest):
    """Each illegal field gives its error record, in ring order, then a good job runs."""

    async def body(self):
        bench = self.bench
        code = bench.map.code
        setup = (await self.regions({0: Region(16)}, ring_mask(NORMAL)))[0]
        cands = [Candidate(0, 4)]
        small = self.build.name == "small"
        cases = [
            ("opcode 7", dict(opcode=7), "BAD_OPCODE", 0),
            ("region 3 unprogrammed", dict(overrides=dict(REGION=3)), "BAD_REGION", 1),
            ("CAND_COUNT 0", dict(overrides=dict(CAND_COUNT=0)), "BAD_CAND_COUNT", 1),
            ("CAND_COUNT 65", dict(overrides=dict(CAND_COUNT=65)), "BAD_CAND_COUNT", 1),
            ("SIZE_COUNT 0", dict(overrides=dict(SIZE_COUNT=0)), "BAD_SIZE_COUNT", 1),
            ("SIZE_COUNT 5", dict(overrides=dict(SIZE_COUNT=5)), "BAD_SIZE_COUNT", 1),
            ("A 11", dict(sizes=[11]), "BAD_PAYLOAD_SIZE", 4),
            ("A 141", dict(sizes=[141]), "BAD_PAYLOAD_SIZE", 4),
            ("N_MAX 8", dict(overrides=dict(N_MAX=8)), "BAD_N_MAX", 2),
            ("LIST_SIZE 3", dict(list_size=3), "BAD_LIST_SIZE", 2),
            ("LIST_SIZE 0", dict(list_size=0), "BAD_LIST_SIZE", 2),
            ("RNTI_VALID 0", dict(rnti_valid=0), "BAD_RNTI_MASK", 2),
            ("TABLE_ADDR 8-byte aligned", dict(table_addr=0x0020_0008), "BAD_ALIGNMENT", 8),
            ("RESULT_ADDR 32-byte aligned", dict(result_addr=0x0020_0020), "BAD_ALIGNMENT", 10),
            ("TABLE_ADDR above 2^40", dict(overrides=dict(TABLE_ADDR=1 << 40)), "BAD_ADDRESS",
             None),
            ("result area past 2^40", dict(overrides=dict(RESULT_ADDR=(1 << 40) - 64),
                                           cands=[Candidate(0, 4), Candidate(4, 4)]),
             "BAD_ADDRESS", None),
            ("CAND_COUNT 0 and LIST_SIZE 3", dict(overrides=dict(CAND_COUNT=0), list_size=3),
             "BAD_CAND_COUNT", 1),
        ]
        if small:
            cases.append(("N_MAX 10 on N_MAX 512", dict(n_max_log2=10), "BAD_N_MAX", 2))
            cases.append(("LIST_SIZE 8 above L", dict(list_size=8), "BAD_LIST_SIZE", 2))
        table_cases = [
            ("AGG_LEVEL 3", [Candidate(0, 4), Candidate(0, 3)], "BAD_AGG_LEVEL", 1),
            ("START_CCE 16 past the region", [Candidate(16, 1)], "BAD_CCE_RANGE", 0),
            ("START_CCE 2 at AL4", [Candidate(0, 1), Candidate(4, 4), Candidate(2, 4)],
             "BAD_CCE_ALIGN", 2),
            ("K 124 above E 108", [Candidate(0, 1)], "BAD_K_E", None),
        ]
        jobs = []
        for label, fields, name, word in cases:
            kwargs = dict(fields)
            sizes = kwargs.pop("sizes", [40])
            table = kwargs.pop("cands", cands)
            spec = self.spec(setup, 0, table, sizes=sizes, last_of_occasion=False, **kwargs)
            spec.expect_status = code(name)
            spec.expect_info = word or 0
            spec.info_mask = 0xFF if word is not None else 0
            spec.label = label
            jobs.append(spec)
        for label, table, name, index in table_cases:
            sizes = [100] if name == "BAD_K_E" else [40]
            spec = self.spec(setup, 0, table, sizes=sizes, last_of_occasion=False)
            spec.expect_status = code(name)
            spec.expect_info = (index or 0) << 8
            spec.info_mask = 0xFF00 if index is not None else 0
            spec.label = label
            jobs.append(spec)
        encodes = [
            ("encode E 0", EncodeSpec(40, 0), "BAD_E", 1),
            ("encode loopback with interleaving", EncodeSpec(40, 432, mode=1, bit_interleave=1),
             "BAD_ENC_CONFIG", 2),
            ("encode A 400 E 1200", EncodeSpec(400, 1200), "BAD_SEGMENTATION", 1),
            ("encode A 11", EncodeSpec(11, 200), "BAD_PAYLOAD_SIZE", 1),
        ]
        if small:
            encodes.append(("encode N 1024 on N_MAX 512", EncodeSpec(200, 2000), "BAD_N", None))
        for label, spec, name, word in encodes:
            spec.tag = self.next_tag()
            spec.payload_addr = bench.allocate(256, 16)
            spec.expect_status = code(name)
            spec.expect_info = word or 0
            spec.info_mask = 0xFF if word is not None else 0
            spec.label = label
            jobs.append(spec)
        read_error = self.spec(setup, 0, cands, last_of_occasion=False)
        read_error.expect_status = code("DESC_READ_ERROR")
        read_error.expect_tag = 0
        read_error.expect_opcode = 0
        read_error.info_mask = 0
        table_error = self.spec(setup, 0, cands, last_of_occasion=False)
        table_error.expect_status = code("TABLE_READ_ERROR")
        table_error.info_mask = 0
        good = self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)])
        ring = bench.rings[1]
        posted = []
        for spec in jobs + [read_error, table_error]:
            if isinstance(spec, EncodeSpec):
                descriptor = encode_descriptor(bench.map, spec)
            else:
                bench.place_decode(spec)
                descriptor = decode_descriptor(bench.map, spec)
            if spec is read_error:
                bench.ram.fail_reads(ring.desc_base + 64 * (ring.prod % ring.size), 64, times=1)
            if spec is table_error:
                bench.ram.fail_reads(spec.table_addr, 16, times=1)
            bench.post(1, spec, descriptor)
            posted.append(spec)
            if len(posted) % 8 == 0:
                await bench.doorbell(1)
                records = await bench.collect(1, 8, LIMIT)
                self._check(posted[-8:], records)
        remaining = len(posted) % 8
        await bench.doorbell(1)
        if remaining:
            self._check(posted[-remaining:], await bench.collect(1, remaining, LIMIT))
        llrs = occasion_llrs(setup.region, [(Candidate(0, 4), self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        await self.occasion([(1, good)], 0, 0, llrs)
        self.figures["error_cases"] = len(posted)

    def _check(self, specs, records):
        for spec, record in zip(specs, records):
            before = len(self.failures)
            check_job(self.bench, spec, record, self.failures)
            if len(self.failures) > before:
                stimulus, expected, seen = self.failures[-1]
                self.failures[-1] = (f"{spec.label}: {stimulus}", expected, seen)


# STREAM FAULTS
@pyuvm.test()
class test_top_malformed_cce(TopTest):
    """Malformed CCEs are drained and logged; good traffic behind them decodes."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(8)}, ring_mask(URGENT)))[0]
        good_llrs = occasion_llrs(setup.region, [(Candidate(0, 4), self.payload(40), RNTI, 8.0,
                                                  9)], self.rng)
        junk = self.rng.integers(-100, 100, 108)
        frames = [bench.cce_frame(0, 0, 0, junk, beats=6),
                  bench.cce_frame(0, 1, 0, junk, beats=8),
                  bench.cce_frame(0, 2, 0, junk, bad_keep_beat=2),
                  bench.cce_frame(0, 3, 0, junk, tag_change_beat=3),
                  bench.cce_frame(0, 8, 0, junk),
                  bench.cce_frame(2, 0, 0, junk)]
        for frame in frames:
            await bench.llr.send(frame)
        await bench.llr.wait()
        count = await bench.regs.read("CNT_MALFORMED_CCE")
        if count != len(frames):
            self.failures.append(("six malformed CCEs", f"CNT_MALFORMED_CCE {len(frames)}",
                                  f"{count}"))
        logged = []
        for _ in range(len(frames)):
            word = await bench.regs.read("ERRLOG_CODE")
            info = await bench.regs.read("ERRLOG_INFO")
            logged.append((bench.map.decode("ERRLOG_CODE", word, "CODE"), info & 0xFFFF))
            await bench.regs.write("ERRLOG_POP", 1)
        want = [(bench.map.code("MALFORMED_CCE"), bench.tuser(0, 0, 0)),
                (bench.map.code("MALFORMED_CCE"), bench.tuser(0, 1, 0)),
                (bench.map.code("MALFORMED_CCE"), bench.tuser(0, 2, 0)),
                (bench.map.code("MALFORMED_CCE"), bench.tuser(0, 3, 0)),
                (bench.map.code("MALFORMED_CCE"), bench.tuser(0, 8, 0)),
                (bench.map.code("MALFORMED_CCE"), bench.tuser(2, 0, 0))]
        if logged != want:
            self.failures.append(("error log after six malformed CCEs", want, logged))
        spec = self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)])
        await self.occasion([(0, spec)], 0, 0, good_llrs)


@pyuvm.test()
class test_top_stale_llrs(TopTest):
    """LLRs of a released occasion arriving late are discarded, not decoded as the next one."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(8)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        first = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 8.0, 9)],
                              self.rng)
        await self.occasion([(0, self.spec(setup, 0, cands))], 0, 0, first)
        await bench.stream(0, 0, first)
        stale = await bench.regs.read("CNT_STALE_CCE")
        if stale != len(first):
            self.failures.append(("occasion 0 resent after release", f"CNT_STALE_CCE {len(first)}",
                                  stale))
        second = occasion_llrs(setup.region, [(cands[1], self.payload(40), RNTI, 8.0, 9)],
                               self.rng)
        await self.occasion([(0, self.spec(setup, 1, cands))], 0, 1, second)


@pyuvm.test()
class test_top_back_to_back_occasions(TopTest):
    """Two occasions on one CORESET, jobs on both rings, an equal-key candidate in each.

    Each ring closes its own part of every occasion, so both jobs of an occasion are flagged
    LAST_OF_OCCASION (one flag per occasion no longer releases a region of both rings).
    """

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(16)}))[0]
        shared = Candidate(0, 4)
        occasions = []
        for occasion in (0, 1):
            sent = [(shared, self.payload(40), RNTI, 8.0, 9),
                    (Candidate(8, 2), self.payload(40), RNTI, 8.0, 9)]
            llrs = occasion_llrs(setup.region, sent, self.rng)
            urgent = self.spec(setup, occasion, [shared, Candidate(4, 4)])
            normal = self.spec(setup, occasion, [shared, Candidate(8, 2), Candidate(12, 4)])
            for spec in (urgent, normal):
                spec.predict(llrs)
            occasions.append((llrs, [(0, urgent), (1, normal)]))
        jobs = occasions[0][1] + occasions[1][1]
        await PostJobsSequence("post", bench, jobs).start()
        for occasion, (llrs, _) in enumerate(occasions):
            await StreamOccasionSequence("stream", bench, 0, occasion, llrs).start()
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()
        first = occasions[0][1][0][1].records[0]
        second = occasions[1][1][0][1].records[0]
        if not (first.detected and second.detected) or first.payload_int == second.payload_int:
            self.failures.append(("equal-key candidate", "two detected, different payloads",
                                  (first.detected, second.detected)))


@pyuvm.test()
class test_top_scrub_under_traffic(TopTest):
    """Scrubbing at the shortest interval never stalls a stream of full traffic."""

    backpressure = False

    async def body(self):
        bench = self.bench
        await bench.regs.write_fields("CTRL", SCRUB_ENABLE=1)
        await bench.regs.write("SCRUB_INTERVAL", 1)
        setup = (await self.regions({0: Region(32)}, ring_mask(URGENT)))[0]
        stalls = []
        for occasion in range(4 if LONG else 2):
            llrs = occasion_llrs(setup.region, [(Candidate(0, 8), self.payload(40), RNTI, 6.0, 9),
                                                (Candidate(16, 4), self.payload(40), RNTI, 6.0,
                                                 9)], self.rng)
            counter = cocotb.start_soon(self._count_stalls())
            await bench.stream(0, occasion, llrs)
            counter.cancel()
            stalls.append(self._stalls)
            spec = self.spec(setup, occasion, [Candidate(0, 8), Candidate(16, 4), Candidate(8, 8)])
            spec.predict(llrs)
            await PostJobsSequence("post", bench, [(0, spec)]).start()
            await CheckJobsSequence("check", bench, [(0, spec)], self.failures, LIMIT).start()
        if any(stalls):
            self.failures.append(("full stream with SCRUB_INTERVAL 1", "no stall cycle", stalls))
        corrected = await bench.regs.read("CNT_ECC_CORRECTED")
        self.figures.update(stall_cycles=stalls, ecc_corrected=corrected)

    async def _count_stalls(self):
        dut = cocotb.top
        self._stalls = 0
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s_axis_llr_tvalid.value) and not int(dut.s_axis_llr_tready.value):
                self._stalls += 1


# RESETS
@pyuvm.test()
class test_top_reset_mid_traffic(TopTest):
    """rst_ni in mid-decode: ports idle in reset, registers at reset values, then a clean run."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(16)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 8)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        spec = self.spec(setup, 0, cands)
        await PostJobsSequence("post", bench, [(0, spec)]).start()
        cocotb.start_soon(bench.stream(0, 0, llrs))
        await ClockCycles(dut.clk_i, 400)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        idle = {"s_axil_awready": 0, "s_axil_wready": 0, "s_axil_arready": 0,
                "s_axil_bvalid": 0, "s_axil_rvalid": 0, "m_axi_awvalid": 0, "m_axi_wvalid": 0,
                "m_axi_arvalid": 0, "m_axi_bready": 0, "m_axi_rready": 0,
                "s_axis_llr_tready": 0, "m_axis_cw_tvalid": 0, "irq_o": 0}
        for _ in range(16):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            seen = {name: int(getattr(dut, name).value) for name in idle}
            if seen != idle:
                self.failures.append(("rst_ni low", idle, seen))
                break
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        bench.rings = {}
        bench.llr.clear()
        await self._reset_values()
        await bench.wait_buffer_init()
        for ring in (0, 1):
            await bench.setup_ring(ring)
        setup = (await self.regions({0: Region(16)}, ring_mask(NORMAL)))[0]
        llrs = occasion_llrs(setup.region, [(cands[1], self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        await self.occasion([(1, self.spec(setup, 0, cands))], 0, 0, llrs)

    async def _reset_values(self):
        bench = self.bench
        regmap = bench.map
        build = self.build.name.upper()
        wanted = {"BUILD0": regmap.value(f"BUILD0_RESET_{build}"),
                  "BUILD1": regmap.value(f"BUILD1_RESET_{build}"),
                  "CTRL": regmap.value("CTRL_RESET"),
                  "IRQ_ENABLE": regmap.value("IRQ_ENABLE_RESET"),
                  "WATCHDOG_LIMIT": regmap.value("WATCHDOG_LIMIT_RESET"),
                  "SCRUB_INTERVAL": regmap.value("SCRUB_INTERVAL_RESET"),
                  "CNT_JOBS": 0, "CNT_CANDIDATES": 0}
        for name, value in wanted.items():
            seen = await bench.regs.read(name)
            if seen != value:
                self.failures.append((f"{name} after rst_ni", hex(value), hex(seen)))
        for ring in (0, 1):
            for name in ("DESC_PROD", "DESC_CONS", "CPL_PROD", "RING_CTRL", "NEXT_SEQ"):
                seen = await bench.regs.read(name, ring=ring)
                if seen:
                    self.failures.append((f"ring {ring} {name} after rst_ni", 0, hex(seen)))
        for region in range(4):
            seen = await bench.regs.read("OCCASION", region=region)
            if seen:
                self.failures.append((f"region {region} occasion after rst_ni", 0, seen))
            seen = await bench.regs.read("RINGS", region=region)
            if seen != regmap.value("REGION_RINGS_RESET"):
                self.failures.append((f"region {region} REGION_RINGS after rst_ni",
                                      hex(regmap.value("REGION_RINGS_RESET")), hex(seen)))


@pyuvm.test()
class test_top_first_cycle_access(TopTest):
    """Requests on every port waiting as rst_ni rises are served correctly and none early."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 4)
        bench.rings = {}
        setup_region = Region(8)
        llrs = occasion_llrs(setup_region, [(Candidate(0, 4), self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        for cce in sorted(llrs):
            await bench.llr.send(bench.cce_frame(0, cce, 0, llrs[cce]))
        read = cocotb.start_soon(bench.regs.read("BUILD0"))
        write = cocotb.start_soon(bench.regs.write("IRQ_ENABLE", 0x3))
        program = cocotb.start_soon(bench.setup_region(0, setup_region, ring_mask(URGENT)))
        early = []
        watcher = cocotb.start_soon(self._watch_early(early))
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        build0 = await read
        await write
        await program
        expected = bench.map.value(f"BUILD0_RESET_{self.build.name.upper()}")
        if build0 != expected:
            self.failures.append(("BUILD0 read held from the release", hex(expected),
                                  hex(build0)))
        if await bench.regs.read("IRQ_ENABLE") != 0x3:
            self.failures.append(("IRQ_ENABLE write held from the release", "0x3", "other"))
        first_beat = None
        for _ in range(self.build.buf_words + 200):
            await FallingEdge(dut.clk_i)
            if bench.llr_beats:
                first_beat = bench.llr_beats[0][0]
                break
        watcher.cancel()
        if early:
            self.failures.append(("transfers while rst_ni low", "none", early[:4]))
        if first_beat is None:
            self.failures.append(("LLR stream held from the release", "accepted after the zero "
                                  "fill", "never accepted"))
        self.figures["first_llr_beat_cycle"] = first_beat
        await bench.llr.wait()
        for ring in (0, 1):
            await bench.setup_ring(ring)
        setup = bench.regions[0]
        spec = self.spec(setup, 0, [Candidate(0, 4), Candidate(4, 4)])
        spec.predict(llrs)
        await PostJobsSequence("post", bench, [(0, spec)]).start()
        await CheckJobsSequence("check", bench, [(0, spec)], self.failures, LIMIT).start()


@pyuvm.test()
class test_top_engine_reset(TopTest):
    """Engine soft reset in mid-traffic: every accepted job gets exactly one record.

    The occasion counter stays out of the engine reset and advances by one at it, so the
    next occasion is occasion 1 (the counter no longer returns to 0). Each ring closes its
    own part of an occasion.
    """

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        setup = (await self.regions({0: Region(32)}))[0]
        cands = [Candidate(4 * i, 4) for i in range(8)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        jobs = [(0, self.spec(setup, 0, cands[:4], last_of_occasion=True)),
                (1, self.spec(setup, 0, cands[4:], last_of_occasion=False)),
                (1, self.spec(setup, 0, cands, last_of_occasion=True))]
        for _, spec in jobs:
            spec.predict(llrs)
        await PostJobsSequence("post", bench, jobs).start()
        await bench.stream(0, 0, llrs)
        cores = find_cores(dut)
        if len(cores) != self.build.num_cores:
            self.failures.append(("core handles", self.build.num_cores, len(cores)))
        for _ in range(20000):
            await RisingEdge(dut.clk_i)
            if cores and any(int(core.busy_o.value) for core in cores):
                break
        await ClockCycles(dut.clk_i, 50)
        await bench.regs.write_fields("ENGINE_RESET", START=1)
        for _ in range(200):
            if not await bench.regs.read_field("STATUS", "ENGINE_RESET_BUSY"):
                break
        else:
            self.failures.append(("ENGINE_RESET.START", "busy clears", "still busy"))
        allowed = {0, code("ENGINE_RESET")}
        reset_records = 0
        for ring in (0, 1):
            specs = [spec for r, spec in jobs if r == ring]
            records = await bench.collect(ring, len(specs), LIMIT)
            for spec, record in zip(specs, records):
                label = f"ring {ring} seq {spec.seq} under engine reset"
                reset_records += record["status"] == code("ENGINE_RESET")
                if record["seq"] != spec.seq or record["status"] not in allowed:
                    self.failures.append((label, f"seq {spec.seq} status in {allowed}",
                                          f"seq {record['seq']} status {record['status']:#x}"))
                elif record["status"] == 0:
                    check_job(bench, spec, record, self.failures)
        await ClockCycles(dut.clk_i, 2000)
        for ring in (0, 1):
            prod = await bench.regs.read("CPL_PROD", ring=ring)
            if prod % bench.rings[ring].size != bench.rings[ring].cpl_cons:
                self.failures.append((f"ring {ring} after engine reset", "no extra record",
                                      f"CPL_PROD {prod}"))
        await bench.wait_buffer_init()
        occasion = await bench.regs.read("OCCASION", region=0)
        if not reset_records:
            self.failures.append(("engine reset 50 cycles into the decode",
                                  "an ENGINE_RESET record", "every job completed"))
        elif occasion != 1:
            self.failures.append(("region 0 after an engine reset in occasion 0",
                                  "occasion 1", occasion))
        llrs = occasion_llrs(setup.region, [(cands[2], self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        await self.occasion([(1, self.spec(setup, 1, cands[:3])), (0, self.closing(setup, 1))],
                            0, 1, llrs)


@pyuvm.test()
class test_top_ring_abort(TopTest):
    """Abort of the urgent ring while both cores hold its tasks; the normal ring runs on."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        setups = await self.regions({0: Region(32), 1: Region(16, base_slot=32)},
                                    {0: ring_mask(URGENT), 1: ring_mask(NORMAL)})
        urgent_cands = [Candidate(i, 1) for i in range(16)] + [Candidate(16, 8), Candidate(24, 8)]
        normal_cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 8)]
        urgent_llrs = occasion_llrs(setups[0].region, [], self.rng)
        normal_llrs = occasion_llrs(setups[1].region, [(normal_cands[0], self.payload(40), RNTI,
                                                        6.0, 9)], self.rng)
        urgent = [(0, self.spec(setups[0], 0, urgent_cands, sizes=(12, 40),
                                last_of_occasion=(i == 1))) for i in range(2)]
        normal = [(1, self.spec(setups[1], 0, normal_cands))]
        for _, spec in urgent:
            spec.predict(urgent_llrs)
        normal[0][1].predict(normal_llrs)
        await bench.stream(0, 0, urgent_llrs)
        await bench.stream(1, 0, normal_llrs)
        await PostJobsSequence("post", bench, urgent + normal).start()
        cores = find_cores(dut)
        if len(cores) != self.build.num_cores:
            self.failures.append(("core handles", self.build.num_cores, len(cores)))
        both = False
        for _ in range(50000):
            await RisingEdge(dut.clk_i)
            if cores and all(int(core.busy_o.value) for core in cores):
                both = True
                break
        if not both:
            self.failures.append(("urgent ring work", "every core busy before the abort",
                                  "never"))
        await bench.regs.write_fields("RING_CTRL", ring=0, ABORT=1)
        records = await bench.collect(0, len(urgent), LIMIT)
        allowed = {0, code("JOB_ABORTED")}
        for (_, spec), record in zip(urgent, records):
            if record["seq"] != spec.seq or record["status"] not in allowed:
                self.failures.append((f"aborted ring seq {spec.seq}",
                                      f"seq {spec.seq} status in {allowed}",
                                      f"seq {record['seq']} status {record['status']:#x}"))
        aborted = sum(r["status"] == code("JOB_ABORTED") for r in records)
        if not aborted:
            self.failures.append(("abort with tasks running", "at least one ABORTED record",
                                  "none"))
        for _ in range(200):
            control = await bench.regs.read("RING_CTRL", ring=0)
            if not control & 0x3:
                break
        status = await bench.regs.read_field("RING_STATUS", "ABORTED", ring=0)
        if control & 0x3 or not status:
            self.failures.append(("ring 0 after abort", "ENABLE 0, ABORT 0, ABORTED 1",
                                  f"RING_CTRL {control:#x} ABORTED {status}"))
        await CheckJobsSequence("check", bench, normal, self.failures, LIMIT).start()
        self.figures["aborted_records"] = int(aborted)
        await bench.regs.write_fields("RING_CTRL", ring=0, ENABLE=1)
        occasion = await bench.regs.read("OCCASION", region=0)
        llrs = occasion_llrs(setups[0].region, [(Candidate(0, 4), self.payload(40), RNTI, 6.0,
                                                 9)], self.rng)
        await self.occasion([(0, self.spec(setups[0], occasion, [Candidate(0, 4)]))], 0,
                            occasion, llrs)


# RECORD WRITE ERRORS
@pyuvm.test()
class test_top_record_write_errors(TopTest):
    """SLVERR on a candidate record and on a job record.

    The region is carried by both rings, so the normal ring closes occasion 0 with a job that
    has no candidate before its own job of occasion 1.
    """

    async def body(self):
        bench = self.bench
        code = bench.map.code
        setup = (await self.regions({0: Region(16)}))[0]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        spec = self.spec(setup, 0, cands)
        spec.predict(llrs)
        bench.place_decode(spec)
        bench.ram.fail_writes(spec.result_addr + 64, 64, times=1)
        bench.post(0, spec, decode_descriptor(bench.map, spec))
        await bench.doorbell(0)
        closing = self.closing(setup, 0)
        closing.predict(llrs)
        await PostJobsSequence("closing", bench, [(1, closing)]).start()
        await bench.stream(0, 0, llrs)
        await CheckJobsSequence("closing", bench, [(1, closing)], self.failures, LIMIT).start()
        record = (await bench.collect(0, 1, LIMIT))[0]
        expected = dict(seq=spec.seq, status=code("CAND_WRITE_ERROR"), failed_writes=1,
                        cand_records=1)
        seen = {key: record[key] for key in expected}
        if seen != expected:
            self.failures.append(("SLVERR on candidate record 1", expected, seen))
        first = bench.read_mem(spec.result_addr, 64)
        if masked_record(first) != spec.records[0].to_bytes():
            self.failures.append(("candidate record 0 beside the failed one",
                                  spec.records[0].to_bytes().hex(), masked_record(first).hex()))

        ring = bench.rings[1]
        spec = self.spec(setup, 1, cands)
        llrs = occasion_llrs(setup.region, [(cands[1], self.payload(40), RNTI, 8.0, 9)],
                             self.rng)
        spec.predict(llrs)
        slot = ring.cpl_base + 64 * (ring.cpl_cons % ring.size)
        bench.ram.fail_writes(slot, 64, times=1)
        bench.post(1, spec)
        await bench.doorbell(1)
        await bench.stream(0, 1, llrs)
        try:
            await bench.wait_irq(1, LIMIT)
        except TimeoutError:
            self.failures.append(("SLVERR on a job record", "irq_o[1] raised", "no interrupt"))
            return
        await ClockCycles(cocotb.top.clk_i, 20)
        prod = await bench.regs.read("CPL_PROD", ring=1)
        status = await bench.regs.read("RING_STATUS", ring=1)
        fatal = bench.map.decode("RING_STATUS", status, "FATAL")
        control = await bench.regs.read("RING_CTRL", ring=1)
        log_code = await bench.regs.read("ERRLOG_CODE")
        want = dict(cpl_prod=ring.cpl_cons, fatal=1, enable=0,
                    log_code=code("JOB_WRITE_ERROR"), seq_valid=1, seq=spec.seq, log_ring=1)
        seen = dict(cpl_prod=prod, fatal=fatal, enable=control & 1,
                    log_code=bench.map.decode("ERRLOG_CODE", log_code, "CODE"),
                    seq_valid=bench.map.decode("ERRLOG_CODE", log_code, "SEQ_VALID"),
                    seq=bench.map.decode("ERRLOG_CODE", log_code, "SEQ"),
                    log_ring=bench.map.decode("ERRLOG_CODE", log_code, "RING"))
        if seen != want:
            self.failures.append(("SLVERR on a job record", want, seen))


# MEASUREMENTS
@pyuvm.test()
class test_top_latency(TopTest):
    """LLRs ready to payload for the target code on an idle block."""

    backpressure = False

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(8)}, ring_mask(URGENT)))[0]
        target = LATENCY_TARGET[self.build.name]
        latencies = []
        for occasion in range(3):
            cand = Candidate(0, 4)
            llrs = occasion_llrs(setup.region, [(cand, self.payload(40), RNTI, 8.0, 9)],
                                 self.rng)
            spec = self.spec(setup, occasion, [cand], **recommended())
            spec.predict(llrs)
            if not spec.records[0].detected:
                self.failures.append(("target code at 8 dB", "detected by the model",
                                      "not detected"))
            await PostJobsSequence("post", bench, [(0, spec)]).start()
            for _ in range(5000):
                if await bench.regs.read("DESC_CONS", ring=0) == bench.rings[0].prod:
                    break
            else:
                self.failures.append(("target code descriptor", "accepted before the LLRs",
                                      "DESC_CONS never reached DESC_PROD"))
            await ClockCycles(dut.clk_i, 200)
            beats_before = len(bench.llr_beats)
            await bench.stream(0, occasion, {c: llrs[c] for c in range(4)})
            ready = max(c for c, user, last in bench.llr_beats[beats_before:] if last)
            await CheckJobsSequence("check", bench, [(0, spec)], self.failures, LIMIT).start()
            writes = [c for c, address in bench.aw_log if address == spec.result_addr]
            if not writes:
                self.failures.append(("target code", "candidate record write seen", "none"))
                continue
            latencies.append(writes[-1] - ready)
        self.figures.update(latency=latencies, target=target)
        self.logger.info(f"LLRs ready to record write: {latencies} cycles, target {target}")
        if not latencies or max(latencies) > target:
            self.failures.append(("target code at the top", f"<= {target} cycles", latencies))


@pyuvm.test()
class test_top_busy_fraction(TopTest):
    """Core busy fraction over a 64-candidate blind set with mixed aggregation levels."""

    backpressure = False

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        setup = (await self.regions({0: Region(64)}, ring_mask(URGENT)))[0]
        cands = blind_set()
        sent = [(Candidate(48, 4), self.payload(40), RNTI, 6.0, 9),
                (Candidate(56, 8), self.payload(40), RNTI, 6.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        spec = self.spec(setup, 0, cands, **recommended())
        spec.predict(llrs)
        await bench.stream(0, 0, llrs)
        cores = find_cores(dut)
        if len(cores) != self.build.num_cores:
            self.failures.append(("core handles", self.build.num_cores, len(cores)))
            return
        samples = []
        sampler = cocotb.start_soon(self._sample(cores, samples))
        await PostJobsSequence("post", bench, [(0, spec)]).start()
        await CheckJobsSequence("check", bench, [(0, spec)], self.failures, LIMIT).start()
        sampler.cancel()
        busy_rows = [i for i, row in enumerate(samples) if any(row)]
        if not busy_rows:
            self.failures.append(("64-candidate blind set", "cores busy", "never busy"))
            return
        window = samples[busy_rows[0]:busy_rows[-1] + 1]
        fraction = sum(sum(row) for row in window) / (len(cores) * len(window))
        self.figures.update(busy_fraction=round(fraction, 3), window_cycles=len(window),
                            cores=len(cores))
        self.logger.info(f"busy fraction {fraction:.3f} over {len(window)} cycles")
        if self.build.num_cores == 2 and fraction < BUSY_TARGET:
            self.failures.append(("64-candidate blind set, mixed levels",
                                  f">= {BUSY_TARGET}", round(fraction, 3)))

    async def _sample(self, cores, samples):
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            samples.append([int(core.busy_o.value) for core in cores])


@pyuvm.test()
class test_top_noise_mixed(TopTest):
    """Mean CYCLES of the noise-only candidates of the mixed blind set, each level's noise at
    its crossing, against full decodes of the same candidates."""

    backpressure = False

    async def body(self):
        setup = (await self.regions({0: Region(64)}, ring_mask(URGENT)))[0]
        cands = blind_set()
        levels = sorted({cand.aggregation for cand in cands})
        noise_cycles = {}
        full_cycles = {}
        detections = 0
        occasion = 0

        # NOISE AT EACH LEVEL'S CROSSING
        # Candidates of every level share CCEs, so the whole set is decoded once for each
        # level's noise and only that level's candidates are counted.
        for level in levels:
            es_n0 = model.bler_setting(level)["es_n0_db"]
            llrs = occasion_llrs(setup.region, [], self.rng, noise_es_n0=es_n0)
            spec = self.spec(setup, occasion, cands, **recommended())
            await self.occasion([(0, spec)], 0, occasion, llrs)
            occasion += 1
            for index, cand in enumerate(cands):
                if cand.aggregation == level:
                    noise_cycles[index] = self.cycles(spec, index, f"noise at AL{level}")
                    detections += int(spec.records[index].detected)

        # FULL DECODES
        for level in levels:
            members = [index for index, cand in enumerate(cands) if cand.aggregation == level]
            sent = [(cands[index], self.payload(40), RNTI, FULL_ES_N0, 9) for index in members]
            llrs = occasion_llrs(setup.region, sent, self.rng)
            spec = self.spec(setup, occasion, [cands[index] for index in members],
                             **recommended())
            await self.occasion([(0, spec)], 0, occasion, llrs)
            occasion += 1
            for position, index in enumerate(members):
                record = spec.records[position]
                n = model.dci_plan(40, cands[index].e).n
                if not record.detected or record.et_index != n:
                    self.failures.append((f"full decode of {cands[index]}",
                                          f"detected at ET_INDEX {n} by the model",
                                          f"detected {record.detected} at {record.et_index}"))
                full_cycles[index] = self.cycles(spec, position, "full decode")

        # FIGURE
        missing = [index for index in range(len(cands))
                   if not noise_cycles.get(index) or not full_cycles.get(index)]
        if missing:
            self.failures.append(("mixed blind set", "CYCLES of every candidate, noise and full",
                                  f"missing for candidates {missing}"))
            return
        noise_mean = float(np.mean(list(noise_cycles.values())))
        full_mean = float(np.mean(list(full_cycles.values())))
        fraction = noise_mean / full_mean
        per_level = {}
        for level in levels:
            members = [index for index, cand in enumerate(cands) if cand.aggregation == level]
            level_noise = float(np.mean([noise_cycles[index] for index in members]))
            level_full = float(np.mean([full_cycles[index] for index in members]))
            per_level[level] = dict(candidates=len(members), noise_cycles=round(level_noise, 1),
                                    full_cycles=round(level_full, 1),
                                    fraction=round(level_noise / level_full, 3))
        self.figures.update(noise_cycles=round(noise_mean, 1), full_cycles=round(full_mean, 1),
                            fraction=round(fraction, 3), candidates=len(cands),
                            model_detections=detections, per_level=per_level)
        self.logger.info(f"mixed blind set, noise-only {noise_mean:.1f} / full {full_mean:.1f} "
                         f"= {fraction:.3f} over {len(cands)} candidates")

    def cycles(self, spec, position, label):
        """CYCLES of a candidate record that reads STATUS OK, or None with a failure."""
        data = self.bench.candidate_records(spec)[position]
        status = data[0]
        cycles = int.from_bytes(data[12:16], "little")
        if status or not cycles:
            self.failures.append((f"{label}, candidate {spec.candidates[position]}",
                                  "STATUS OK and CYCLES above 0",
                                  f"STATUS {status:#x} CYCLES {cycles}"))
            return None
        return cycles
