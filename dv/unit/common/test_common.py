import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = REPO / "build" / "dma_ingest" / "common"
SOURCES = [REPO / line for line in (REPO / "rtl" / "common" / "common.f").read_text().split()]


@pytest.mark.parametrize("depth", [1, 2, 3, 4])
def test_fifo(depth):
    build_dir = BUILD / f"fifo_d{depth}"
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES + [HERE / "tb_gsk_fifo.sv"],
        hdl_toplevel="tb_gsk_fifo",
        parameters={"Depth": depth},
        build_args=tb.stock_build_args("--timing"),
        build_dir=build_dir,
        always=True,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="tb_gsk_fifo",
        test_module="common_tests",
        test_filter="fifo_random",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"FIFO_DEPTH": str(depth)},
        plusargs=tb.sim_plusargs("common", "large", f"fifo_d{depth}"),
    )
    check(results)


@pytest.mark.parametrize("count", [2, 3, 5])
def test_rr_arb(count):
    build_dir = BUILD / f"rr_arb_n{count}"
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="gsk_rr_arb",
        parameters={"NumReq": count},
        build_args=tb.stock_build_args("--timing"),
        build_dir=build_dir,
        always=True,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="gsk_rr_arb",
        test_module="common_tests",
        test_filter="rr_arb_random",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"ARB_REQS": str(count)},
        plusargs=tb.sim_plusargs("common", "large", f"rr_arb_n{count}"),
    )
    check(results)


def check(results):
    from cocotb_tools.runner import get_results

    tests, failures = get_results(results)
    assert tests > 0 and failures == 0
