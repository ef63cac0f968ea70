import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge


async def reset(dut):
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def fifo_random(dut):
    depth = int(os.environ["FIFO_DEPTH"])
    rng = random.Random(11 + depth)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.flush_i.value = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    dut.in_data_i.value = 0
    await reset(dut)
    await ReadOnly()
    assert int(dut.in_ready_o.value) == 0, "ready in the cycle reset ends"
    await RisingEdge(dut.clk_i)

    model = deque()
    popped = 0
    full_seen = 0
    for cycle in range(4000):
        if cycle == 2000:
            # Reset in mid-traffic: nothing is taken while it is asserted.
            dut.in_valid_i.value = 1
            dut.rst_ni.value = 0
            for _ in range(3):
                await ReadOnly()
                assert int(dut.in_ready_o.value) == 0 and int(dut.out_valid_o.value) == 0
                await RisingEdge(dut.clk_i)
            dut.rst_ni.value = 1
            await ReadOnly()
            assert int(dut.in_ready_o.value) == 0
            await RisingEdge(dut.clk_i)
            model.clear()
        flush = rng.random() < 0.01
        in_valid = rng.random() < (0.8 if cycle % 400 < 200 else 0.3)
        out_ready = rng.random() < (0.3 if cycle % 400 < 200 else 0.8)
        data = rng.getrandbits(16)
        dut.flush_i.value = int(flush)
        dut.in_valid_i.value = int(in_valid)
        dut.in_data_i.value = data
        dut.out_ready_i.value = int(out_ready)
        await ReadOnly()
        assert int(dut.count_o.value) == len(model), f"cycle {cycle}"
        assert int(dut.in_ready_o.value) == (len(model) < depth)
        assert int(dut.out_valid_o.value) == (len(model) > 0)
        if len(model) == depth:
            full_seen += 1
        pop = out_ready and len(model) > 0
        push = in_valid and len(model) < depth
        if len(model) > 0:
            assert int(dut.out_data_o.value) == model[0], f"cycle {cycle}"
        await RisingEdge(dut.clk_i)
        if flush:
            model.clear()
            continue
        if pop:
            model.popleft()
            popped += 1
        if push:
            model.append(data)
    assert popped > 500
    assert full_seen > 20


def first_from(req, pointer, count):
    for offset in range(count):
        index = (pointer + offset) % count
        if (req >> index) & 1:
            return index
    return None


@cocotb.test()
async def rr_arb_random(dut):
    count = int(os.environ["ARB_REQS"])
    rng = random.Random(5 + count)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.req_i.value = 0
    dut.advance_i.value = 0
    await reset(dut)

    pointer = 0
    grants = [0] * count
    for cycle in range(3000):
        req = rng.getrandbits(count) if rng.random() < 0.7 else (1 << count) - 1
        advance = rng.random() < 0.7
        dut.req_i.value = req
        dut.advance_i.value = int(advance)
        await ReadOnly()
        winner = first_from(req, pointer, count)
        expected = 0 if winner is None else 1 << winner
        assert int(dut.gnt_o.value) == expected, f"cycle {cycle} req {req:b} pointer {pointer}"
        await RisingEdge(dut.clk_i)
        if advance and winner is not None:
            pointer = (winner + 1) % count
            grants[winner] += 1
    assert min(grants) > 100
