import fcntl
import hashlib
import json
import os
import shutil
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, VerilatorControlFile

from .pkg import REPO

BUILD_ROOT = Path(os.environ.get("GSK_TB_BUILD", REPO / "build" / "tb"))
TB_DIR = REPO / "dv" / "tb"

# Assertions on, X state randomized so nothing relies on initial values. The common
# wrappers are also a library folder, so a wrapper missing from a file list still resolves.
# Warnings are make lint's job (Verilator -Wall on every build), so they are printed here
# but do not stop a test build.
RANDOM_STATE_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
BUILD_ARGS = RANDOM_STATE_ARGS + ["-y", str(REPO / "rtl" / "common"), "-Wno-fatal"]

# Every test build counts lines, branches and cover properties, so make coverage only
# merges what make test left (GSK_COVERAGE=0 builds without them). Toggle coverage is not
# a target and is left out.
COVERAGE = os.environ.get("GSK_COVERAGE", "1") != "0"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"] if COVERAGE else []
COVERAGE_DATA = Path(os.environ.get("GSK_COVERAGE_DATA", REPO / "build" / "coverage" / "data"))
COVER_DIR = REPO / "dv" / "coverage"

# Cover bind modules and the RTL module that each binds to
COVER_BINDS = {"gsk_core_cover.sv": "gsk_core.sv", "gsk_front_cover.sv": "gsk_rate_recovery.sv"}


# C++ build of the Verilated model. The largest always blocks unroll into functions of
# about 20,000 lines, which gcc takes many minutes to compile at the default -Os. At -O1
# they compile several times faster, and the tests run about as fast.
CXX_OPT = os.environ.get("GSK_CXX_OPT", "-O1")
MAKE_ARGS = [f"OPT_FAST={CXX_OPT}", f"OPT_GLOBAL={CXX_OPT}"]


def build_jobs():
    """Parallel C++ jobs of one testbench build (GSK_BUILD_JOBS, else 2).

    Every worker starts a build at the beginning of a run, so the workers already fill
    the cores, and more jobs a build would only add memory.
    """
    return int(os.environ.get("GSK_BUILD_JOBS", 2))


# Object cache for the C++ build, used when ccache is installed (GSK_CCACHE=0 turns it
# off). Mutant copies of the tree change one RTL line, so most of their C++ files are the
# same as those of the testbench already built, and ccache serves them. The cache is kept
# under build/ccache unless CCACHE_DIR is set. It is set here, at import, because the
# cocotb runner takes its build environment before it asks for the build command.
OBJECT_CACHE = os.environ.get("GSK_CCACHE", "1") != "0" and shutil.which("ccache") is not None
if OBJECT_CACHE:
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))


def object_cache():
    return ["OBJCACHE=ccache"] if OBJECT_CACHE else []


def relative_sources(command):
    """Pass repository files to Verilator relative to its output folder.

    Verilator writes source names into the C++ (assertion messages, scopes), so absolute
    paths would make every file of a mutant copy differ from the original build. The
    output folder sits at the same depth in both, so relative names are equal.
    """
    if "-Mdir" not in command:
        return command
    mdir = Path(command[command.index("-Mdir") + 1])
    root = str(REPO) + os.sep
    out = []
    for arg in command:
        prefix = next((flag for flag in ("-I", "") if arg.startswith(flag + root)), None)
        if prefix is None:
            out.append(arg)
        else:
            out.append(prefix + os.path.relpath(arg[len(prefix):], mdir))
    return out


def tune_build(commands):
    """Set the job count, optimization and object cache of a Verilator build."""
    commands = [relative_sources(list(commands[0]))] + list(commands[1:])
    make = list(commands[-1])
    if make and make[0] == "make":
        if "-j" in make:
            make[make.index("-j") + 1] = str(build_jobs())
        make += [arg for arg in MAKE_ARGS + object_cache() if arg not in make]
        commands = list(commands[:-1]) + [make]
    return commands


class TestbenchVerilator(Verilator):
    """Verilator runner that keeps only the signals a bench names public.

    The stock runner makes every signal public, which stops Verilator from optimizing a
    design of this size. A bench lists its internal probes in a control file instead.
    """

    def _build_command(self):
        commands = tune_build(super()._build_command())
        commands[0] = [("--public-depth" if arg == "--public-flat-rw" else arg)
                       for arg in commands[0]]
        commands[0].insert(commands[0].index("--public-depth") + 1, "1")
        return commands


def read_file_list(path):
    """Sources of a .f file list (paths relative to the repository root)."""
    out = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith(("+", "-")):
            continue
        out.append(REPO / line)
    return out


def unit_sources(*units):
    """Packages, the common wrappers and the files of the given rtl/ folders."""
    packages = [REPO / "rtl" / "pkg" / "gsk_pkg.sv"]
    packages += sorted(p for p in (REPO / "rtl" / "pkg").glob("*_pkg.sv") if p not in packages)
    common_list = REPO / "rtl" / "common" / "common.f"
    common = read_file_list(common_list) if common_list.exists() else sorted(
        (REPO / "rtl" / "common").glob("*.sv"))
    sources = []
    for unit in units:
        folder = REPO / "rtl" / unit
        file_list = folder / f"{unit}.f"
        files = read_file_list(file_list) if file_list.exists() else sorted(folder.glob("*.sv"))
        sources += sorted((p for p in files if p.name.endswith("_pkg.sv")), key=str)
        sources += [p for p in files if not p.name.endswith("_pkg.sv")]
    return packages + common + sources


