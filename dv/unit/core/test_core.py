import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "tb"))

from gsk_tb import runner  # noqa: E402

TESTS = [
    "test_code_lengths",
    "test_list_sizes",
    "test_rate_matching",
    "test_random_dci",
    "test_noise_only",
    "test_n32",
    "test_repetition_saturation",
    "test_first_crc_kill",
    "test_first_crc_kill_limited",
    "test_crc_gate_boundary",
    "test_single_path_rule",
    "test_limit_ends",
    "test_equal_fork_metrics",
    "test_cancel_running",
    "test_cancel_queued",
    "test_cancel_mismatch",
    "test_back_to_back",
    "test_accept_at_completion",
    "test_latency_target",
    "test_noise_fraction",
    "test_noise_fraction_al8",
    "test_noise_fraction_al1",
    "test_noise_fraction_al2",
    "test_noise_fraction_al16",
    "test_noise_fraction_a100",
]


# Keyed by (build, test), with the figures measured at the recommended setting.
KNOWN_FAILING = {
}


def sources():
    return runner.unit_sources("core") + [HERE / "tb_gsk_core.sv"]


def cases():
    for testcase in TESTS:
        for build in ("large", "small"):
            reason = KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", cases())
def test_core(build, testcase):
    figures = runner.run("core", build, "tb_gsk_core", sources(), HERE / "core_tests.py",
                         testcase)
    print(f"{build} {testcase}: {figures}")
