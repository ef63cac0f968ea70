import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from gsk_model import planner  # noqa: E402
from gsk_model.banks import BankTable  # noqa: E402
from gsk_model.decoder import Limit, ListDecoder, _Terminated  # noqa: E402

PENALTY_W = 17
PENALTY_MAX = (1 << PENALTY_W) - 1
METRIC_W = 16
OFFSET_MAX = 0xFFFFFF
MAX_PATHS = 8
REC_MAX = 63
PASS_FROZEN, PASS_INFO, PASS_CRC = 0, 1, 2
FORK_LATENCY = 5
PLAIN_LATENCY = 3
SEED = int(os.environ.get("PATH_MGR_SEED", "1"))


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= (int(value) & ((1 << width) - 1)) << (index * width)
    return out


class Bench:
    """Drives the path controller and its bank table, and checks both against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.paths = int(dut.num_paths_o.value)
        self.path_w = max(1, (self.paths - 1).bit_length())
        self.stages = len(dut.u_bank_table.pointer_q.value) // (self.paths * self.path_w)
        self.count_w = self.paths.bit_length()
        self.latency = {PASS_INFO: [], PASS_FROZEN: [], PASS_CRC: []}

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in ("start_i", "cancel_i", "pass_valid_i", "final_i", "alloc_valid_i"):
            getattr(dut, name).value = 0
        for name in ("n_log2_i", "a_i", "list_log2_i", "scale_i", "limit_enable_i", "base_factor_i",
                     "slope_factor_i", "gate_factor_i", "rnti_valid_i", "rnti_i", "crc_init_i", "pass_kind_i", "pass_is_crc_i",
                     "pass_index_i", "pass_row_i", "pass_leaf_i", "pass_hd_i", "pass_base_i",
                     "pass_flip_i", "lookup_stage_i", "alloc_stage_i", "alloc_mask_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await Timer(25, unit="ns")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # TASK
    async def start(self, plan, list_size, rnti, rnti_valid, limit=None, scale=0, gate_factor=0):
        """limit: the model's Limit, or None for LIMIT_ENABLE clear. scale: S of the task."""
        dut = self.dut
        assert list_size <= self.paths
        self.plan = plan
        self.list_size = list_size
        self.model = ListDecoder(plan, list_size, rnti, rnti_valid, scale, limit,
                                 gate_factor=gate_factor)
        self.banks = BankTable(self.stages, list_size)
        self.et_index = plan.n
        self.terminated = False
        rnti = list(rnti) + [0] * (4 - len(rnti))
        dut.n_log2_i.value = plan.n_log2
        dut.a_i.value = plan.a
        dut.list_log2_i.value = list_size.bit_length() - 1
        dut.scale_i.value = scale
        dut.limit_enable_i.value = int(limit is not None)
        dut.base_factor_i.value = limit.base_factor if limit else 0
        dut.slope_factor_i.value = limit.slope_factor if limit else 0
        dut.gate_factor_i.value = gate_factor
        dut.rnti_valid_i.value = self.model.rnti_valid
        dut.rnti_i.value = pack(rnti, 16)
        dut.crc_init_i.value = plan.crc_init
        dut.start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        self.check_state()

    async def cancel(self):
        self.dut.cancel_i.value = 1
        await FallingEdge(self.dut.clk_i)
        self.dut.cancel_i.value = 0

    async def run_pass(self, kind, leaf, hd, base, flip, info=None):
        """One pass through the RTL; returns the response fields."""
        dut = self.dut
        pad = [0] * (self.paths - len(hd))
        dut.pass_kind_i.value = kind
        dut.pass_leaf_i.value = leaf
        dut.pass_hd_i.value = pack(list(hd) + pad, 1)
        dut.pass_base_i.value = pack(list(base) + pad, PENALTY_W)
        dut.pass_flip_i.value = pack(list(flip) + pad, PENALTY_W)
        dut.pass_is_crc_i.value = int(info.is_crc) if info else 0
        dut.pass_index_i.value = info.index if info else 0
        dut.pass_row_i.value = info.row if info else 0
        dut.pass_valid_i.value = 1
        # pass_ready_o follows pass_leaf_i in the same cycle, so it is read after the inputs settle
        await Timer(1, unit="ns")
        waited = 0
        while not int(dut.pass_ready_o.value):
            await FallingEdge(dut.clk_i)
            await Timer(1, unit="ns")
            waited += 1
            assert waited < 20, "pass never accepted"
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 0
        cycles = 1
        while not int(dut.rsp_valid_o.value):
            await FallingEdge(dut.clk_i)
            cycles += 1
            assert cycles < 40, "no response to the pass"
        self.latency[kind].append(cycles)
        rsp = dict(
            parent=[field(int(dut.rsp_parent_o.value), l, self.path_w) for l in range(self.paths)],
            bit=[field(int(dut.rsp_bit_o.value), l, 1) for l in range(self.paths)],
            active=[field(int(dut.rsp_active_o.value), l, 1) for l in range(self.paths)],
            none=int(dut.rsp_none_o.value),
        )
        await FallingEdge(dut.clk_i)
        assert not int(dut.rsp_valid_o.value), "response longer than one cycle"
        return rsp

    # PASSES CHECKED AGAINST THE MODEL
    async def fork(self, leaf, hd, base, flip, info):
        rsp = await self.run_pass(PASS_INFO, leaf, hd, base, flip, info)
        size = self.list_size
        try:
            parent, bit = self.model.fork(np.array(hd), np.array(base), np.array(flip), leaf)
            self.model._decide(leaf, bit)
            none = False
        except _Terminated:
            parent, bit, none = [-1] * size, [0] * size, True
        self.compare_response(rsp, parent, bit, none, leaf)
        return rsp

    async def plain(self, kind, leaf, hd, base, info=None, magnitude=None):
        # A CRC pass carries abs(lambda) on the flip lanes, 1 for every path unless given.
        if kind == PASS_CRC:
            flip = list(magnitude) if magnitude is not None else [1] * len(base)
            assert all(m > 0 for m, b in zip(flip, hd) if b), "lambda < 0 needs abs(lambda) > 0"
        else:
            flip = [0] * len(base)
        rsp = await self.run_pass(kind, leaf, hd, base, flip, info)
        size = self.list_size
        try:
            if kind == PASS_CRC:
                llr = np.where(np.array(hd) == 1, -np.array(flip), np.array(flip))
                bits = self.model.plain(np.array(base), leaf, info.index, llr)
            else:
                self.model.plain(np.array(base), leaf)
            none = False
        except _Terminated:
            none = True
        active = self.model.active if not none else [False] * size
        parent = [l if active[l] else -1 for l in range(size)]
        if kind == PASS_CRC and not none:
            bit = [int(b) for b in bits]
        else:
            bit = [hd[l] if kind == PASS_CRC else 0 for l in range(size)]
        self.compare_response(rsp, parent, bit, none, leaf)
        return rsp

    def compare_response(self, rsp, parent, bit, none, leaf):
        where = f"pass at leaf {leaf}"
        assert rsp["none"] == int(none), f"{where}: none {rsp['none']}, model {none}"
        for l in range(self.paths):
            expected_active = l < self.list_size and parent[l] >= 0
            assert rsp["active"][l] == int(expected_active), (
                f"{where}: active {rsp['active']}, model parents {list(parent)}")
            if expected_active:
                assert rsp["parent"][l] == parent[l], (
                    f"{where}: parents {rsp['parent']}, model {list(parent)}")
                assert rsp["bit"][l] == int(bit[l]), f"{where}: bits {rsp['bit']}, model {bit}"
        if none and not self.terminated:
            self.terminated = True
            self.et_index = leaf
        self.banks.clone([parent[l] if l < len(parent) else -1 for l in range(self.list_size)])
        self.check_state()

    def check_state(self):
        """Internal metrics, offset, CRC states, masks and bank tables against the model."""
        dut = self.dut
        ctrl = dut.u_path_ctrl
        model = self.model
        active = int(ctrl.active_q.value)
        if self.terminated:
            assert active == 0
            return
        metric = int(ctrl.metric_q.value)
        crc = int(ctrl.crc_q.value)
        mask = int(ctrl.mask_q.value)
        assert int(ctrl.offset_q.value) == model.offset, (
            f"offset {int(ctrl.offset_q.value)}, model {model.offset}")
        for l in range(self.paths):
            expected = l < self.list_size and bool(model.active[l])
            assert field(active, l, 1) == int(expected), f"active path {l}"
            if expected:
                assert field(metric, l, METRIC_W) == model.metric[l], (
                    f"metric of path {l}: {field(metric, l, METRIC_W)}, model {model.metric[l]}")
                assert field(crc, l, 24) == model.crc[l], f"CRC state of path {l}"
                assert field(mask, l, 4) == model.mask[l], f"RNTI mask of path {l}"
        self.check_banks()

    def check_banks(self):
        table = self.dut.u_bank_table
        pointer = int(table.pointer_q.value)
        count = int(table.count_q.value)
        free = int(table.free_q.value)
        refcounts = self.banks.refcounts()
        for stage in range(self.stages):
            for l in range(self.list_size):
                if self.banks.active[l]:
                    got = field(pointer, stage * self.paths + l, self.path_w)
                    assert got == self.banks.table[stage, l], (
                        f"stage {stage} path {l}: bank {got}, model {self.banks.table[stage, l]}")
            for bank in range(self.paths):
                got = field(count, stage * self.paths + bank, self.count_w)
                want = int(refcounts[stage, bank]) if bank < self.list_size else 0
                assert got == want, f"stage {stage} bank {bank}: count {got}, model {want}"
                assert field(free, stage * self.paths + bank, 1) == int(want == 0), (
                    f"stage {stage} bank {bank}: free bit against count {want}")

    async def alloc(self, stage, mask):
        dut = self.dut
        dut.alloc_stage_i.value = stage
        dut.alloc_mask_i.value = pack(mask, 1)
        dut.alloc_valid_i.value = 1
        await Timer(1, unit="ns")
        banks = [field(int(dut.alloc_bank_o.value), l, self.path_w) for l in range(self.paths)]
        await FallingEdge(dut.clk_i)
        dut.alloc_valid_i.value = 0
        expected = self.banks.alloc(stage, mask[:self.list_size])
        for l in range(self.list_size):
            if mask[l] and self.banks.active[l]:
                assert banks[l] == expected[l], f"alloc stage {stage}: {banks}, model {expected}"
        self.check_banks()
        return banks

    async def lookup(self, stage):
        self.dut.lookup_stage_i.value = stage
        await Timer(1, unit="ns")
        value = int(self.dut.lookup_bank_o.value)
        await FallingEdge(self.dut.clk_i)
        return [field(value, l, self.path_w) for l in range(self.paths)]

    async def final(self):
        dut = self.dut
        dut.final_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.final_i.value = 0
        cycles = 1
        while not int(dut.result_valid_o.value):
            await FallingEdge(dut.clk_i)
            cycles += 1
            assert cycles < 10, "no result"
        got = dict(
            detected=int(dut.result_detected_o.value),
            payload=int(dut.result_payload_o.value),
            rnti_index=int(dut.result_rnti_index_o.value),
            metric=int(dut.result_metric_o.value),
            path_metrics=[field(int(dut.result_path_metrics_o.value), l, 24)
                          for l in range(MAX_PATHS)],
            selected_path=int(dut.result_selected_path_o.value),
            et_index=int(dut.result_et_index_o.value),
        )
        result = self.model._result(self.et_index)
        want = dict(detected=int(result.detected), payload=result.payload_int,
                    rnti_index=result.rnti_index, metric=result.metric,
                    path_metrics=list(result.path_metrics), selected_path=result.selected_path,
                    et_index=result.et_index)
        assert got == want, f"result {got}\nmodel  {want}"
        await FallingEdge(dut.clk_i)
        return got

    # STIMULUS HELPERS
    def expected_crc_bits(self, j, rng):
        """Per-path decision that passes CRC bit j for one of the RNTIs still in its mask."""
        model = self.model
        bits = []
        for l in range(self.list_size):
            expected = (int(model.crc[l]) >> (23 - j)) & 1
            if j >= 8:
                listed = [r for r in range(4) if (int(model.mask[l]) >> r) & 1]
                if listed:
                    r = rng.choice(listed)
                    expected ^= (model.rnti[r] >> (15 - (j - 8))) & 1
            bits.append(expected)
        return bits