def top_sources():
    file_list = REPO / "rtl" / "gsk.f"
    if not file_list.exists():
        raise FileNotFoundError("rtl/gsk.f is missing: the top level is not assembled yet")
    return read_file_list(file_list)


def cover_sources(sources):
    """Cover bind modules whose target module is among the sources."""
    if not COVERAGE:
        return []
    names = {Path(p).name for p in sources}
    return [COVER_DIR / bind for bind, target in COVER_BINDS.items() if target in names]


def stock_build_args(*extra):
    """Options of a bench that builds with the stock cocotb runner."""
    return RANDOM_STATE_ARGS + COVERAGE_ARGS + list(extra)


def sim_plusargs(bench, build_name, testcase, seed=1, reset_values=2):
    """Random initial state from the seed, and the coverage data file of the run.

    A marker that names the pytest item is written before the run and the simulator writes
    the data file at its end, so make coverage can tell a run that left no data.
    """
    plusargs = [f"+verilator+rand+reset+{reset_values}", f"+verilator+seed+{seed}"]
    if COVERAGE:
        folder = COVERAGE_DATA / build_name
        folder.mkdir(parents=True, exist_ok=True)
        data = folder / f"{bench}-{testcase}.dat"
        if data.exists():
            data.unlink()
        item = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
        (folder / f"{bench}-{testcase}.run").write_text(item + "\n")
        plusargs.append(f"+verilator+coverage+file+{data}")
    return plusargs


def _stamp(sources, defines, toplevel):
    digest = hashlib.sha256()
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    digest.update(repr((sorted(defines.items()), toplevel, BUILD_ARGS, COVERAGE_ARGS,
                        MAKE_ARGS)).encode())
    return digest.hexdigest()


def build(bench, build_name, toplevel, sources, defines=None):
    """Build once per bench and configuration; parallel workers share it under a lock."""
    defines = dict(defines or {})
    if build_name == "small":
        defines["GSK_BUILD_SMALL"] = 1
    build_dir = BUILD_ROOT / f"{bench}-{build_name}" / "sim"
    build_dir.mkdir(parents=True, exist_ok=True)
    sources = list(sources) + cover_sources(sources)
    missing = [str(p) for p in sources if not Path(p).exists()]
    if missing:
        raise FileNotFoundError(f"missing sources: {missing}")
    stamp = _stamp(sources, defines, toplevel)
    runner = TestbenchVerilator()
    with open(build_dir / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = build_dir / "stamp"
        if not (stamp_file.exists() and stamp_file.read_text() == stamp
                and (build_dir / toplevel).exists()):
            tagged = [VerilatorControlFile(str(p)) if str(p).endswith(".vlt") else str(p)
                      for p in sources]
            runner.build(sources=tagged, hdl_toplevel=toplevel,
                         build_dir=build_dir, defines=defines,
                         build_args=BUILD_ARGS + COVERAGE_ARGS,
                         timescale=("1ns", "1ps"), always=True)
            stamp_file.write_text(stamp)
    return runner, build_dir


def run(bench, build_name, toplevel, sources, test_module, testcase, extra_env=None, seed=1,
        reset_values=2, name=None):
    """Run one cocotb test in its own folder; returns the figures the test wrote.

    name tells apart runs of one testcase with different settings (a stimulus seed in
    extra_env), for their folders and coverage data. seed is the cocotb seed and the
    Verilator seed of the random initial state. GSK_STATE_SEED replaces the second only,
    so that a test can be run from other start states with the same stimulus.
    """
    name = name or testcase
    state = int(os.environ.get("GSK_STATE_SEED", seed))
    runner, build_dir = build(bench, build_name, toplevel, sources)
    test_dir = BUILD_ROOT / f"{bench}-{build_name}" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    figures = test_dir / "figures.json"
    if figures.exists():
        figures.unlink()
    for folder in (str(TB_DIR), str(Path(test_module).parent)):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    env = {"GSK_BUILD": build_name}
    env.update(extra_env or {})
    for variable in ("GSK_LONG",):
        if variable in os.environ:
            env[variable] = os.environ[variable]
    try:
        runner.test(hdl_toplevel=toplevel, hdl_toplevel_lang="verilog",
                    test_module=Path(test_module).stem,
                    testcase=testcase, build_dir=build_dir, test_dir=test_dir, extra_env=env,
                    seed=seed,
                    plusargs=sim_plusargs(bench, build_name, name, state, reset_values))
    finally:
        if figures.exists():
            print(f"{bench} {build_name} {name}: {figures.read_text()}")
    return json.loads(figures.read_text()) if figures.exists() else {}


def write_figures(figures):
    """Called inside a test: figures for the runner to print."""
    Path("figures.json").write_text(json.dumps(figures, indent=1, default=str))
