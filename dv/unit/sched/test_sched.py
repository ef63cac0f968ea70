import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for path in (REPO / "dv" / "tb", REPO / "dv" / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from gsk_tb import runner  # noqa: E402

TESTS = ["expansion_order", "least_loaded", "shared_rate_recovery", "withdraw_after_detect",
         "cancel_while_switching", "urgent_first", "release_two_jobs", "occasion_hold",
         "parity_retry", "ring_flush", "watchdog", "llr_error", "forced_release_withdraws",
         "release_with_records_held", "cce_checks_rotate", "limit_fields",
         "random_traffic", "closing_per_ring", "abort_closes_ring", "empty_closing_job",
         "force_meets_release", "overlap_never_dispatched", "release_held_while_isolated",
         "occasion_wrap", "force_at_dispatch"]

# The cancel race needs a second core.
LARGE_ONLY = {"cancel_while_switching"}


KNOWN_FAILING = {}  # testcase -> reason


def sources():
    lines = [REPO / "rtl" / "pkg" / "gsk_pkg.sv"]
    lines += runner.read_file_list(REPO / "rtl" / "common" / "common.f")
    lines += runner.read_file_list(REPO / "rtl" / "sched" / "sched.f")
    return lines + [HERE / "gsk_sched_tb.sv"]


def sched_cases():
    for build in ("large", "small"):
        for testcase in TESTS:
            if build == "small" and testcase in LARGE_ONLY:
                continue
            reason = KNOWN_FAILING.get(testcase)
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(sched_cases()))
def test_sched(build, testcase):
    runner.run("sched", build, "gsk_sched_tb", sources(), HERE / "sched_tests.py", testcase)