def pass_sequence(plan, rng):
    """Passes of a task: frozen runs cut into rate-0-like passes, one pass per information bit."""
    sequence = []
    info_by_leaf = {bit.leaf: bit for bit in plan.info}
    for leaf in range(plan.n):
        if leaf in info_by_leaf:
            bit = info_by_leaf[leaf]
            sequence.append((PASS_CRC if bit.is_crc else PASS_INFO, leaf, bit))
            continue
        last = leaf + 1 == plan.n or (leaf + 1) in info_by_leaf
        if last or rng.random() < 0.05:
            sequence.append((PASS_FROZEN, leaf, None))
    return sequence


async def run_random_task(bench, rng, plan, list_size, rnti, rnti_valid, style, limit=None,
                          scale=0, gate_factor=0, mismatch=0.1):
    await bench.start(plan, list_size, rnti, rnti_valid, limit, scale, gate_factor)
    size = list_size
    for kind, leaf, info in pass_sequence(plan, rng):
        if bench.terminated:
            break
        if kind == PASS_INFO:
            hd = [rng.randrange(2) for _ in range(size)]
            if style == "ties":
                base = [rng.choice([0, 0, 3]) for _ in range(size)]
                flip = [rng.choice([0, 2, 3, 5]) for _ in range(size)]
            elif style == "huge":
                base = [rng.choice([0, PENALTY_MAX, 40000]) for _ in range(size)]
                flip = [rng.choice([1, PENALTY_MAX, 30000]) for _ in range(size)]
            else:
                base = [rng.choice([0, 0, 0, rng.randrange(200)]) for _ in range(size)]
                flip = [rng.randrange(128) for _ in range(size)]
            await bench.fork(leaf, hd, base, flip, info)
        elif kind == PASS_CRC:
            hd = bench.expected_crc_bits(info.index, rng)
            hd = [b if rng.random() >= mismatch else 1 - b for b in hd]
            base = [rng.choice([0, 0, rng.randrange(100)]) for _ in range(size)]
            magnitude = [rng.choice([1, rng.randrange(1, 128)]) if b else rng.randrange(128)
                         for b in hd]
            await bench.plain(PASS_CRC, leaf, hd, base, info, magnitude)
        else:
            hd = [0] * size
            if style == "huge":
                base = [rng.choice([PENALTY_MAX, 65535, 70000]) for _ in range(size)]
            else:
                base = [rng.choice([0, rng.randrange(60)]) for _ in range(size)]
            await bench.plain(PASS_FROZEN, leaf, hd, base)
        if rng.random() < 0.3 and not bench.terminated:
            stage = rng.randrange(min(bench.stages, plan.n_log2))
            await bench.alloc(stage, [int(x) for x in bench.banks.active] +
                              [0] * (bench.paths - size))
    return await bench.final()


