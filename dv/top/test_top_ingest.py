import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

INGEST_TESTS = [
    "test_top_ingest_hold_newer",
    "test_top_ingest_hold_valid_slot",
    "test_top_ingest_hold_second_late",
    "test_top_stream_hold_status",
    "test_top_ingest_malformed_first_beat",
    "test_top_ingest_region_write_full_rate",
    "test_top_ingest_region_write_held",
    "test_top_ingest_engine_reset_held",
    "test_top_ingest_engine_reset_held_copy",
    "test_top_engine_reset_mid_cce",
    "test_top_ingest_rst_slice",
    "test_top_scrub_writeback_meets_stream",
]
INGEST_KNOWN_FAILING = {}  # (build, testcase) -> reason


def ingest_cases():
    for testcase in INGEST_TESTS:
        for build in ("large", "small"):
            reason = INGEST_KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(ingest_cases()))
def test_top_ingest(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_ingest_tests.py", testcase)
