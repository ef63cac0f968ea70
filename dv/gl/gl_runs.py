import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import Icarus

HERE = Path(__file__).resolve().parent
DV = HERE.parent
sys.path[:0] = [str(DV / "tb"), str(DV / "top"), str(HERE)]

from gsk_tb import runner  # noqa: E402
from gsk_tb.pkg import REPO, package  # noqa: E402

BUILD_ROOT = Path(os.environ.get("GSK_GL_BUILD", REPO / "build" / "gl"))
MACROS = sorted(HERE.glob("fake*.sv"))
FLOPS = sorted(HERE.glob("DFF*.sv"))
SEED = 1


def netlists():
    """The netlist of gsk_top and that of its decoder core, which the top keeps as a black box."""
    paths = []
    for variable in ("GSK_GL_CORE_NETLIST", "GSK_GL_NETLIST"):
        path = os.environ.get(variable)
        if not path or not Path(path).exists():
            pytest.fail(f"no netlist at {variable}={path!r} (make gl builds it)")
        paths.append(Path(path))
    return paths


def cell_models(simulator):
    """The platform's ASAP7 cell models. Verilator takes the flops from dv/gl instead,
    because it updates the platform's sequential UDPs before other flops sample the edge."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        pytest.fail("FLOW_HOME is not set. Point it at the flow directory of the OpenROAD flow, "
                    "which holds the ASAP7 cell models.")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    missing = [str(path) for path in models if not path.exists()]
    if missing or len(models) < 6:
        pytest.fail(f"ASAP7 cell models missing under {cells}: {missing}")
    if simulator == "verilator":
        models = [path for path in models if "_SEQ_" not in path.name] + FLOPS
    return models


def reduced_cfg_literal():
    """The reduced configuration as a packed constant, because Verilator's -G takes no struct."""
    cfg = package().configs["GskCfgReduced"]
    fields = ["NumPaths", "NumCores", "NumPe", "NMaxLog2", "BufWords"]
    value = 0
    for name in fields:
        value = (value << 32) | cfg[name]
    return f"{32 * len(fields)}'h{value:0{8 * len(fields)}x}"


def run_cocotb(sim, build_dir, sources, testcase, build_args, plusargs):
    build_dir.mkdir(parents=True, exist_ok=True)
    sim.build(sources=[str(path) for path in sources], hdl_toplevel="gsk_top",
              build_dir=build_dir, build_args=build_args, timescale=("1ns", "1ps"))
    test_dir = build_dir.parent / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    results = sim.test(hdl_toplevel="gsk_top", hdl_toplevel_lang="verilog",
                       test_module="gl_tests", testcase=testcase, build_dir=build_dir,
                       test_dir=test_dir, extra_env={"GSK_BUILD": "reduced"}, seed=SEED,
                       plusargs=plusargs)
    figures = test_dir / "figures.json"
    if figures.exists():
        print(f"{testcase}: {figures.read_text()}")
    return results


VERILATOR_ARGS = ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint",
                  "-Wno-style"]
VERILATOR_PLUSARGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]


def test_decode_netlist():
    sources = cell_models("verilator") + MACROS + netlists()
    run_cocotb(runner.TestbenchVerilator(), BUILD_ROOT / "verilator-netlist" / "sim", sources,
               "test_gl_decode", VERILATOR_ARGS, VERILATOR_PLUSARGS)


def test_decode_rtl():
    """The same test on the RTL at the reduced configuration, to tell netlist faults apart."""
    sources = runner.top_sources()
    args = VERILATOR_ARGS + ["--assert", "-y", str(REPO / "rtl" / "common"),
                             f"-GCfg={reduced_cfg_literal()}"]
    run_cocotb(runner.TestbenchVerilator(), BUILD_ROOT / "verilator-rtl" / "sim", sources,
               "test_gl_decode", args, VERILATOR_PLUSARGS)


def test_from_x_netlist():
    sources = cell_models("icarus") + MACROS + netlists()
    run_cocotb(Icarus(), BUILD_ROOT / "icarus-netlist" / "sim", sources, "test_gl_from_x",
               [], [])


def test_decode_netlist_icarus():
    """The decode test on the netlist in Icarus, from unknown state."""
    sources = cell_models("icarus") + MACROS + netlists()
    run_cocotb(Icarus(), BUILD_ROOT / "icarus-netlist" / "sim", sources, "test_gl_decode", [], [])
