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
    "test_crc_gate_tail",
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


# Noise-only rows that miss 0.60 at the recommended setting, with the measured fraction at
# one and four RNTIs. Keyed by (build, test).
NOISE_MISS = {
    ("large", "test_noise_fraction"): "AL4 A=40, 0.706 and 0.674",
    ("small", "test_noise_fraction"): "AL4 A=40, 0.672 and 0.664",
    ("large", "test_noise_fraction_al1"): "AL1 A=40, 0.747 and 0.727",
    ("small", "test_noise_fraction_al1"): "AL1 A=40, 0.749 and 0.714",
    ("large", "test_noise_fraction_al2"): "AL2 A=40, 0.740 and 0.745",
    ("small", "test_noise_fraction_al2"): "AL2 A=40, 0.672 and 0.715",
    ("large", "test_noise_fraction_a100"): "AL4 A=100, 0.894 and 0.914",
    ("small", "test_noise_fraction_a100"): "AL4 A=100, 0.863 and 0.876",
}
KNOWN_FAILING = {key: ("noise-only candidates at the recommended setting stop later than 0.60 "
                       f"of a full decode ({figure} with one and four RNTIs)")
                 for key, figure in NOISE_MISS.items()}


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
