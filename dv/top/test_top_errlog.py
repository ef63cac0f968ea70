import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

ERRLOG_TESTS = [
    "test_top_errlog_desc_read_error",
    "test_top_errlog_table_read_error",
    "test_top_errlog_payload_read_error",
    "test_top_errlog_full",
    "test_top_errlog_meets_write_error",
    "test_top_errlog_payload_error_withdrawn",
    "test_top_errlog_table_error_withdrawn",
    "test_top_errlog_desc_fatal_on_last_beat",
    "test_top_errlog_pop_meets_event",
    "test_top_errlog_order_by_source",
]


@pytest.mark.parametrize("testcase", ERRLOG_TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_top_errlog(build, testcase):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_errlog_tests.py", testcase)
