"""Runs the datapath smoke tests on both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "tb"))

from gsk_tb import runner  # noqa: E402

TESTS = ["test_target_code", "test_code_lengths", "test_cancel_and_parity"]


def sources():
    files = runner.unit_sources("core")
    regarray = REPO / "rtl" / "common" / "gsk_regarray.sv"
    if regarray not in files:
        files.insert(files.index(REPO / "rtl" / "core" / "gsk_core_pkg.sv"), regarray)
    return files + [HERE / "tb_gsk_core_smoke.sv"]


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_datapath(build, testcase, monkeypatch):
    monkeypatch.setattr(runner, "BUILD_ROOT", REPO / "build" / "core")
    runner.run("datapath", build, "tb_gsk_core_smoke", sources(), HERE / "datapath_tests.py",
               testcase)
