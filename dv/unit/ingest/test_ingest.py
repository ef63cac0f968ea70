import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("GSK_INGEST_BUILD", REPO / "build" / "dma_ingest" / "ingest"))

TESTS = ["well_formed_cces", "malformed_cces", "occasion_tags", "release_and_hold_off",
         "ecc_single_and_double", "scrub_under_full_traffic", "reset_mid_traffic",
         "random_mixed_traffic", "malformed_back_to_back", "stale_back_to_back",
         "scrub_enable_and_interval", "scrub_races_stream_writes", "ecc_inject_bit_sweep"]


def file_list(name):
    return [REPO / line for line in (REPO / name).read_text().split()]


_built = {}


def runner_for(build_name):
    if build_name not in _built:
        runner = get_runner("verilator")
        defines = {"GSK_BUILD_SMALL": 1} if build_name == "small" else {}
        runner.build(
            sources=[REPO / "rtl" / "pkg" / "gsk_pkg.sv"] + file_list("rtl/common/common.f")
            + file_list("rtl/ingest/ingest.f") + [HERE / "tb_gsk_cand_buf.sv"],
            hdl_toplevel="tb_gsk_cand_buf",
            defines=defines,
            build_args=["--assert", "--timing"],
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
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="tb_gsk_secded",
        test_module="secded_tests",
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failures = get_results(results)
    assert tests == 1 and failures == 0
