import zlib

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly

from gsk_tb.clock import power_on_reset, start_clock
from gsk_tb.pkg import Build, package
from gsk_tb.top_env import TopBench
from top_tests import RNTI, Candidate, Region, TopTest, occasion_llrs

# Control outputs that must be known in every cycle after reset.
HANDSHAKES = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
              "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
              "m_axi_arvalid", "m_axi_rready", "s_axis_llr_tready", "m_axis_cw_tvalid", "irq_o"]

# Outputs that must be known while their valid is high.
QUALIFIED = {
    "s_axil_bvalid": ["s_axil_bresp"],
    "s_axil_rvalid": ["s_axil_rresp", "s_axil_rdata"],
    "m_axi_awvalid": ["m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize",
                      "m_axi_awburst", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot"],
    "m_axi_wvalid": ["m_axi_wstrb", "m_axi_wlast"],
    "m_axi_arvalid": ["m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize",
                      "m_axi_arburst", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot"],
    "m_axis_cw_tvalid": ["m_axis_cw_tkeep", "m_axis_cw_tlast", "m_axis_cw_tuser"],
}


def reduced_build():
    cfg = package().configs["GskCfgReduced"]
    return Build("reduced", cfg["NumPaths"], cfg["NumCores"], cfg["NumPe"], cfg["NMaxLog2"],
                 cfg["BufWords"])


class GateLevelTest(TopTest):
    """Top-level bench on the netlist, which is synthesized at the reduced configuration."""

    def build_phase(self):
        dut = cocotb.top
        cocotb.start_soon(power_on_reset(dut))
        start_clock(dut)
        self.build = reduced_build()
        self.bench = TopBench(dut, self.build)
        if self.backpressure:
            self.bench.backpressure(True, seed=zlib.crc32(type(self).__name__.encode()))
        self.failures = []
        self.figures = {"build": self.build.name}
        self.rng = np.random.default_rng(zlib.crc32(type(self).__name__.encode()))
        self.tag = 0x100

    async def check_build(self):
        """The BUILD registers must name the reduced configuration."""
        regs, build = self.bench.regs, self.build
        seen = {"LIST_SIZE": await regs.read_field("BUILD0", "LIST_SIZE"),
                "CORES": await regs.read_field("BUILD0", "CORES"),
                "PE": await regs.read_field("BUILD0", "PE"),
                "N_MAX_LOG2": await regs.read_field("BUILD0", "N_MAX_LOG2"),
                "BUFFER_WORDS": await regs.read_field("BUILD1", "BUFFER_WORDS")}
        expected = {"LIST_SIZE": build.num_paths, "CORES": build.num_cores, "PE": build.num_pe,
                    "N_MAX_LOG2": build.n_max_log2, "BUFFER_WORDS": build.buf_words}
        if seen != expected:
            self.failures.append(("BUILD0 and BUILD1 read", str(expected), str(seen)))

    def al1_job(self, setup, occasion):
        """One AL1 candidate (A=12, N=128) sent clean, and its job."""
        cand = Candidate(0, 1)
        llrs = occasion_llrs(setup.region, [(cand, self.payload(12), RNTI, 8.0, 9)], self.rng)
        return self.spec(setup, occasion, [cand], sizes=(12,)), llrs


@pyuvm.test()
class test_gl_decode(GateLevelTest):
    """One AL1 candidate decoded, its records checked against the model."""

    async def body(self):
        await self.check_build()
        setup = (await self.regions({0: Region(16)}))[0]
        spec, llrs = self.al1_job(setup, 0)
        await self.occasion([(1, spec)], 0, 0, llrs)
        if not spec.records[0].detected:
            self.failures.append(("AL1 A=12", "model detects a clean candidate", "model miss"))
        self.figures["detected"] = spec.records[0].detected


@pyuvm.test()
class test_gl_from_x(GateLevelTest):
    """From unknown state: control outputs known after reset, through register accesses,
    the first descriptor and candidate-table fetches and the candidate's LLR stream."""

    backpressure = False
    fetch_limit = 20_000

    def build_phase(self):
        super().build_phase()
        self.reads = []
        self.checked = 0
        cocotb.start_soon(self.watch())

    async def body(self):
        dut = cocotb.top
        await self.check_build()
        setup = (await self.regions({0: Region(16)}))[0]
        spec, llrs = self.al1_job(setup, 0)
        self.bench.post(1, spec)
        await self.bench.doorbell(1)

        # The table read follows the descriptor fetch and its checks.
        for _ in range(self.fetch_limit):
            await FallingEdge(dut.clk_i)
            if spec.table_addr in self.reads:
                break
        else:
            self.failures.append(("one decode job posted", "candidate table read",
                                  f"reads at {[hex(a) for a in self.reads]}"))

        # Every CCE must be taken whole and counted neither malformed nor stale.
        await self.bench.stream(0, 0, llrs, limit=self.fetch_limit)
        beats = self.bench.llr_beats
        ends = sum(last for _, _, last in beats)
        if len(beats) != 7 * len(llrs) or ends != len(llrs):
            self.failures.append((f"{len(llrs)} CCEs streamed", f"{7 * len(llrs)} beats and "
                                  f"{len(llrs)} tlast taken", f"{len(beats)} beats, {ends} tlast"))
        for _ in range(200):
            await FallingEdge(dut.clk_i)
        malformed = await self.bench.regs.read("CNT_MALFORMED_CCE")
        stale = await self.bench.regs.read("CNT_STALE_CCE")
        if (malformed, stale) != (0, 0):
            self.failures.append(("well-formed CCEs of the current occasion",
                                  "CNT_MALFORMED_CCE 0, CNT_STALE_CCE 0", f"{malformed}, {stale}"))
        status = await self.bench.regs.read("STATUS")
        self.figures.update(cycles_checked=self.checked, reads=len(self.reads), status=status,
                            beats=len(beats), cces=ends)
        if self.checked == 0:
            self.failures.append(("reset released", "outputs checked", "no cycle checked"))

    async def watch(self):
        dut = cocotb.top
        reported = set()
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not (dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value)):
                continue
            self.checked += 1
            unknown = [name for name in HANDSHAKES if not getattr(dut, name).value.is_resolvable]
            for valid, names in QUALIFIED.items():
                if valid not in unknown and int(getattr(dut, valid).value):
                    unknown += [name for name in names
                                if not getattr(dut, name).value.is_resolvable]
            if (dut.m_axi_arvalid.value.is_resolvable and int(dut.m_axi_arvalid.value)
                    and int(dut.m_axi_arready.value) and dut.m_axi_araddr.value.is_resolvable):
                self.reads.append(int(dut.m_axi_araddr.value))
            for name in unknown:
                if name not in reported:
                    reported.add(name)
                    self.failures.append(("after reset", f"{name} known",
                                          f"{getattr(dut, name).value} at cycle {self.bench.cycle}"))
