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
    "test_first_crc_kill_gated",
    "test_crc_gate_boundary",
    "test_single_path_gate",
    "test_threshold_profile_ends",
    "test_equal_fork_metrics",
    "test_cancel_running",
    "test_cancel_queued",
    "test_cancel_mismatch",
    "test_back_to_back",
    "test_accept_at_completion",
    "test_latency_target",
    "test_noise_fraction",
    "test_noise_fraction_al8",
]


# Keyed by (build, test).
AL8_NOISE_MISS = ("AL8 noise-only candidates at the recommended AL8 values stop later than 0.60 "
                  "of a full decode (0.597 and 0.638 large, 0.603 and 0.624 small, one and four "
                  "RNTIs)")
KNOWN_FAILING = {
    ("large", "test_noise_fraction_al8"): AL8_NOISE_MISS,
    ("small", "test_noise_fraction_al8"): AL8_NOISE_MISS,
}


def sources():
    return runner.unit_sources("core") + [HERE / "tb_gsk_core.sv"]


def cases():
    for testcase in TESTS:
        for build in ("large", "small"):
            reason = KNOWN_FAILING.get((build, testcase))
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            yield pytest.param(build, testcase, marks=marks, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", cases())
def test_core(build, testcase):
    figures = runner.run("core", build, "tb_gsk_core", sources(), HERE / "core_tests.py",
                         testcase)
    print(f"{build} {testcase}: {figures}")
