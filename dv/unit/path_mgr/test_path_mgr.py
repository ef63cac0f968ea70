import fcntl
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = REPO / "build" / "path" / "unit"
SOURCES = [
    REPO / "rtl" / "pkg" / "gsk_pkg.sv",
    REPO / "rtl" / "core" / "gsk_core_pkg.sv",
    REPO / "rtl" / "core" / "gsk_sorter.sv",
    REPO / "rtl" / "core" / "gsk_path_assign.sv",
    REPO / "rtl" / "core" / "gsk_crc_check.sv",
    REPO / "rtl" / "core" / "gsk_path_select.sv",
    REPO / "rtl" / "core" / "gsk_limit_terms.sv",
    REPO / "rtl" / "core" / "gsk_path_ctrl.sv",
    REPO / "rtl" / "core" / "gsk_bank_table.sv",
    HERE / "tb_gsk_path_mgr.sv",
]
TESTS = [
    "selector_ties",
    "index_assignment",
    "split_then_write_l2_l8",
    "all_killed_at_first_crc",
    "four_rnti_masks",
    "limit_kill",
    "crc_gate",
    "crc_gate_tail",
    "offset_saturation",
    "cancel_and_restart",
    "random_passes",
]
BUILDS = {"large": {}, "small": {"GSK_BUILD_SMALL": 1}}


def build(name):
    build_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    # Parallel workers share one build of each configuration.
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        _build(runner, name, build_dir)
    return runner, build_dir


def _build(runner, name, build_dir):
    runner.build(
        sources=SOURCES + tb.cover_sources(SOURCES),
        hdl_toplevel="tb_gsk_path_mgr",
        defines=BUILDS[name],
        build_args=tb.stock_build_args("--public-flat-rw"),
        build_dir=build_dir,
        always=False,
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("name", BUILDS)
def test_path_mgr(name, test):
    runner, build_dir = build(name)
    results = runner.test(
        hdl_toplevel="tb_gsk_path_mgr",
        test_module="path_mgr_tests",
        testcase=test,
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / f"{test}.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
        plusargs=tb.sim_plusargs("path_mgr", name, test),
    )
    tests, failures = get_results(results)
    assert tests == 1 and failures == 0
