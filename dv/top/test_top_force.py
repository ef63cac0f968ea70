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
BLANK_OK_RECORD = (
    "a waiting candidate whose core turns free one or two cycles before the edge of a FORCE "
    "release gets a record with STATUS OK and DETECTED clear although no decode ran "
    "(CYCLES 0, every path inactive), where only WITHDRAWN or the model's record is allowed "
    "(Outcomes outside normal posting, Candidate record)")
GATHER_OVERWRITTEN = (
    "a FORCE release during the rate recovery of a job's last candidate lets the next "
    "occasion's held CCEs overwrite the candidate's buffer words before they are read, so "
    "the candidate reports a decode of the next occasion's LLRs (its payload, or a mix with "
    "another metric and path) for the forced occasion, where only WITHDRAWN or the model's "
    "record is allowed (Outcomes outside normal posting, Candidate record)")
FORCE_KNOWN_FAILING = {  # (build, testcase) -> reason
    ("large", "test_top_force_dispatch_at_release"): BLANK_OK_RECORD,
    ("small", "test_top_force_dispatch_at_release"): BLANK_OK_RECORD,
    ("large", "test_top_force_gather_meets_next_occasion"): GATHER_OVERWRITTEN,
    ("small", "test_top_force_gather_meets_next_occasion"): GATHER_OVERWRITTEN,
}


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
