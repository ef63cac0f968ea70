import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "tb"))

from gsk_tb import runner  # noqa: E402

# Stimulus seed of each build
AXI_SEEDS = {"large": 1, "small": 2}
AXI_KNOWN_FAILING = {}  # build -> reason


def axi_cases():
    for build, seed in AXI_SEEDS.items():
        reason = AXI_KNOWN_FAILING.get(build)
        marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
        yield pytest.param(build, seed, marks=marks, id=f"{build}-seed{seed}")


@pytest.mark.parametrize("build,seed", list(axi_cases()))
def test_top_axi_rules(build, seed):
    sources = runner.top_sources() + [HERE / "gsk_top_probes.vlt"]
    runner.run("top", build, "gsk_top", sources, HERE / "top_axi_rules_tests.py",
               "test_top_axi_rules", extra_env={"GSK_AXI_SEED": str(seed)},
               name=f"test_top_axi_rules-seed{seed}")
