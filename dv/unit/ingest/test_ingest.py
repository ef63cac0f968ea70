import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = Path(os.environ.get("GSK_INGEST_BUILD", REPO / "build" / "dma_ingest" / "ingest"))

TESTS = ["well_formed_cces", "malformed_cces", "occasion_tags", "release_and_hold_off",
         "ecc_single_and_double", "scrub_under_full_traffic", "reset_mid_traffic",
         "random_mixed_traffic", "malformed_back_to_back", "stale_back_to_back",
         "scrub_enable_and_interval", "scrub_races_stream_writes", "ecc_inject_bit_sweep",
         "overlap_cces_malformed", "engine_reset_advances", "hold_off_from_first_beat",
         "range_malformed_any_tag", "current_cces_full_rate", "illegal_region_any_tag",
         "past_end_region_malformed", "legal_flag_from_its_cycle", "cut_cce_after_engine_reset"]


def file_list(name):
    return [REPO / line for line in (REPO / name).read_text().split()]


_built = {}


def runner_for(build_name):
    if build_name not in _built:
        runner = get_runner("verilator")
        defines = {"GSK_BUILD_SMALL": 1} if build_name == "small" else {}
        sources = ([REPO / "rtl" / "pkg" / "gsk_pkg.sv"] + file_list("rtl/common/common.f")
                   + file_list("rtl/ingest/ingest.f") + [HERE / "tb_gsk_cand_buf.sv"])
        runner.build(
            sources=sources + tb.cover_sources(sources),
            hdl_toplevel="tb_gsk_cand_buf",
            defines=defines,
            build_args=tb.stock_build_args("--timing"),
            build_dir=BUILD / build_name,
            timescale=("1ns", "1ps"),
        )
        _built[build_name] = runner
    return _built[build_name]


@pytest.mark.parametrize("build_name", ["large", "small"])
@pytest.mark.parametrize("name", TESTS)
def test_ingest(build_name, name):
    runner = runner_for(build_name)
    results = runner.test(
        hdl_toplevel="tb_gsk_cand_buf",
        test_module="ingest_tests",
        test_filter=name,
        build_dir=BUILD / build_name,
        test_dir=HERE,
        extra_env={"GSK_BUILD": build_name},
        results_xml=str(BUILD / build_name / f"results_{name}.xml"),
        plusargs=tb.sim_plusargs("ingest", build_name, name),
    )
    tests, failures = get_results(results)
    assert tests == 1 and failures == 0


def test_secded():
    runner = get_runner("verilator")
    build_dir = BUILD / "secded"
    runner.build(
        sources=file_list("rtl/ingest/ingest.f")[:2] + [HERE / "tb_gsk_secded.sv"],
        hdl_toplevel="tb_gsk_secded",
        build_dir=build_dir,
        build_args=tb.stock_build_args(),
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="tb_gsk_secded",
        test_module="secded_tests",
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / "results.xml"),
        plusargs=tb.sim_plusargs("secded", "large", "secded"),
    )
    tests, failures = get_results(results)
    assert tests == 1 and failures == 0
