import os
import sys

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_sequence, uvm_test

from gsk_tb import model
from gsk_tb.clock import reset, start_clock
from gsk_tb.core_env import CoreCancel, CoreEnv, CoreTask, current_build
from gsk_tb.pkg import REPO
from gsk_tb.runner import write_figures

sys.path.insert(0, str(REPO / "dv" / "bler"))

import run_bler  # noqa: E402
from gsk_model import reference  # noqa: E402
from gsk_model.decoder import Limit  # noqa: E402

LONG = os.environ.get("GSK_LONG", "0") == "1"
RNTI = 0x4A3C
RNTIS4 = (0x0001, 0x4A3C, 0xFFFE, 0x8000)
TARGET_A = 40
TARGET_E = 432
RESULT_LIMIT = 200_000

# Block-level latency targets and the budgeted rate-recovery cycles (overlapped with planning).
LATENCY_TARGET = {"large": 900, "small": 1500}
RATE_RECOVERY_ALLOWANCE = {"large": 90, "small": 100}
NOISE_FRACTION_TARGET = 0.60

# Noise-only candidates carry the total power of signal plus noise near each level's crossing
NOISE_ES_N0 = {1: 3.25, 2: -1.0, 4: -4.25, 8: -7.0, 16: -10.25}


def recommended():
    """Limit and CRC gate of the recommended setting, as task keywords."""
    setting = run_bler.RECOMMENDED
    return dict(limit=Limit(int(setting.base_factor), int(setting.slope_factor)),
                gate_factor=int(setting.gate_factor))


CRC_ONLY = dict(limit=None, gate_factor=0)
OPEN_LIMIT = Limit(0xFF, 0xFF)  # ends near 2 S, so the gate runs and the limit never kills


