import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = REPO / "build" / "dma_ingest" / "dma"


def file_list(name):
    return [REPO / line for line in (REPO / name).read_text().split()]


TESTS = ["axi_ram_boundary_split", "eight_outstanding_interleaved", "error_responses",
         "orphaned_reads", "reset_mid_traffic"]


@pytest.fixture(scope="module")
def built():
    runner = get_runner("verilator")
    sources = ([REPO / "rtl" / "pkg" / "gsk_pkg.sv"] + file_list("rtl/common/common.f")
               + file_list("rtl/dma/dma.f") + [HERE / "tb_gsk_dma.sv"])
    runner.build(
        sources=sources + tb.cover_sources(sources),
        hdl_toplevel="tb_gsk_dma",
        build_args=tb.stock_build_args("--timing"),
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    return runner


@pytest.mark.parametrize("name", TESTS)
def test_dma(built, name):
    results = built.test(
        hdl_toplevel="tb_gsk_dma",
        test_module="dma_tests",
        test_filter=name,
        build_dir=BUILD,
        test_dir=HERE,
        results_xml=str(BUILD / f"results_{name}.xml"),
        plusargs=tb.sim_plusargs("dma", "large", name),
    )
    tests, failures = get_results(results)
    assert tests == 1 and failures == 0
