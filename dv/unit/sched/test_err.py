import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = REPO / "build" / "sched" / "err"
TESTS = ["watchdog_counts_task_cycles", "isolation_stops_watchdog", "parity_events_logged",
         "parity_injection_once", "flush_follows_abort", "watchdog_fires_at_limit"]


def sources():
    files = [REPO / "rtl" / "pkg" / "gsk_pkg.sv", REPO / "rtl" / "host" / "gsk_host_pkg.sv",
             REPO / "rtl" / "sched" / "gsk_sched_pkg.sv"]
    files += [REPO / line for line in (REPO / "rtl" / "err" / "err.f").read_text().split()]
    return files + [HERE / "gsk_err_ctrl_tb.sv"]


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_err(build, testcase):
    build_dir = BUILD / build / "sim"
    runner = get_runner("verilator")
    runner.build(sources=sources(), hdl_toplevel="gsk_err_ctrl_tb", build_dir=build_dir,
                 defines={"GSK_BUILD_SMALL": 1} if build == "small" else {},
                 build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"]
                 + tb.COVERAGE_ARGS,
                 timescale=("1ns", "1ps"))
    for path in (REPO / "dv" / "tb", REPO / "dv" / "model", HERE):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    results = runner.test(hdl_toplevel="gsk_err_ctrl_tb", test_module="err_tests",
                          testcase=testcase, build_dir=build_dir,
                          test_dir=BUILD / build / testcase,
                          extra_env={"GSK_BUILD": build},
                          plusargs=tb.sim_plusargs("err", build, testcase))
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase} failed"