class ItemSequence(uvm_sequence):
    """Sends tasks and cancels in order; an integer waits that many cycles."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            if isinstance(item, int):
                await ClockCycles(cocotb.top.clk_i, item)
                continue
            if callable(item) and not hasattr(item, "kind"):
                item()
                continue
            await self.start_item(item)
            await self.finish_item(item)


def cover_bins(item):
    """Cover points of one completed task."""
    plan = item.plan
    mode = plan.code.mode if plan.code is not None else "plain"
    if item.expect_cancel:
        outcome = "cancelled"
    elif item.expected.detected:
        outcome = "detected"
    elif item.expected.et_index < plan.n:
        outcome = "early_termination"
    else:
        outcome = "undetected_at_end"
    bins = {f"n{plan.n}", f"list{item.list_size}", f"mode_{mode}", f"outcome_{outcome}",
            f"rntis{bin(item.rnti_valid).count('1')}"}
    bins |= {f"node_{node.kind}" for node in plan.nodes}
    if item.limit is not None:
        bins.add("limit_on")
    if item.gate_factor:
        bins.add("gate_on")
    first_crc = next((bit.leaf for bit in plan.info if bit.is_crc), None)
    if not item.expect_cancel and item.expected.et_index == first_crc:
        bins.add("killed_at_first_crc")
    return bins


class CoreTest(uvm_test):
    """Base test: clock, reset, one environment, failures checked at the end."""

    ready_probability = 1.0
    cover = set()  # bins the test must hit

    def build_phase(self):
        dut = cocotb.top
        dut.rst_ni.value = 0
        self.counter = start_clock(dut)
        ConfigDB().set(None, "*", "CYCLES", self.counter)
        self.env = CoreEnv("env", self)
        self.build = current_build()
        self.tag = 0
        self.figures = {"build": self.build.name}
        self.notes = []

    def end_of_elaboration_phase(self):
        self.env.monitor.ready_probability = self.ready_probability

    async def run_phase(self):
        self.raise_objection()
        try:
            await reset(cocotb.top)
            await self.body()
        except Exception as error:  # noqa: BLE001 (recorded and raised in check_phase)
            self.env.scoreboard.failures.append((type(self).__name__, "test body completes",
                                                 repr(error)))
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # HELPERS
    def next_tag(self):
        self.tag = (self.tag + 1) % 256
        return self.tag

    def task(self, name, plan, llrs, list_size, **kwargs):
        return CoreTask(name, plan, llrs, list_size, tag=self.next_tag(), **kwargs)

    def dci_task(self, name, a, e, list_size, rng, es_n0_db=20.0, rnti=(RNTI,), n_max_log2=9,
                 noise_only=False, sent_rnti=None, **kwargs):
        plan = model.dci_plan(a, e, n_max_log2)
        if noise_only:
            channel = model.noise_llrs(e, es_n0_db, rng)
        else:
            payload = rng.integers(0, 2, a)
            bits = model.dci_codeword(payload, rnti[0] if sent_rnti is None else sent_rnti, e,
                                      n_max_log2)
            channel = model.qpsk_llrs(bits, es_n0_db, rng)
        recovered = model.recover(channel, plan)
        return self.task(f"{name} a={a} e={e} es_n0={es_n0_db}", plan, recovered, list_size,
                         rnti=rnti, **kwargs)

    def list_sizes(self):
        return [size for size in (1, 2, 4, 8) if size <= self.build.num_paths]

    async def run_items(self, items, limit=RESULT_LIMIT):
        await ItemSequence("items", items).start(self.env.sequencer)
        await self.wait_results(limit)

    async def run_serial(self, tasks, limit=RESULT_LIMIT):
        """One task at a time on an idle core, so each latency is clean."""
        for item in tasks:
            await self.run_items([item], limit)

    async def wait_results(self, limit):
        scoreboard = self.env.scoreboard
        for _ in range(limit):
            if not scoreboard.outstanding and scoreboard.task_fifo.is_empty():
                await ClockCycles(cocotb.top.clk_i, 2)
                return
            await RisingEdge(cocotb.top.clk_i)
        pending = "; ".join(str(item) for item in scoreboard.outstanding.values())
        raise TimeoutError(f"no result within {limit} cycles for {pending}")

    def check_phase(self):
        scoreboard = self.env.scoreboard
        failures = list(scoreboard.failures)
        failures += [("result port", "valid/ready rules", e) for e in self.env.monitor.protocol_errors]
        hit = set()
        for item in scoreboard.completed:
            hit |= cover_bins(item)
        missed = {name.format(L=self.build.num_paths, N=self.build.n_max)
                  for name in self.cover} - hit
        if missed:
            failures.append(("cover points", sorted(missed), "not hit"))
        self.figures["cover"] = sorted(hit)
        self.figures["tasks"] = len(scoreboard.completed)
        self.figures["failures"] = len(failures)
        write_figures(self.figures)
        for stimulus, expected, seen in failures:
            self.logger.error(f"FAIL stimulus: {stimulus} | expected: {expected} | seen: {seen}")
        for note in self.notes:
            self.logger.info(note)
        assert not failures, f"{len(failures)} failing checks"
        assert scoreboard.completed, "no task completed"


# CODE LENGTHS AND LIST SIZES
@pyuvm.test()
class test_code_lengths(CoreTest):
    """N from 32 to N_MAX, every list size on each."""

    cover = {"n32", "n64", "n128", "n256", "n512", "n{N}", "list1", "list{L}"}

    async def body(self):
        rng = np.random.default_rng(101)
        codes = [(12, 64, 6), (12, 108, 9), (40, 216, 9), (TARGET_A, TARGET_E, 9)]
        if self.build.n_max >= 1024:
            codes.append((140, 1728, 10))
        items = []
        for size in self.list_sizes():
            plan = model.plain_plan(32, 16)
            bits = rng.integers(0, 2, 16)
            channel = model.qpsk_llrs(model.plain_codeword(plan, bits), 2.0, rng)
            items.append(self.task(f"N=32 plain K=16 es_n0=2", plan, model.plain_recover(channel),
                                   size))
            for a, e, n_max_log2 in codes:
                items.append(self.dci_task("dci", a, e, size, rng, es_n0_db=1.0,
                                           n_max_log2=n_max_log2))
        lengths = sorted({item.plan.n for item in items})
        assert lengths[0] == 32 and lengths[-1] == self.build.n_max, lengths
        self.figures["lengths"] = lengths
        await self.run_items(items)


@pyuvm.test()
class test_list_sizes(CoreTest):
    """Every list size 1..L on the target code over a range of Es/N0, and on noise."""

    cover = {"list1", "list2", "list4", "list{L}", "outcome_detected", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(202)
        items = []
        for size in self.list_sizes():
            for es_n0 in (-3.0, -1.0, 1.0, 20.0):
                items.append(self.dci_task("target", TARGET_A, TARGET_E, size, rng,
                                           es_n0_db=es_n0))
            items.append(self.dci_task("noise", TARGET_A, TARGET_E, size, rng, es_n0_db=0.0,
                                       noise_only=True))
        await self.run_items(items)


@pyuvm.test()
class test_rate_matching(CoreTest):
    """E across repetition, puncturing and shortening."""

    cover = {"mode_repeat", "mode_puncture", "mode_shorten", "node_rate0", "node_rep",
             "node_rate1", "node_spc", "node_info", "node_crc"}

    async def body(self):
        rng = np.random.default_rng(303)
        cases = [(40, 864), (12, 216), (TARGET_A, TARGET_E), (12, 108), (100, 216), (64, 108),
                 (80, 432)]
        modes = set()
        items = []
        for a, e in cases:
            plan = model.dci_plan(a, e)
            modes.add(plan.code.mode)
            for es_n0 in (0.0, 3.0):
                items.append(self.dci_task(f"{plan.code.mode}", a, e, self.build.num_paths, rng,
                                           es_n0_db=es_n0))
        assert modes == {"repeat", "puncture", "shorten"}, modes
        self.figures["modes"] = sorted(modes)
        await self.run_items(items)


@pyuvm.test()
class test_random_dci(CoreTest):
    """Random DCI codewords, sizes and aggregation levels with AWGN at fixed seeds."""

    async def body(self):
        rng = np.random.default_rng(404)
        count = 300 if LONG else 24
        items = []
        for _ in range(count):
            a = int(rng.integers(12, 141))
            levels = [al for al in (1, 2, 4, 8, 16) if 108 * al >= a + 24]
            e = 108 * int(rng.choice(levels))
            size = int(rng.choice(self.list_sizes()))
            n_max_log2 = 10 if (self.build.n_max >= 1024 and rng.random() < 0.3) else 9
            es_n0 = float(rng.uniform(-4.0, 4.0))
            rnti = tuple(int(r) for r in rng.integers(0, 1 << 16, int(rng.integers(1, 5))))
            items.append(self.dci_task("random", a, e, size, rng, es_n0_db=round(es_n0, 2),
                                       rnti=rnti, n_max_log2=n_max_log2,
                                       sent_rnti=int(rng.choice(rnti))))
        await self.run_items(items)


# CORNER CASES
@pyuvm.test()
class test_noise_only(CoreTest):
    """Noise-only inputs with one and four RNTIs: bit-exact, no false detection beyond the model."""

    cover = {"rntis1", "rntis4", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(505)
        count = 200 if LONG else 16
        items = []
        for rnti in ((RNTI,), RNTIS4):
            for _ in range(count):
                items.append(self.dci_task(f"noise rntis={len(rnti)}", TARGET_A, TARGET_E,
                                           self.build.num_paths, rng, es_n0_db=0.0, rnti=rnti,
                                           noise_only=True))
        await self.run_items(items)
        self.figures["model_false_detections"] = sum(int(i.expected.detected) for i in items)


@pyuvm.test()
class test_n32(CoreTest):
    """N=32 without CRC at every list size, clean and noisy, and all-zero LLRs."""

    cover = {"n32", "list1", "list{L}", "mode_plain"}

    async def body(self):
        rng = np.random.default_rng(606)
        items = []
        for k in (1, 8, 16, 32):
            plan = model.plain_plan(32, k)
            for size in self.list_sizes():
                for es_n0 in (30.0, -2.0, 2.0):
                    bits = rng.integers(0, 2, k)
                    channel = model.qpsk_llrs(model.plain_codeword(plan, bits), es_n0, rng)
                    items.append(self.task(f"N=32 K={k} es_n0={es_n0}", plan,
                                           model.plain_recover(channel), size))
                items.append(self.task(f"N=32 K={k} zero LLRs", plan,
                                       np.zeros(32, dtype=np.int64), size))
        await self.run_items(items)


@pyuvm.test()
class test_repetition_saturation(CoreTest):
    """AL16 repetition of a short code: combining saturates at the 7-bit limit."""

    async def body(self):
        rng = np.random.default_rng(707)
        items = []
        for es_n0 in (30.0, 10.0, 0.0):
            for size in self.list_sizes():
                items.append(self.dci_task("repetition", 12, 1728, size, rng, es_n0_db=es_n0))
        peak = max(max(abs(v) for v in item.llrs) for item in items)
        assert peak == model.REC_MAX, f"combining never saturated (peak {peak})"
        saturated = sum(sum(abs(v) == model.REC_MAX for v in item.llrs) for item in items)
        self.figures["saturated_llrs"] = int(saturated)
        await self.run_items(items)


@pyuvm.test()
class test_first_crc_kill(CoreTest):
    """Every path killed at the first CRC bit, at each list size (inputs found with the model)."""

    cover = {"killed_at_first_crc", "list1", "list{L}"}

    async def body(self):
        plan = model.dci_plan(TARGET_A, TARGET_E)
        first = next(bit.leaf for bit in plan.info if bit.is_crc)
        items = []
        for size in self.list_sizes():
            found = None
            for seed in range(2000):
                rng = np.random.default_rng(seed)
                recovered = model.recover(model.noise_llrs(TARGET_E, 0.0, rng), plan)
                result = decode(plan, recovered, size, (RNTI,))
                if result.et_index == first:
                    found = (seed, recovered)
                    break
            assert found is not None, f"no input kills every path at leaf {first} for L={size}"
            self.notes.append(f"L={size}: seed {found[0]} kills every path at leaf {first}")
            items.append(self.task(f"first CRC kill L={size} seed={found[0]}", plan, found[1],
                                   size, rnti=(RNTI,)))
        await self.run_items(items)


def crc_leaves(plan):
    """(leaf, j) of every CRC bit, in decoding order."""
    return sorted((bit.leaf, bit.index) for bit in plan.info if bit.is_crc)


def first_pass_metric(plan, llrs):
    """Penalty of the first node when it is rate-0: the f steps from the root, then the sum of
    abs(alpha) over negative alpha."""
    node = plan.nodes[0]
    if node.kind != model.planner.RATE0 or node.leaf != 0:
        raise ValueError("the first node is not a rate-0 node at leaf 0")
    alpha = np.asarray(llrs, dtype=np.int64)
    while len(alpha) > 1 << node.size_log2:
        half = len(alpha) // 2
        alpha = model.decoder.f_op(alpha[:half], alpha[half:])
    return int(np.abs(alpha[alpha < 0]).sum())


def decode(plan, llrs, list_size, rnti=(), **kwargs):
    """The model's result of a task, for choosing stimulus."""
    return model.decoder.decode(plan, [int(v) for v in llrs], list_size, list(rnti), **kwargs)


