import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

RNTI_TESTS = [
    "test_top_rnti_neighbours_one",
    "test_top_rnti_neighbours_four",
]


@pytest.mark.parametrize("testcase", RNTI_TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_top_rnti(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_rnti_tests.py", testcase)
