import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "sched"
TESTS = ["expansion_order", "least_loaded", "shared_rate_recovery", "withdraw_after_detect",
         "cancel_while_switching", "urgent_first", "release_two_jobs", "occasion_hold",
         "parity_retry", "ring_flush", "watchdog", "llr_error", "forced_release_withdraws",
         "release_with_records_held",
         "random_traffic"]


def sources():
    lines = [REPO / "rtl" / "pkg" / "gsk_pkg.sv"]
    lines += [REPO / line for line in (REPO / "rtl" / "common" / "common.f").read_text().split()]
    lines += [REPO / line for line in (REPO / "rtl" / "sched" / "sched.f").read_text().split()]
    return lines + [HERE / "gsk_sched_tb.sv"]


@pytest.mark.parametrize("build", ["large", "small"])
def test_sched(build):
    build_dir = BUILD / build / "sim"
    runner = get_runner("verilator")
    runner.build(sources=sources(), hdl_toplevel="gsk_sched_tb", build_dir=build_dir,
                 defines={"GSK_BUILD_SMALL": 1} if build == "small" else {},
                 build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
                 timescale=("1ns", "1ps"), always=True)
    paths = [str(REPO / "dv" / "tb"), str(REPO / "dv" / "model"), str(HERE)]
    for path in paths:
        if path not in sys.path:
            sys.path.insert(0, path)
    # The cancel race needs a second core.
    tests = [t for t in TESTS if build == "large" or t != "cancel_while_switching"]
    results = runner.test(hdl_toplevel="gsk_sched_tb", test_module="sched_tests",
                          testcase=tests, build_dir=build_dir, test_dir=BUILD / build,
                          extra_env={"GSK_BUILD": build},
                          plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"])
    from cocotb_tools.runner import get_results
    total, failed = get_results(results)
    assert failed == 0, f"{failed} of {total} scheduler tests failed"