def visible(result):
    """Fields of a task result that the result port shows."""
    return (result.detected, result.et_index, result.metric, tuple(result.path_metrics),
            tuple(int(b) for b in result.payload), result.rnti_index, result.selected_path)


def gate_of(scale, gate_factor, n_log2):
    """CRC gate of a task with more than one path."""
    return model.decoder.crc_gate(scale, gate_factor, n_log2, 2)


@pyuvm.test()
class test_first_crc_kill_limited(CoreTest):
    """Every path killed at the first CRC bit at the recommended setting, by the CRC rule."""

    cover = {"killed_at_first_crc", "limit_on", "list1", "list{L}"}

    async def body(self):
        plan = model.dci_plan(TARGET_A, TARGET_E)
        first, j = crc_leaves(plan)[0]
        setting = recommended()
        items = []
        for size in self.list_sizes():
            for seed in range(50_000, 54_000):
                rng = np.random.default_rng(seed)
                recovered = model.recover(model.noise_llrs(TARGET_E, 0.0, rng), plan)
                result = decode(plan, recovered, size, (RNTI,), **setting)
                if result.et_index == first and result.crc_kills[j] > 0:
                    break
            else:
                raise AssertionError(f"no input kills every path at leaf {first} for L={size}")
            item = self.task(f"first CRC kill at the recommended setting L={size} seed={seed}",
                             plan, recovered, size, rnti=(RNTI,), **setting)
            self.notes.append(f"L={size}: seed {seed} stops at leaf {first}, "
                              f"{int(result.crc_kills[j])} killed by p_{j}")
            items.append(item)
        await self.run_items(items)


