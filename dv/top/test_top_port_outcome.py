import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

LONG = os.environ.get("GSK_LONG", "0") == "1"

PORT_OUTCOME_TESTS = [
    "test_top_port_cce_meets_force",
    "test_top_port_cce_meets_closing_job",
    "test_top_port_stream_rate_recovery",
    "test_top_port_stream_hold_buffer",
    "test_top_port_stream_hold_reset_edges",
    "test_top_port_scrub_pacing",
    "test_top_port_scrub_corrected_word",
    "test_top_port_scrub_corrected_words",
    "test_top_port_scrub_uncorrectable_word",
    "test_top_port_scrub_busy_wait",
    "test_top_port_scrub_interval_change",
    "test_top_port_scrub_enable_pause",
    "test_top_port_scrub_word0_wrap",
    "test_top_port_scrub_reset_interval",
]
PORT_OUTCOME_KNOWN_FAILING = {}  # (build, testcase) -> reason
# A pass at the reset SCRUB_INTERVAL takes 2.1 million cycles on the small build and four
# times as many on the large one, so it runs on the small build and only with GSK_LONG=1.
PORT_OUTCOME_BUILDS = {
    "test_top_port_scrub_reset_interval": ("small",) if LONG else (),
}


def port_outcome_cases():
    for testcase in PORT_OUTCOME_TESTS:
        for build in PORT_OUTCOME_BUILDS.get(testcase, ("large", "small")):
            reason = PORT_OUTCOME_KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(port_outcome_cases()))
def test_top_port_outcome(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_port_outcome_tests.py", testcase)
