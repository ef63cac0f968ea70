import fcntl
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools import runner

sys.path.insert(0, str(Path(__file__).resolve().parent / "tb"))

from gsk_tb.runner import tune_build  # noqa: E402

# Parallel workers may build the same testbench folder at once, so every build takes
# a lock on its folder first. A later build of an unchanged folder is then a no-op.
_build = runner.Runner.build


def _locked_build(self, *args, build_dir="sim_build", **kwargs):
    folder = Path(build_dir)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "cocotb-build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return _build(self, *args, build_dir=build_dir, **kwargs)


runner.Runner.build = _locked_build

# Benches that build directly with the stock runner get the same C++ build settings
_build_command = runner.Verilator._build_command


def _tuned_build_command(self):
    return tune_build(_build_command(self))


runner.Verilator._build_command = _tuned_build_command


# WORKER SCHEDULE
# Testbench builds take longer than most tests, and the tests of one bench wait for its
# build. Every bench therefore starts its build at once, the slowest first, and the tests
# of the slowest benches run last, when their builds are done.
SLOW_BENCHES = ["dv/top/", "dv/unit/core/", "dv/unit/datapath/", "dv/unit/enc/",
                "dv/unit/rate_recovery/", "dv/unit/planner/"]


def bench_of(nodeid):
    path, _, name = nodeid.partition("::")
    build = re.search(r"(?<![a-z])(large|small)(?![a-z])", name)
    return path, build.group(1) if build else ""


def slowness(nodeid):
    path = nodeid.partition("::")[0]
    for rank, prefix in enumerate(SLOW_BENCHES):
        if path.startswith(prefix):
            return rank
    return len(SLOW_BENCHES)


def schedule_order(nodeids):
    """Indices of the node ids: the first test of every bench, then the others."""
    first = {}
    for index, nodeid in enumerate(nodeids):
        first.setdefault(bench_of(nodeid), index)
    starters = sorted(first.values(), key=lambda index: (slowness(nodeids[index]), index))
    chosen = set(starters)
    rest = sorted((index for index in range(len(nodeids)) if index not in chosen),
                  key=lambda index: (-slowness(nodeids[index]), index))
    return starters + rest


@pytest.hookimpl(optionalhook=True)
def pytest_xdist_make_scheduler(config, log):
    from xdist.scheduler import LoadScheduling

    class BuildFirstScheduling(LoadScheduling):
        def schedule(self):
            if self.collection is None and self.collection_is_completed \
                    and self._check_nodes_have_same_collection():
                collection = next(iter(self.node2collection.values()))
                if len(collection) >= 2 * len(self.nodes):
                    self.collection = collection
                    self.pending[:] = schedule_order(collection)
                    # Two tests a worker, so that it always knows its next one
                    self.maxschedchunk = 1
                    for node in self.nodes:
                        self._send_tests(node, 2)
                    return
            super().schedule()

    return BuildFirstScheduling(config, log)