# DIRECTED TESTS
@cocotb.test()
async def selector_ties(dut):
    """Equal fork metrics: lower parent first, then bit 0."""
    bench = Bench(dut)
    await bench.reset()
    plan = planner.dci_plan(40, 432)
    payload = [bit for bit in plan.info if not bit.is_crc]
    size = bench.paths
    await bench.start(plan, size, [0x1234], 1)
    forks = 0
    while sum(bench.model.active) < size:
        rsp = await bench.fork(payload[forks].leaf, [0] * size, [0] * size, [0] * size,
                               payload[forks])
        forks += 1
    # every fork of every path now has metric 0: parents 0..L/2-1 split, bit-1 forks fill the rest
    rsp = await bench.fork(payload[forks].leaf, [0] * size, [0] * size, [0] * size,
                           payload[forks])
    half = size // 2
    assert rsp["parent"] == list(range(half)) + list(range(half)), rsp
    assert rsp["bit"] == [0] * half + [1] * half, rsp
    # equal metrics with hard decision 1: bit 0 is now the worse fork of each parent
    hd = [1] * size
    flip = [7] * size
    rsp = await bench.fork(payload[forks + 1].leaf, hd, [0] * size, flip, payload[forks + 1])
    assert rsp["bit"] == [1] * size, rsp
    # the last place is a tie between bit-1 forks, and the lowest parent takes it
    base = [0] * size
    base[0] = 6
    rsp = await bench.fork(payload[forks + 2].leaf, [0] * size, base, [5] * size,
                           payload[forks + 2])
    assert rsp["parent"][0] == 1 and rsp["bit"][0] == 1, rsp
    assert rsp["parent"][1:] == list(range(1, size)) and rsp["bit"][1:] == [0] * (size - 1), rsp
    await bench.final()


