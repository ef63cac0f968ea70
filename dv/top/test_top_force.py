import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

FORCE_TESTS = [
    "test_top_force_waiting_all",
    "test_top_force_waiting_single",
    "test_top_force_waiting_first",
    "test_top_force_waiting_middle",
    "test_top_force_waiting_last",
    "test_top_force_waiting_last_soon",
    "test_top_force_waiting_last_long",
    "test_top_force_waiting_two",
    "test_top_force_waiting_same_region",
    "test_top_force_waiting_freed",
    "test_top_force_dispatch_at_release",
    "test_top_force_running",
    "test_top_force_not_taken",
    "test_top_force_gather_meets_next_occasion",
]
FORCE_KNOWN_FAILING = {}  # (build, testcase) -> reason


def force_cases():
    for testcase in FORCE_TESTS:
        for build in ("large", "small"):
            reason = FORCE_KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(force_cases()))
def test_top_force(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_force_tests.py", testcase)