@pyuvm.test()
class test_crc_gate_boundary(CoreTest):
    """GATE_FACTOR that puts the gate one above, at and one below abs(lambda) of the first
    mismatching CRC check, and the same factors at L = 1, where the gate is 0."""

    cover = {"outcome_detected", "gate_on", "rntis2", "list1"}

    def first_mismatch(self, plan, llrs, size, rnti):
        """abs(lambda) and j of the first CRC check that any path fails, when exactly one
        path fails it."""
        result = decode(plan, llrs, size, rnti)
        for _, j in crc_leaves(plan):
            if result.crc_kills[j] == 0:
                continue
            if result.crc_kills[j] != 1:
                return None
            return int(np.flatnonzero(result.crc_mismatches[j])[0]), j
        return None

    def factors(self, scale, n_log2, magnitude):
        """GATE_FACTOR for a gate of magnitude + 1, magnitude and magnitude - 1."""
        out = []
        for want in (magnitude + 1, magnitude, magnitude - 1):
            factor = next((f for f in range(256) if gate_of(scale, f, n_log2) == want), None)
            if factor is None:
                return None
            out.append((want, factor))
        return out

    async def body(self):
        rng = np.random.default_rng(1515)
        plan = model.dci_plan(TARGET_A, TARGET_E)
        items = []
        cases = [(2, (RNTI,)), (self.build.num_paths, (RNTI, RNTI ^ 0x0080))]
        for size, rnti in cases:
            for _ in range(2000):
                payload = rng.integers(0, 2, TARGET_A)
                channel = model.qpsk_llrs(model.dci_codeword(payload, RNTI, TARGET_E), -3.0, rng)
                recovered = model.recover(channel, plan)
                found = self.first_mismatch(plan, recovered, size, rnti)
                if found is None or not 1 < found[0] < 126:
                    continue
                scale = model.coding.llr_scale(recovered, plan.code)
                gates = self.factors(scale, plan.n_log2, found[0])
                if gates is None:
                    continue
                below = decode(plan, recovered, size, rnti, limit=OPEN_LIMIT,
                               gate_factor=gates[0][1])
                at = decode(plan, recovered, size, rnti, limit=OPEN_LIMIT, gate_factor=gates[1][1])
                if visible(below) != visible(at):
                    break
            else:
                raise AssertionError(f"no input at L={size} whose record shows the gate")
            magnitude, j = found
            outcomes = []
            for gate, factor in gates:
                label = (f"L={size} RNTIs {len(rnti)} p_{j} |lambda| {magnitude} GATE_FACTOR "
                         f"{factor} (gate {gate}, S {scale})")
                item = self.task(label, plan, recovered, size, rnti=rnti, limit=OPEN_LIMIT,
                                 gate_factor=factor)
                outcomes.append(item.expected)
                items.append(item)
                items.append(self.task(f"{label} at L=1", plan, recovered, 1, rnti=rnti,
                                       limit=OPEN_LIMIT, gate_factor=factor))
                self.notes.append(f"{label}: model et_index {item.expected.et_index}, "
                                  f"detected {item.expected.detected}")
            if outcomes[0].crc_flips[j] != 1 or outcomes[1].crc_flips[j] != 0:
                raise AssertionError(f"L={size}: the model does not take p_{j} through the "
                                     f"gate exactly when abs(lambda) is below it")
        await self.run_items(items)