@cocotb.test()
async def index_assignment(dut):
    """Retire, pass on and split in one pass, with the lowest free index for each split."""
    bench = Bench(dut)
    await bench.reset()
    size = bench.paths
    plan = planner.dci_plan(40, 432)
    payload = [bit for bit in plan.info if not bit.is_crc]
    await bench.start(plan, size, [0x1], 1)
    step = 0
    while sum(bench.model.active) < size:
        await bench.fork(payload[step].leaf, [0] * size, [0] * size, [0] * size, payload[step])
        step += 1
    if size == 4:
        # path 0 dies, path 1 splits, path 2 keeps bit 1, path 3 keeps bit 0
        base = [5000, 0, 0, 0]
        flip = [0, 0, 9000, 9000]
        hd = [0, 0, 1, 0]
        rsp = await bench.fork(payload[step].leaf, hd, base, flip, payload[step])
        assert rsp["parent"] == [1, 1, 2, 3] and rsp["bit"] == [1, 0, 1, 0], rsp
    else:
        # paths 0 and 1 die, paths 2 and 4 split, path 3 keeps bit 1, the rest keep bit 0
        base = [5000, 5000, 0, 0, 0] + [1] * (size - 5)
        flip = [0, 0, 0, 9000, 0] + [9000] * (size - 5)
        hd = [0, 0, 0, 1] + [0] * (size - 4)
        rsp = await bench.fork(payload[step].leaf, hd, base, flip, payload[step])
        assert rsp["parent"] == [2, 4, 2, 3, 4] + list(range(5, size)), rsp
        assert rsp["bit"] == [1, 1, 0, 1, 0] + [0] * (size - 5), rsp
    await bench.final()


