import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner as tb  # noqa: E402

BUILD = REPO / "build" / "host"


def file_list(path):
    return [REPO / line.strip() for line in path.read_text().splitlines() if line.strip()]


SOURCES = ([REPO / "rtl" / "pkg" / "gsk_pkg.sv", REPO / "rtl" / "common" / "gsk_fifo.sv",
            REPO / "rtl" / "common" / "gsk_reset_sync.sv"]
           + file_list(REPO / "rtl" / "host" / "host.f") + [HERE / "tb_gsk_host.sv"])

TESTS = [
    "registers_reset_and_access",
    "error_log_fifo",
    "ring_fetch_decode",
    "urgent_ring_overtakes",
    "stage_jobs_under_abort_and_reset",
    "illegal_fields_in_order",
    "limit_fields",
    "read_errors",
    "abort_with_jobs_in_flight",
    "job_record_write_error",
    "candidate_record_write_error",
    "reset_in_mid_traffic",
    "first_cycle_after_reset",
    "read_write_same_register",
    "write_half_lost_in_reset",
    "engine_soft_reset",
    "region_rings_and_overlap",
    "ring_mask_checks",
    "empty_closing_jobs",
    "force_release_by_occasion",
    "discard_on_enable_toggle",
    "enable_clear_at_last_beat",
    "discarded_read_error_logs_nothing",
    "discard_on_fatal_stop",
    "fetch_pending_follows_read",
    "read_error_log_entries",
    "read_error_every_beat",
    "read_and_record_errors_meet",
    "read_error_against_withdrawal",
]

SMALL_TESTS = ["registers_reset_and_access", "ring_fetch_decode", "illegal_fields_in_order",
               "limit_fields", "region_rings_and_overlap", "ring_mask_checks", "empty_closing_jobs",
               "force_release_by_occasion", "discard_on_enable_toggle",
               "fetch_pending_follows_read", "read_error_log_entries"]


def build(small):
    build_dir = BUILD / ("small" if small else "large")
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES + tb.cover_sources(SOURCES),
        hdl_toplevel="tb_gsk_host",
        parameters={"Small": int(small)},
        build_args=tb.stock_build_args(),
        build_dir=build_dir,
        always=False,
        timescale=("1ns", "1ps"),
    )
    return runner, build_dir


def run(small, test):
    runner, build_dir = build(small)
    results = runner.test(
        hdl_toplevel="tb_gsk_host",
        test_module="host_tests",
        testcase=test,
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / f"{test}.xml"),
        extra_env={"GSK_SMALL": "1" if small else "0"},
        plusargs=tb.sim_plusargs("host", "small" if small else "large", test, seed=7),
    )
    check(results)


def check(results):
    from xml.etree import ElementTree

    tree = ElementTree.parse(results)
    cases = tree.findall(".//testcase")
    assert cases, "no test ran"
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    assert not failed, f"failed: {failed}"


@pytest.mark.parametrize("test", TESTS)
def test_large(test):
    run(False, test)


@pytest.mark.parametrize("test", SMALL_TESTS)
def test_small(test):
    run(True, test)