class GatedTailDecoder(model.decoder.ListDecoder):
    """The model with the gate also on the tail, used only to pick inputs on which the two
    rules give different records."""

    def gate_at(self, j):
        return self.gate


@pyuvm.test()
class test_crc_gate_tail(CoreTest):
    """At GATE_FACTOR 255 and L = 2, inputs with a mismatch taken through the gate at the last
    CRC bit before the tail, and inputs whose record changes if the tail were gated, for
    A = 12, 98, 99 and 140."""

    cover = {"gate_on", "limit_on", "list2", "outcome_detected"}

    async def body(self):
        rng = np.random.default_rng(1818)
        items = []
        kinds = {"before": 0, "tail": 0}
        for a, es_n0 in ((12, -3.0), (98, -3.0), (99, -3.0), (140, -1.0)):
            plan = model.dci_plan(a, TARGET_E)
            tail = plan.tail_start
            if tail != (3 if a <= 98 else 7):
                raise AssertionError(f"A={a}: tail starts at p_{tail}")
            found = set()
            for _ in range(150):
                payload = rng.integers(0, 2, a)
                channel = model.qpsk_llrs(model.dci_codeword(payload, RNTI, TARGET_E), es_n0,
                                          rng)
                recovered = [int(v) for v in model.recover(channel, plan)]
                scale = model.coding.llr_scale(recovered, plan.code)
                hard_tail = decode(plan, recovered, 2, (RNTI,), limit=OPEN_LIMIT,
                                   gate_factor=255)
                gated = GatedTailDecoder(plan, 2, [RNTI], None, scale, OPEN_LIMIT,
                                         gate_factor=255).run(recovered)
                kind = None
                if "before" not in found and hard_tail.crc_flips[tail - 1]:
                    kind = "before"
                elif "tail" not in found and visible(hard_tail) != visible(gated):
                    kind = "tail"
                if kind is None:
                    continue
                found.add(kind)
                kinds[kind] += 1
                where = (f"gated mismatch at p_{tail - 1}" if kind == "before" else
                         f"record changed by a gated tail from p_{tail}")
                label = f"A={a} {where}, S {scale}"
                items.append(self.task(label, plan, recovered, 2, rnti=(RNTI,),
                                       limit=OPEN_LIMIT, gate_factor=255))
                self.notes.append(f"{label}: model detected {hard_tail.detected}, with the tail "
                                  f"gated {gated.detected}")
                if len(found) == 2:
                    break
            if not found:
                raise AssertionError(f"A={a}: no input shows the gate before or in the tail")
        if min(kinds.values()) < 2:
            raise AssertionError(f"too few inputs of each kind: {kinds}")
        self.figures["inputs"] = kinds
        await self.run_items(items)


