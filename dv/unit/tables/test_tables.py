import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly
from cocotb_tools.runner import get_runner
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402


def py3gpp_tables():
    reliability = [int(v) for v in frozen_pos_table]
    interleaver = [int(v) for v in polar_precode_interleave(164)]
    # For N = 32 the sub-block interleaver output is y_n = u_P(n).
    subblock = [int(v) for v in subblock_interleaving(np.arange(32))]
    return reliability, interleaver, subblock


async def read_entry(dut, index):
    dut.index_i.value = index
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    entry = (int(dut.reliability_o.value), int(dut.rank_o.value),
             int(dut.interleaver_o.value), int(dut.subblock_o.value),
             int(dut.subblock_inverse_o.value))
    await RisingEdge(dut.clk_i)
    return entry


@cocotb.test()
async def tables_match_py3gpp(dut):
    reliability, interleaver, subblock = py3gpp_tables()
    assert len(reliability) == 1024 and len(interleaver) == 164 and len(subblock) == 32
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    mismatches = []
    checked = 0
    for index in range(1024):
        seen = await read_entry(dut, index)
        expected = {"reliability": reliability[index], "rank": reliability.index(index)}
        if index < 164:
            expected["interleaver"] = interleaver[index]
        if index < 32:
            expected["subblock"] = subblock[index]
            expected["subblock_inverse"] = subblock.index(index)
        names = ("reliability", "rank", "interleaver", "subblock", "subblock_inverse")
        for name, value in zip(names, seen):
            if name in expected:
                checked += 1
                if value != expected[name]:
                    mismatches.append((name, index, expected[name], value))
    for name, index, expected, value in mismatches[:20]:
        dut._log.error("%s[%d]: expected %d, seen %d", name, index, expected, value)
    assert not mismatches, f"{len(mismatches)} table entries differ from py3gpp"
    assert checked == 1024 * 2 + 164 + 32 * 2


def test_tables():
    build = Path(os.environ.get("GSK_BUILD", ROOT / "build" / "front")) / "tables"
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / "rtl/pkg/gsk_tables_pkg.sv", Path(__file__).parent / "tb_gsk_tables.sv"],
        hdl_toplevel="tb_gsk_tables",
        build_dir=build,
        build_args=tb.stock_build_args(),
    )
    runner.test(hdl_toplevel="tb_gsk_tables", test_module="test_tables",
                test_dir=build, build_dir=build,
                plusargs=tb.sim_plusargs("tables", "large", "tables_match_py3gpp"))
