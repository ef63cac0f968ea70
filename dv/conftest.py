import fcntl
from pathlib import Path

from cocotb_tools import runner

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
