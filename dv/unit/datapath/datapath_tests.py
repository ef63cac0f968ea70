"""Smoke tests of the SCL datapath through the decoder core, checked against the Python model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from gsk_tb import model
from gsk_tb.clock import CLOCK_PERIOD_NS
from gsk_tb.pkg import build as build_sizes
from gsk_tb.pkg import package
from gsk_tb.runner import write_figures

BUILD = build_sizes(os.environ.get("GSK_BUILD", "large"))
PKG = package((BUILD.define,) if BUILD.define else ())
RNTI = 0x4A5B
RESULT_LIMIT = 20000
CYCLE_TARGET = {"large": 700, "small": 1200}
TASK_CANCELLED = 2
TASK_PARITY = 1


async def reset(dut):
    # Reset is asserted before the first clock edge, so no assertion samples random state.
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
    for name in ("task_valid_i", "cancel_valid_i", "cancel_tag_i", "plan_wr_valid_i", "plan_wr_i",
                 "chan_wr_valid_i", "chan_wr_slot_i", "chan_wr_row_i", "chan_wr_data_i",
                 "parity_inject_i", "task_i"):
        getattr(dut, name).value = 0
    dut.result_ready_i.value = 1
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def load(dut, plan, llrs, slot):
    layout = PKG["gsk_plan_wr_t"]
    for entry in model.plan_entries(plan, slot):
        dut.plan_wr_valid_i.value = 1
        dut.plan_wr_i.value = layout.pack(entry)
        await RisingEdge(dut.clk_i)
    dut.plan_wr_valid_i.value = 0
    for number, row in enumerate(model.channel_rows(llrs, BUILD.row_llrs)):
        word = 0
        for index, value in enumerate(row):
            word |= (value & 0x7F) << (7 * index)
        dut.chan_wr_valid_i.value = 1
        dut.chan_wr_slot_i.value = slot
        dut.chan_wr_row_i.value = number
        dut.chan_wr_data_i.value = word
        await RisingEdge(dut.clk_i)
    dut.chan_wr_valid_i.value = 0


async def submit(dut, plan, tag, slot, list_size, rnti=(RNTI,), limit=None, scale=0):
    rntis = list(rnti) + [0] * (4 - len(rnti))
    fields = dict(tag=tag, chan_slot=slot, plan_slot=slot, n_log2=plan.n_log2, k=plan.k, a=plan.a,
                  list_log2=list_size.bit_length() - 1, rnti_valid=(1 << len(rnti)) - 1,
                  rnti=rntis, scale=scale, limit_enable=int(limit is not None),
                  base_factor=limit.base_factor if limit else 0,
                  slope_factor=limit.slope_factor if limit else 0)
    dut.task_i.value = PKG["gsk_task_t"].pack(fields)
    dut.task_valid_i.value = 1
    while True:
        await FallingEdge(dut.clk_i)
        ready = int(dut.task_ready_o.value)
        await RisingEdge(dut.clk_i)
        if ready:
            break
    dut.task_valid_i.value = 0


async def collect(dut, count):
    results = []
    for _ in range(RESULT_LIMIT):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.result_valid_o.value):
            results.append(PKG["gsk_task_result_t"].unpack(int(dut.result_o.value)))
            if len(results) == count:
                await RisingEdge(dut.clk_i)
                return results
    raise AssertionError(f"only {len(results)} of {count} results within {RESULT_LIMIT} cycles")


def compare(result, want, list_size):
    errors = []
    if result["status"] != 0:
        errors.append(f"status {result['status']}")
    if bool(result["detected"]) != bool(want.detected):
        errors.append(f"detected {result['detected']} want {want.detected}")
    pairs = [("payload", want.payload_int if want.detected else 0),
             ("rnti_index", want.rnti_index), ("metric", want.metric),
             ("selected_path", want.selected_path), ("et_index", want.et_index)]
    for name, value in pairs:
        if int(result[name]) != int(value):
            errors.append(f"{name} {result[name]:#x} want {int(value):#x}")
    metrics = [int(m) for m in result["path_metrics"]]
    if metrics != [int(m) for m in want.path_metrics]:
        errors.append(f"path_metrics {metrics} want {list(want.path_metrics)}")
    return errors


def dci_case(rng, a, e, es_n0_db, rnti=RNTI, n_max_log2=9):
    plan = model.dci_plan(a, e, n_max_log2)
    payload = rng.integers(0, 2, a)
    bits = model.stimulus.dci_encode(payload, rnti, e, n_max_log2)
    llrs = model.recover(model.qpsk_llrs(bits, es_n0_db, rng), plan)
    return plan, llrs


async def run_one(dut, plan, llrs, list_size, tag, slot=0, **kwargs):
    await load(dut, plan, llrs, slot)
    await submit(dut, plan, tag, slot, list_size, **kwargs)
    (result,) = await collect(dut, 1)
    want = model.expected(plan, llrs, list_size, rnti=kwargs.get("rnti", (RNTI,)))
    return result, want


@cocotb.test()
async def test_target_code(dut):
    """N=512, K=64, AL4 puncturing at full list size: clean and noisy, against the model."""
    await reset(dut)
    rng = np.random.default_rng(7)
    figures = {}
    failures = []
    cases = [("clean", 8.0), ("weak", -5.0), ("weak", -6.0), ("weak", -7.0), ("weak", -7.0),
             ("noise", 0.0), ("noise", 0.0)]
    plan = model.dci_plan(40, 432)
    for index, (kind, es_n0_db) in enumerate(cases):
        if kind == "noise":
            llrs = model.recover(model.noise_llrs(432, es_n0_db, rng), plan)
        else:
            plan, llrs = dci_case(rng, 40, 432, es_n0_db)
        result, want = await run_one(dut, plan, llrs, BUILD.num_paths, tag=index + 1)
        errors = compare(result, want, BUILD.num_paths)
        name = f"{index}_{kind}_{es_n0_db}dB"
        figures[name] = dict(cycles=int(result["cycles"]), detected=bool(want.detected),
                             et_index=int(want.et_index))
        if errors:
            failures.append(f"{name}: {errors}")

    # a scaled limit that kills paths on the way
    plan, llrs = dci_case(rng, 40, 432, -6.0)
    scale = model.llr_scale(plan, llrs)
    for index, limit in enumerate((model.Limit(1, 8), model.Limit(4, 30))):
        await load(dut, plan, llrs, 1)
        await submit(dut, plan, 20 + index, 1, BUILD.num_paths, limit=limit, scale=scale)
        (result,) = await collect(dut, 1)
        want = model.expected(plan, llrs, BUILD.num_paths, rnti=(RNTI,), limit=limit)
        errors = compare(result, want, BUILD.num_paths)
        name = f"limit_{limit.base_factor}_{limit.slope_factor}"
        figures[name] = dict(cycles=int(result["cycles"]), et_index=int(want.et_index))
        if errors:
            failures.append(f"{name}: {errors}")
    write_figures(figures)
    assert not failures, failures
    assert figures["0_clean_8.0dB"]["cycles"] <= CYCLE_TARGET[BUILD.name], figures


@cocotb.test()
async def test_code_lengths(dut):
    """Other code lengths and list sizes, down to N=32 without a CRC."""
    await reset(dut)
    rng = np.random.default_rng(11)
    failures = []
    cases = [(12, 108, 2.0, 9), (20, 216, 1.0, 9), (60, 864, 0.0, 9), (100, 1728, -2.0, 10)]
    tag = 1
    for a, e, snr, n_max_log2 in cases:
        if n_max_log2 > BUILD.n_max_log2:
            continue
        plan, llrs = dci_case(rng, a, e, snr, n_max_log2=n_max_log2)
        if plan.n > BUILD.n_max:
            continue
        for list_size in (1, 2, BUILD.num_paths):
            result, want = await run_one(dut, plan, llrs, list_size, tag=tag, slot=tag % 2)
            tag += 1
            errors = compare(result, want, list_size)
            if errors:
                failures.append(f"A={a} E={e} L={list_size}: {errors}")
    plan = model.plain_plan(32, 12)
    llrs = rng.integers(-20, 21, 32)
    result, want = await run_one(dut, plan, llrs, BUILD.num_paths, tag=tag, rnti=())
    errors = compare(result, want, BUILD.num_paths)
    if errors:
        failures.append(f"N=32 plain: {errors}")
    assert not failures, failures


@cocotb.test()
async def test_cancel_and_parity(dut):
    """A cancel of the running task answers at once; an injected parity error is reported."""
    await reset(dut)
    rng = np.random.default_rng(3)
    plan, llrs = dci_case(rng, 40, 432, 2.0)
    await load(dut, plan, llrs, 0)
    await submit(dut, plan, 5, 0, BUILD.num_paths)
    await ClockCycles(dut.clk_i, 100)
    dut.cancel_valid_i.value = 1
    dut.cancel_tag_i.value = 5
    await RisingEdge(dut.clk_i)
    dut.cancel_valid_i.value = 0
    cancel_cycle = 0
    for cancel_cycle in range(1, 10):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.result_valid_o.value):
            break
    result = PKG["gsk_task_result_t"].unpack(int(dut.result_o.value))
    assert int(dut.result_valid_o.value), "no result within 10 cycles of the cancel"
    assert result["tag"] == 5 and result["status"] == TASK_CANCELLED, result
    await RisingEdge(dut.clk_i)

    # the next task after a cancel decodes exactly
    await submit(dut, plan, 6, 0, BUILD.num_paths)
    (result,) = await collect(dut, 1)
    want = model.expected(plan, llrs, BUILD.num_paths, rnti=(RNTI,))
    errors = compare(result, want, BUILD.num_paths)
    assert not errors, errors

    # parity error injected on a stage write
    await submit(dut, plan, 7, 0, BUILD.num_paths)
    await ClockCycles(dut.clk_i, 20)
    dut.parity_inject_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.parity_inject_i.value = 0
    (result,) = await collect(dut, 1)
    assert result["tag"] == 7 and result["status"] == TASK_PARITY, result
    write_figures({"cancel_to_result_cycles": cancel_cycle})