@pyuvm.test()
class test_single_path_rule(CoreTest):
    """L = 1 with the limit on and a nonzero GATE_FACTOR decides as plain SC with the CRC
    checked at the end."""

    cover = {"list1", "limit_on", "gate_on", "outcome_detected", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(1717)
        plan = model.dci_plan(TARGET_A, TARGET_E)
        frozen = plan.leaf_kind == model.planner.FROZEN
        settings = [dict(limit=Limit(0, 0), gate_factor=255),
                    dict(recommended(), gate_factor=max(recommended()["gate_factor"], 64))]
        wanted = {"noise": 6, "weak": 4, "clean": 2}
        items = []
        for kind, count in wanted.items():
            for _ in range(2000):
                if count == 0:
                    break
                if kind == "noise":
                    channel = model.noise_llrs(TARGET_E, -2.0, rng)
                else:
                    payload = rng.integers(0, 2, TARGET_A)
                    channel = model.qpsk_llrs(model.dci_codeword(payload, RNTI, TARGET_E),
                                              -4.0 if kind == "weak" else 6.0, rng)
                recovered = model.recover(channel, plan)
                u, leaf_llr = reference.sc_decode(recovered, frozen)
                failure, _ = reference.crc_first_failure(plan, u, [RNTI])
                scale = model.coding.llr_scale(recovered, plan.code)

                # noise and weak inputs must fail a CRC bit below the gate that L = 2 would use
                if kind != "clean":
                    if failure is None:
                        continue
                    if abs(int(leaf_llr[failure])) >= gate_of(scale, 255, plan.n_log2):
                        continue
                for setting in settings:
                    item = self.task(f"L=1 {kind} {setting}", plan, recovered, 1, rnti=(RNTI,),
                                     **setting)
                    result = item.expected
                    sc_outcome = (failure is None, plan.n if failure is None else failure)
                    if (result.detected, result.et_index) != sc_outcome:
                        raise AssertionError(f"the model's L = 1 decode differs from SC: "
                                             f"{(result.detected, result.et_index)} against "
                                             f"{sc_outcome}")
                    if result.detected and list(result.decided[0]) != list(u):
                        raise AssertionError("the model's L = 1 path differs from SC")
                    items.append(item)
                count -= 1
            assert count == 0, f"too few {kind} inputs for the L = 1 check"
        await self.run_items(items)


@pyuvm.test()
class test_limit_ends(CoreTest):
    """The limit exactly met and missed by one unit of S at the first and at the last pass,
    and both factors at 255 with the largest S of the build's longest code."""

    cover = {"limit_on", "outcome_detected", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(1616)
        size = self.build.num_paths
        items = []

        # first pass: BASE_FACTOR 1 and SLOPE_FACTOR 0 make the limit S itself, and S stays
        # within 63 N
        plan = model.dci_plan(TARGET_A, TARGET_E)
        first = plan.nodes[0].last_leaf
        for _ in range(200):
            recovered = model.recover(model.noise_llrs(TARGET_E, -4.0, rng), plan)
            start = first_pass_metric(plan, recovered)
            if 1 <= start <= 126:
                break
        else:
            raise AssertionError("no input with a first-pass metric between 1 and 126")
        for scale, stops in ((256 * start, False), (256 * start - 1, True)):
            item = self.task(f"first pass metric {start}, S {scale}, factors (1, 0)", plan,
                             recovered, size, rnti=(RNTI,), limit=Limit(1, 0), scale=scale)
            assert (item.expected.et_index == first) == stops, item.expected.et_index
            items.append(item)

        # last pass: N = 32, K = 1 is one REP node over every leaf, so with BASE_FACTOR 0 and
        # SLOPE_FACTOR 1 the limit is (S >> 5) x 32
        plain = model.plain_plan(32, 1)
        for _ in range(200):
            channel = model.qpsk_llrs(model.plain_codeword(plain, rng.integers(0, 2, 1)), -6.0,
                                      rng)
            recovered = model.plain_recover(channel)
            end = decode(plain, recovered, size).metric
            if 1 <= end <= 7:
                break
        else:
            raise AssertionError("no N=32 input with an end metric between 1 and 7")
        for scale, stops in ((256 * end, False), (256 * end - 1, True)):
            item = self.task(f"N=32 K=1 REP metric {end}, S {scale}, factors (0, 1)", plain,
                             recovered, size, limit=Limit(0, 1), scale=scale)
            assert item.expected.detected != stops and item.expected.et_index == 32 - stops
            items.append(item)

        # largest limit: every bit of start, step and their sum in use
        n_max_log2 = self.build.n_max_log2
        a, e = (140, 1728) if n_max_log2 == 10 else (TARGET_A, TARGET_E)
        for es_n0 in (-6.0, 30.0):
            item = self.dci_task("factors (255, 255), S 63 N", a, e, size, rng,
                                 es_n0_db=es_n0, n_max_log2=n_max_log2, limit=Limit(255, 255),
                                 gate_factor=255, scale=63 * model.dci_plan(a, e, n_max_log2).n)
            items.append(item)
        await self.run_items(items)

@pyuvm.test()
class test_equal_fork_metrics(CoreTest):
    """Ties between forks: zero LLRs, one magnitude everywhere, ties broken by lower path index."""

    async def body(self):
        rng = np.random.default_rng(808)
        items = []
        plan = model.dci_plan(TARGET_A, TARGET_E)
        for size in self.list_sizes():
            zeros = np.zeros(plan.n, dtype=np.int64)
            items.append(self.task(f"zero LLRs L={size}", plan, zeros, size))
            constant = np.full(plan.n, 7, dtype=np.int64)
            items.append(self.task(f"constant +7 L={size}", plan, constant, size))
            signs = np.where(rng.integers(0, 2, plan.n) == 0, 5, -5)
            items.append(self.task(f"random sign, magnitude 5 L={size}", plan, signs, size))
        plain = model.plain_plan(64, 32)
        for size in self.list_sizes():
            items.append(self.task(f"plain N=64 zero LLRs L={size}", plain,
                                   np.zeros(64, dtype=np.int64), size))
        await self.run_items(items)


# CANCELS
class CancelTest(CoreTest):
    def long_task(self, rng, name):
        return self.dci_task(name, TARGET_A, TARGET_E, self.build.num_paths, rng, es_n0_db=20.0)

    def require_pending(self, item):
        def check():
            if item.result is not None:
                raise AssertionError(f"{item} finished before its cancel could be sent")
        return check


@pyuvm.test()
class test_cancel_running(CancelTest):
    """A cancel of the running task, then a normal task on the restored core."""

    cover = {"outcome_cancelled", "outcome_detected"}

    async def body(self):
        rng = np.random.default_rng(909)
        for delay in (1, 40, 200):
            victim = self.long_task(rng, f"cancelled after {delay}")
            victim.expect_cancel = True
            await self.run_items([victim, delay, self.require_pending(victim),
                                  CoreCancel("cancel", victim.tag)])
            await self.run_items([self.long_task(rng, "after cancel")])


@pyuvm.test()
class test_cancel_queued(CancelTest):
    """A cancel of the queued task leaves the running one intact."""

    cover = {"outcome_cancelled", "outcome_detected"}

    async def body(self):
        rng = np.random.default_rng(1010)
        running = self.long_task(rng, "running")
        queued = self.long_task(rng, "queued, cancelled")
        queued.expect_cancel = True
        await self.run_items([running, queued, 5, self.require_pending(running),
                              CoreCancel("cancel", queued.tag)])
        await self.run_items([self.long_task(rng, "after cancel")])


@pyuvm.test()
class test_cancel_mismatch(CancelTest):
    """A cancel whose tag matches neither task is ignored."""

    async def body(self):
        rng = np.random.default_rng(1111)
        running = self.long_task(rng, "running")
        queued = self.long_task(rng, "queued")
        unused = (queued.tag + 100) % 256
        await self.run_items([running, queued, 5, self.require_pending(running),
                              CoreCancel("cancel", unused), 100, CoreCancel("cancel", unused)])


# BACK TO BACK
@pyuvm.test()
class test_back_to_back(CoreTest):
    """Tasks on both slots with a shared plan slot and result backpressure."""

    ready_probability = 0.5

    async def body(self):
        rng = np.random.default_rng(1212)
        count = 200 if LONG else 20
        items = []
        for number in range(count):
            a, e = [(TARGET_A, TARGET_E), (12, 108), (100, 216), (40, 864)][number % 4]
            items.append(self.dci_task("b2b", a, e, int(rng.choice(self.list_sizes())), rng,
                                       es_n0_db=float(rng.uniform(-2, 4))))
        plan = model.dci_plan(TARGET_A, TARGET_E)
        shared = []
        for slot in (0, 1):
            payload = rng.integers(0, 2, TARGET_A)
            channel = model.qpsk_llrs(model.dci_codeword(payload, RNTI, TARGET_E), 1.0, rng)
            shared.append(self.task(f"shared plan, channel slot {slot}", plan,
                                    model.recover(channel, plan), self.build.num_paths,
                                    rnti=(RNTI,), plan_slot=0, chan_slot=slot,
                                    load_plan=(slot == 0)))
        await self.run_items(items + shared)
        self.figures["max_latency_queued"] = max(i.latency for i in self.env.scoreboard.completed)


@pyuvm.test()
class test_accept_at_completion(CoreTest):
    """A task offered in each cycle around the end of the running one, with the queue empty."""

    async def body(self):
        rng = np.random.default_rng(1414)
        size = self.build.num_paths
        first = self.dci_task("lead", 12, 108, size, rng)
        await self.run_items([first])
        span = first.latency
        for offset in range(span - 8, span + 3):
            lead = self.dci_task(f"lead, follower after {offset}", 12, 108, size, rng,
                                 plan_slot=0, chan_slot=0)
            follow = self.task(f"follower after {offset}", lead.plan, lead.llrs, size,
                               rnti=(RNTI,), plan_slot=0, chan_slot=0, load_plan=False,
                               load_chan=False)
            await self.run_items([lead, offset, follow])


# MEASUREMENTS
@pyuvm.test()
class test_latency_target(CoreTest):
    """Cycles of the target code on an idle core against the block budget."""

    async def body(self):
        rng = np.random.default_rng(1313)
        size = self.build.num_paths
        tasks = [self.dci_task("target", TARGET_A, TARGET_E, size, rng, es_n0_db=es_n0,
                               **recommended())
                 for es_n0 in (20.0, 20.0, 3.0, 1.0)]
        await self.run_serial(tasks)
        if not all(item.expected.detected for item in tasks):
            self.env.scoreboard.failures.append(
                ("target code at the recommended setting", "every task detected by the model",
                 [item.expected.et_index for item in tasks]))
        latencies = [item.latency for item in tasks]
        reported = [item.result["cycles"] for item in tasks]
        allowance = RATE_RECOVERY_ALLOWANCE[self.build.name]
        target = LATENCY_TARGET[self.build.name]
        worst = max(latencies)
        self.figures.update(core_cycles_measured=latencies, core_cycles_reported=reported,
                            rate_recovery_allowance=allowance, block_estimate=worst + allowance,
                            target=target, list_size=size)
        self.logger.info(f"target code, L={size}: core {latencies} cycles (reported {reported}),"
                         f" plus rate recovery {allowance} = {worst + allowance}, target {target}")
        if worst + allowance > target:
            self.env.scoreboard.failures.append(
                ("target code N=512 K=64 A=40 E=432", f"core + {allowance} <= {target}",
                 f"{worst} + {allowance} = {worst + allowance}"))


@pyuvm.test()
class test_noise_fraction(CoreTest):
    """Mean noise-only cycles against a full decode, at the recommended setting and CRC only."""

    cover = {"rntis1", "rntis4", "limit_on", "outcome_early_termination"}
    level = 4
    a = TARGET_A
    seed = 1414

    async def body(self):
        rng = np.random.default_rng(self.seed)
        size = self.build.num_paths
        count = 300 if LONG else 24
        e = model.coreset.LLR_PER_CCE * self.level
        es_n0 = NOISE_ES_N0[self.level]
        setting = recommended()
        self.figures.update(level=self.level, a=self.a, noise_es_n0_db=es_n0,
                            setting=dict(base_factor=setting["limit"].base_factor,
                                         slope_factor=setting["limit"].slope_factor,
                                         gate_factor=setting["gate_factor"]))
        for label, fields in (("recommended", setting), ("crc_only", CRC_ONLY)):
            for rnti in ((RNTI,), RNTIS4):
                full = [self.dci_task("full", self.a, e, size, rng, es_n0_db=20.0, rnti=rnti,
                                      **fields) for _ in range(2)]
                noise = [self.dci_task("noise", self.a, e, size, rng, es_n0_db=es_n0,
                                       rnti=rnti, noise_only=True, **fields)
                         for _ in range(count)]
                await self.run_serial(full + noise)
                n = full[0].plan.n
                if any(i.expected.et_index != n for i in full):
                    self.env.scoreboard.failures.append(("full decodes", "run to the end",
                                                         [i.expected.et_index for i in full]))
                full_mean = float(np.mean([i.latency for i in full]))
                noise_mean = float(np.mean([i.latency for i in noise]))
                model_fraction = float(np.mean([i.expected.et_index for i in noise]) / n)
                fraction = noise_mean / full_mean
                key = f"{label}_rntis{len(rnti)}"
                self.figures[key] = dict(full_cycles=full_mean, noise_cycles=noise_mean,
                                         fraction=round(fraction, 3),
                                         model_leaf_fraction=round(model_fraction, 3),
                                         model_detections=sum(i.expected.detected for i in noise),
                                         trials=count)
                self.logger.info(f"AL{self.level} A={self.a} {key}: noise {noise_mean:.1f} / "
                                 f"full {full_mean:.1f} = {fraction:.3f} (model leaf fraction "
                                 f"{model_fraction:.3f})")
                if label == "recommended" and fraction > NOISE_FRACTION_TARGET:
                    self.env.scoreboard.failures.append(
                        (f"AL{self.level} A={self.a} noise-only, {len(rnti)} RNTIs, "
                         f"recommended setting", f"mean fraction <= {NOISE_FRACTION_TARGET}",
                         f"{fraction:.3f}"))


@pyuvm.test()
class test_noise_fraction_al8(test_noise_fraction):
    """The same measurement for AL8 candidates."""

    level = 8
    seed = 1418


@pyuvm.test()
class test_noise_fraction_al1(test_noise_fraction):
    """The same measurement for AL1 candidates."""

    level = 1
    seed = 1411


@pyuvm.test()
class test_noise_fraction_al2(test_noise_fraction):
    """The same measurement for AL2 candidates."""

    level = 2
    seed = 1412


@pyuvm.test()
class test_noise_fraction_al16(test_noise_fraction):
    """The same measurement for AL16 candidates."""

    level = 16
    seed = 1416


@pyuvm.test()
class test_noise_fraction_a100(test_noise_fraction):
    """The same measurement for AL4 candidates with a 100-bit payload."""

    a = 100
    seed = 1400
