import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

RELEASE_EDGE_TESTS = [
    "test_top_release_force_meets_closing_job",
    "test_top_release_held_beat_force",
    "test_top_release_ring_mask_edge",
    "test_top_release_abort_edge",
]
RELEASE_EDGE_KNOWN_FAILING = {}  # (build, testcase) -> reason


def release_edge_cases():
    for testcase in RELEASE_EDGE_TESTS:
        for build in ("large", "small"):
            reason = RELEASE_EDGE_KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(release_edge_cases()))
def test_top_release_edge(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_release_edge_tests.py", testcase)