async def split_then_write(bench, list_size):
    plan = planner.dci_plan(40, 432)
    payload = [bit for bit in plan.info if not bit.is_crc]
    await bench.start(plan, list_size, [0x1], 1)
    step = 0
    while sum(bench.model.active) < list_size:
        await bench.fork(payload[step].leaf, [0] * list_size, [0] * list_size,
                         [0] * list_size, payload[step])
        step += 1
    for stage in range(bench.stages):
        assert (await bench.lookup(stage))[:list_size] == [0] * list_size
    mask = [1] * list_size + [0] * (bench.paths - list_size)
    banks = await bench.alloc(0, mask)
    assert sorted(banks[:list_size]) == list(range(list_size)), banks
    assert banks[0] == 0
    # a second write of the same stage keeps every bank
    again = await bench.alloc(0, mask)
    assert again == banks
    await bench.final()


@cocotb.test()
async def split_then_write_l2_l8(dut):
    """Paths sharing bank 0 write one stage in one cycle and get distinct banks."""
    bench = Bench(dut)
    await bench.reset()
    for list_size in (2, bench.paths):
        await split_then_write(bench, list_size)


@cocotb.test()
async def all_killed_at_first_crc(dut):
    """Every path misses the first CRC bit: no survivor, termination at that leaf."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED)
    plan = planner.dci_plan(40, 432)
    size = bench.paths
    await bench.start(plan, size, [0xBEEF], 1)
    for kind, leaf, info in pass_sequence(plan, rng):
        if kind == PASS_INFO:
            await bench.fork(leaf, [rng.randrange(2) for _ in range(size)], [0] * size,
                             [rng.randrange(20) for _ in range(size)], info)
        elif kind == PASS_FROZEN:
            await bench.plain(PASS_FROZEN, leaf, [0] * size, [rng.randrange(9) for _ in range(size)])
        else:
            hd = [1 - b for b in bench.expected_crc_bits(info.index, rng)]
            rsp = await bench.plain(PASS_CRC, leaf, hd, [0] * size, info)
            assert rsp["none"] == 1 and rsp["active"] == [0] * size
            break
    result = await bench.final()
    assert result["detected"] == 0 and result["et_index"] == leaf
    assert result["path_metrics"] == [OFFSET_MAX] * MAX_PATHS


@cocotb.test()
async def four_rnti_masks(dut):
    """Four listed RNTIs narrowed bit by bit; the match is the lowest consistent one."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 7)
    plan = planner.dci_plan(24, 216)
    rnti = [0x4A5B, 0x4A5A, 0xFFFF, 0x4A5B]
    for trial in range(4):
        size = bench.paths
        await bench.start(plan, size, rnti, 0xF)
        target = rng.randrange(4)
        for kind, leaf, info in pass_sequence(plan, rng):
            if kind == PASS_INFO:
                await bench.fork(leaf, [rng.randrange(2) for _ in range(size)],
                                 [0] * size, [rng.randrange(30) for _ in range(size)], info)
            elif kind == PASS_FROZEN:
                await bench.plain(PASS_FROZEN, leaf, [0] * size,
                                  [rng.randrange(9) for _ in range(size)])
            else:
                j = info.index
                hd = []
                for l in range(size):
                    expected = (int(bench.model.crc[l]) >> (23 - j)) & 1
                    if j >= 8:
                        expected ^= (rnti[target] >> (15 - (j - 8))) & 1
                    hd.append(expected)
                await bench.plain(PASS_CRC, leaf, hd, [0] * size, info)
            if bench.terminated:
                break
        result = await bench.final()
        assert result["detected"] == 1
        assert result["rnti_index"] == [0, 1, 2, 0][target]


