import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for path in (REPO / "dv" / "tb", REPO / "dv" / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from gsk_tb import runner  # noqa: E402

TESTS = ["watchdog_counts_task_cycles", "isolation_stops_watchdog", "parity_events_logged",
         "parity_injection_once", "flush_follows_abort", "watchdog_fires_at_limit"]


def sources():
    files = [REPO / "rtl" / "pkg" / "gsk_pkg.sv", REPO / "rtl" / "host" / "gsk_host_pkg.sv",
             REPO / "rtl" / "sched" / "gsk_sched_pkg.sv"]
    files += [REPO / line for line in (REPO / "rtl" / "err" / "err.f").read_text().split()]
    return files + [HERE / "gsk_err_ctrl_tb.sv"]


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_err(build, testcase):
    runner.run("err", build, "gsk_err_ctrl_tb", sources(), HERE / "err_tests.py", testcase)