def limit_draw(rng, plan):
    """A limit, S and GATE_FACTOR of a task: S at most 63 N, as rate recovery forms it."""
    limit = rng.choice([None, Limit(rng.randrange(256), rng.randrange(256)),
                        Limit(rng.randrange(8), rng.randrange(64))])
    scale = rng.choice([0, rng.randrange(REC_MAX * plan.n + 1), REC_MAX * plan.n])
    gate_factor = rng.choice([0, 0, rng.randrange(256), 255])
    return limit, scale, gate_factor


@cocotb.test()
async def limit_kill(dut):
    """Forks above the scaled limit are not eligible and plain passes kill above it."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 11)
    plan = planner.dci_plan(32, 432)
    top = REC_MAX * plan.n
    first_crc = min(bit.leaf for bit in plan.info if bit.is_crc)
    result = await run_random_task(bench, rng, plan, bench.paths, [0x77], 1, "plain",
                                   Limit(0, 0), top)
    assert result["et_index"] < first_crc, "a zero limit left a path with a penalty"
    terminated = 0
    for scale, base, slope in ((0, 0, 0), (top // 8, 1, 10), (top // 4, 3, 30),
                               (top // 2, 13, 61), (top, 0, 255), (top, 255, 255),
                               (top // 3, 20, 0)):
        result = await run_random_task(bench, rng, plan, bench.paths, [0x77], 1, "plain",
                                       Limit(base, slope), scale)
        terminated += result["et_index"] < plan.n
    assert terminated > 0
    # LIMIT_ENABLE clear ignores the factors, and L = 1 ignores the limit
    result = await run_random_task(bench, rng, plan, bench.paths, [0x77], 1, "plain", None, 0)
    result = await run_random_task(bench, rng, plan, 1, [0x77], 1, "plain", Limit(0, 0), top)


@cocotb.test()
async def crc_gate(dut):
    """CRC mismatches below the scaled gate take the other bit at their cost, others kill."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 29)
    flips = 0
    for trial in range(6):
        plan = planner.dci_plan(rng.choice([12, 40, 64]), rng.choice([432, 864]))
        top = REC_MAX * plan.n
        scale = rng.choice([top, top // 2, rng.randrange(top + 1)])
        gate_factor = rng.choice([255, 128, 40, rng.randrange(256)])
        list_size = rng.choice([s for s in (2, 4, 8) if s <= bench.paths])
        # the gate runs only beside the limit, so the widest limit goes with it
        await run_random_task(bench, rng, plan, list_size, [0x4B1D, 0x0001], 3, "plain",
                              Limit(0xFF, 0xFF), scale, gate_factor, mismatch=0.3)
        flips += int(bench.model.crc_flips.sum())
    assert flips > 0, "no CRC bit went through the gate"
    # a single path keeps the hard rule whatever the gate
    plan = planner.dci_plan(40, 432)
    await run_random_task(bench, rng, plan, 1, [0x4B1D], 1, "plain", Limit(0xFF, 0xFF),
                          REC_MAX * plan.n, 255, mismatch=0.3)
    assert int(bench.model.crc_flips.sum()) == 0


async def run_crc_mismatch_task(bench, rng, plan, target):
    """L=2 task whose CRC checks all pass except at p_target, where path 0 misses by one
    below the gate."""
    scale = REC_MAX * plan.n
    await bench.start(plan, 2, [0x4B1D], 1, Limit(0xFF, 0xFF), scale, 8)
    gate = bench.model.gate
    assert gate > 1, gate
    for kind, leaf, info in pass_sequence(plan, rng):
        if kind == PASS_INFO:
            await bench.fork(leaf, [rng.randrange(2) for _ in range(2)], [0, 0],
                             [rng.randrange(1, 128) for _ in range(2)], info)
        elif kind == PASS_CRC:
            hd = bench.expected_crc_bits(info.index, rng)
            magnitude = [rng.randrange(gate, 128) for _ in range(2)]
            if info.index == target:
                assert bench.model.active[0]
                hd[0] ^= 1
                magnitude[0] = gate - 1
            await bench.plain(PASS_CRC, leaf, hd, [0, 0], info, magnitude)
        else:
            await bench.plain(PASS_FROZEN, leaf, [0, 0], [rng.randrange(60) for _ in range(2)])
    return await bench.final()


@cocotb.test()
async def crc_gate_tail(dut):
    """A mismatch one below the gate is taken at the last CRC bit before the tail and kills
    at the first tail bit and at p_8."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 31)
    for a in (12, 98, 99, 140):
        plan = planner.dci_plan(a, 432)
        tail = 3 if a <= 98 else 7
        for target in (tail - 1, tail, 8):
            result = await run_crc_mismatch_task(bench, rng, plan, target)
            model = bench.model
            where = f"A={a} p_{target}"
            if target < tail:
                assert model.crc_flips[target] == 1 and model.crc_kills.sum() == 0, where
            else:
                assert model.crc_kills[target] == 1 and model.crc_flips.sum() == 0, where
            assert result["detected"], where


@cocotb.test()
async def offset_saturation(dut):
    """Saturating metrics and offset under the largest penalties."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 13)
    plan = planner.plain_plan(512, list(range(500, 512)))
    size = bench.paths
    await bench.start(plan, size, [], 0)
    for leaf in range(300):
        await bench.plain(PASS_FROZEN, leaf, [0] * size,
                          [rng.choice([PENALTY_MAX, 65535, 200000 & PENALTY_MAX])
                           for _ in range(size)])
    assert bench.model.offset == OFFSET_MAX
    assert int(dut.u_path_ctrl.offset_q.value) == OFFSET_MAX
    for info in plan.info:
        await bench.fork(info.leaf, [rng.randrange(2) for _ in range(size)],
                         [rng.choice([0, PENALTY_MAX]) for _ in range(size)],
                         [rng.choice([1, PENALTY_MAX]) for _ in range(size)], info)
    await bench.final()


@cocotb.test()
async def cancel_and_restart(dut):
    """A cancel in mid-pass drops the pass; the next task starts clean."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 17)
    plan = planner.dci_plan(40, 432)
    size = bench.paths
    await bench.start(plan, size, [0x1], 1)
    payload = [bit for bit in plan.info if not bit.is_crc]
    await bench.fork(payload[0].leaf, [0] * size, [0] * size, [3] * size, payload[0])
    dut.pass_kind_i.value = PASS_INFO
    dut.pass_valid_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await FallingEdge(dut.clk_i)
    await bench.cancel()
    for _ in range(8):
        assert not int(dut.rsp_valid_o.value)
        assert not int(dut.pass_ready_o.value)
        await FallingEdge(dut.clk_i)
    await run_random_task(bench, rng, plan, size, [0x1], 1, "plain")


# RANDOM PASS SEQUENCES
@cocotb.test()
async def random_passes(dut):
    """Random tasks at every list size of the build, pass by pass against the model."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(SEED + 23)
    sizes = [s for s in (1, 2, 4, 8) if s <= bench.paths]
    tasks = int(os.environ.get("PATH_MGR_TASKS", "8"))
    outcomes = {"detected": 0, "terminated": 0}
    for list_size in sizes:
        for trial in range(tasks):
            a = rng.choice([12, 24, 40, 64])
            e = rng.choice([108, 216, 432, 864])
            if a + 24 > e:
                e = 432
            plan = planner.dci_plan(a, e)
            count = rng.randrange(1, 5)
            rnti = [rng.randrange(1 << 16) for _ in range(count)]
            limit, scale, gate_factor = limit_draw(rng, plan)
            style = rng.choice(["plain", "plain", "ties", "huge"])
            result = await run_random_task(
                bench, rng, plan, list_size, rnti,
                rng.randrange(1, 16) if count == 4 else (1 << count) - 1, style, limit, scale,
                gate_factor)
            outcomes["detected"] += result["detected"]
            outcomes["terminated"] += result["et_index"] < plan.n
    dut._log.info("random tasks: %s", outcomes)
    assert outcomes["detected"] > 0 and outcomes["terminated"] > 0, outcomes
    assert set(bench.latency[PASS_INFO]) == {FORK_LATENCY}, bench.latency[PASS_INFO]
    assert set(bench.latency[PASS_FROZEN]) == {PLAIN_LATENCY}
    assert set(bench.latency[PASS_CRC]) <= {PLAIN_LATENCY}
    dut._log.info("fork latency %s, plain latency %s", FORK_LATENCY, PLAIN_LATENCY)
