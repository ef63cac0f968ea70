import os

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_sequence, uvm_test

from gsk_tb import model
from gsk_tb.clock import reset, start_clock
from gsk_tb.core_env import CoreCancel, CoreEnv, CoreTask, current_build
from gsk_tb.runner import write_figures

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
                 limit=None, noise_only=False, sent_rnti=None, **kwargs):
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
                         rnti=rnti, limit=limit, **kwargs)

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
                result = model.expected(plan, recovered, size, (RNTI,))
                if result.et_index == first:
                    found = (seed, recovered)
                    break
            assert found is not None, f"no input kills every path at leaf {first} for L={size}"
            self.notes.append(f"L={size}: seed {found[0]} kills every path at leaf {first}")
            items.append(self.task(f"first CRC kill L={size} seed={found[0]}", plan, found[1],
                                   size, rnti=(RNTI,)))
        await self.run_items(items)


@pyuvm.test()
class test_first_crc_kill_gated(CoreTest):
    """Every path killed at the first CRC bit with the recommended CRC gate."""

    cover = {"killed_at_first_crc", "list1", "list{L}"}

    async def body(self):
        plan = model.dci_plan(TARGET_A, TARGET_E)
        first = next(bit.leaf for bit in plan.info if bit.is_crc)
        gate = model.bler_setting()["crc_gate"]
        items = []
        for size in self.list_sizes():
            found = None
            for seed in range(4000):
                rng = np.random.default_rng(50_000 + seed)
                recovered = model.recover(model.noise_llrs(TARGET_E, 0.0, rng), plan)
                result, events, _ = model.crc_trace(plan, recovered, size, (RNTI,),
                                                    crc_gate=gate)
                if result.et_index == first and any(e["magnitude"] >= gate for e in events):
                    found = (seed, recovered)
                    break
            assert found is not None, f"no input kills every path at leaf {first} for L={size}"
            self.notes.append(f"L={size}: seed {found[0]} kills every path at leaf {first}")
            items.append(self.task(f"gated first CRC kill L={size} seed={found[0]}", plan,
                                   found[1], size, rnti=(RNTI,), crc_gate=gate))
        await self.run_items(items)


@pyuvm.test()
class test_crc_gate_boundary(CoreTest):
    """The gate one above, at and one below abs(lambda) of a mismatching CRC bit, and no gate at
    L = 1."""

    cover = {"outcome_detected", "outcome_early_termination", "rntis2", "list1"}

    def first_mismatch(self, plan, llrs, size, rnti, from_bit):
        """The first CRC check from p_from_bit on that no agreeing RNTI or expected bit meets,
        provided every earlier mismatch stays below all three gates."""
        _, events, _ = model.crc_trace(plan, llrs, size, rnti, crc_gate=model.GATE_MAX)
        for index, event in enumerate(events):
            if event["mismatch"] and event["j"] >= from_bit:
                earlier = [e["magnitude"] for e in events[:index] if e["mismatch"]]
                if all(magnitude < event["magnitude"] - 1 for magnitude in earlier):
                    return event
                return None
        return None

    def boundary(self, name, plan, llrs, size, rnti, event):
        items = []
        for gate, outcome in ((event["magnitude"] + 1, "below"), (event["magnitude"], "at"),
                              (event["magnitude"] - 1, "above")):
            label = f"{name} L={size} p_{event['j']} |lambda| {event['magnitude']} {outcome}"
            items.append(self.task(label, plan, llrs, size, rnti=rnti, crc_gate=gate))
            self.notes.append(f"{label}: gate {gate}, model et_index "
                              f"{items[-1].expected.et_index}")
        if size == 1:
            # one path keeps the hard rule, so every gate stops it at the mismatch
            survived = [item.expected.et_index > event_leaf(plan, event) for item in items]
            assert survived == [False, False, False], survived
        return items

    async def body(self):
        rng = np.random.default_rng(1515)
        plan = model.dci_plan(TARGET_A, TARGET_E)
        sent = RNTI
        listed = (sent ^ 0x8000, sent ^ 0x0080)  # split at p_8, the one left fails at p_16
        items = []
        # The masked case starts its search at p_16, since a list of two or more paths
        # nearly always meets an unmasked mismatch first.
        cases = [(1, "noise", (RNTI,), 0), (self.build.num_paths, "noise", (RNTI,), 0),
                 (1, "masked", listed, 16), (2, "masked", listed, 16)]
        for size, name, rnti, from_bit in cases:
            for _ in range(500):
                if name == "noise":
                    channel = model.noise_llrs(TARGET_E, -2.0, rng)
                else:
                    payload = rng.integers(0, 2, TARGET_A)
                    channel = model.qpsk_llrs(model.dci_codeword(payload, sent, TARGET_E),
                                              -3.0, rng)
                recovered = model.recover(channel, plan)
                event = self.first_mismatch(plan, recovered, size, rnti, from_bit)
                if event is not None and 1 < event["magnitude"] < 127:
                    break
            else:
                raise AssertionError(f"no {name} input with a usable mismatch at L={size}")
            items += self.boundary(name, plan, recovered, size, rnti, event)
        await self.run_items(items)


@pyuvm.test()
class test_single_path_gate(CoreTest):
    """L = 1 at the recommended CRC_GATE, on inputs whose first CRC mismatch lies below the
    gate, decides as the hard rule."""

    cover = {"list1", "outcome_detected", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(1717)
        plan = model.dci_plan(TARGET_A, TARGET_E)
        gate = model.bler_setting()["crc_gate"]
        items = []
        wanted = {"noise": 6, "weak": 3, "clean": 2}
        for kind, count in wanted.items():
            for _ in range(2000):
                if count == 0:
                    break
                if kind == "noise":
                    channel = model.noise_llrs(TARGET_E, -2.0, rng)
                else:
                    payload = rng.integers(0, 2, TARGET_A)
                    channel = model.qpsk_llrs(model.dci_codeword(payload, RNTI, TARGET_E),
                                              -5.0 if kind == "weak" else 6.0, rng)
                recovered = model.recover(channel, plan)
                _, events, _ = model.crc_trace(plan, recovered, 1, (RNTI,), crc_gate=gate)
                mismatch = next((e for e in events if e["mismatch"]), None)
                if kind != "clean" and (mismatch is None or mismatch["magnitude"] >= gate):
                    continue
                item = self.task(f"L=1 {kind} gate {gate}", plan, recovered, 1, rnti=(RNTI,),
                                 crc_gate=gate)
                hard = model.expected(plan, recovered, 1, (RNTI,))
                assert (item.expected.detected, item.expected.et_index) == (
                    hard.detected, hard.et_index), "the model's L = 1 decode depends on the gate"
                if mismatch is not None:
                    self.notes.append(f"{kind}: p_{mismatch['j']} |lambda| "
                                      f"{mismatch['magnitude']} below gate {gate}, model stops "
                                      f"at {item.expected.et_index}")
                items.append(item)
                count -= 1
            assert count == 0, f"too few {kind} inputs for the L = 1 gate check"
        await self.run_items(items)


def event_leaf(plan, event):
    return next(bit.leaf for bit in plan.info if bit.is_crc and bit.index == event["j"])


@pyuvm.test()
class test_threshold_profile_ends(CoreTest):
    """The ramped threshold exactly at and one unit past its limit at the first and last pass."""

    cover = {"threshold_on", "outcome_detected", "outcome_early_termination"}

    async def body(self):
        rng = np.random.default_rng(1616)
        plan = model.dci_plan(TARGET_A, TARGET_E)
        ramp = model.bler_setting()["threshold_ramp"]
        size = self.build.num_paths
        first = plan.nodes[0].last_leaf
        span = plan.n - 1 - first
        items = []

        # first pass: limit(first) is 16 threshold - ramp span, so 16 M1 meets it exactly
        recovered = model.recover(model.noise_llrs(TARGET_E, -4.0, rng), plan)
        _, _, offsets = model.crc_trace(plan, recovered, size, (RNTI,))
        first_metric = offsets[0]
        for extra, stops in ((0, False), (-1, True)):
            threshold = first_metric + (ramp * span) // 16 + extra
            item = self.task(f"first pass, threshold {threshold} ramp {ramp}", plan, recovered,
                             size, rnti=(RNTI,), threshold=threshold, threshold_ramp=ramp)
            assert (item.expected.et_index == first) == stops, item.expected.et_index
            items.append(item)

        # last pass: with N = 32 and K = 1 the whole code is one REP node that ends at leaf
        # N - 1, where the limit is the threshold whatever the ramp
        plain = model.plain_plan(32, 1)
        for _ in range(100):
            channel = model.qpsk_llrs(model.plain_codeword(plain, rng.integers(0, 2, 1)), -6.0,
                                      rng)
            recovered = model.plain_recover(channel)
            base = model.expected(plain, recovered, size).metric
            if base > 0:
                break
        for threshold, stops in ((base, False), (base - 1, True)):
            item = self.task(f"N=32 K=1 REP, threshold {threshold} ramp 0xffff", plain,
                             recovered, size, threshold=threshold,
                             threshold_ramp=model.RAMP_MAX)
            assert item.expected.detected != stops and item.expected.et_index == 32 - stops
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
        tasks = [self.dci_task("target", TARGET_A, TARGET_E, size, rng, es_n0_db=es_n0)
                 for es_n0 in (20.0, 20.0, 3.0, 1.0)]
        await self.run_serial(tasks)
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
    """Mean noise-only cycles against a full decode, at the recommended AL4 setting and CRC only."""

    cover = {"rntis1", "rntis4", "outcome_early_termination"}
    level = 4
    seed = 1414

    async def body(self):
        rng = np.random.default_rng(self.seed)
        size = self.build.num_paths
        count = 300 if LONG else 24
        e = model.coreset.LLR_PER_CCE * self.level
        try:
            setting = model.bler_setting(self.level)
        except LookupError as error:
            setting = None
            self.env.scoreboard.failures.append(("recommended setting", "given by the BLER run",
                                                 str(error)))
        es_n0 = setting.pop("es_n0_db") if setting else -4.25
        settings = [("crc_only", dict(threshold=model.THRESHOLD_OFF))]
        if setting is not None:
            settings.insert(0, ("recommended", setting))
        self.figures.update(level=self.level, setting=setting, noise_es_n0_db=es_n0)
        for label, fields in settings:
            for rnti in ((RNTI,), RNTIS4):
                full = [self.dci_task("full", TARGET_A, e, size, rng, es_n0_db=20.0,
                                      rnti=rnti, **fields) for _ in range(2)]
                noise = [self.dci_task("noise", TARGET_A, e, size, rng, es_n0_db=es_n0,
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
                self.logger.info(f"AL{self.level} {key}: noise {noise_mean:.1f} / full "
                                 f"{full_mean:.1f} = {fraction:.3f} (model leaf fraction "
                                 f"{model_fraction:.3f})")
                if label == "recommended" and fraction > NOISE_FRACTION_TARGET:
                    self.env.scoreboard.failures.append(
                        (f"AL{self.level} noise-only, {len(rnti)} RNTIs, {fields}",
                         f"mean fraction <= {NOISE_FRACTION_TARGET}", f"{fraction:.3f}"))


@pyuvm.test()
class test_noise_fraction_al8(test_noise_fraction):
    """The same measurement for AL8 candidates near the AL8 crossing, at the AL8 setting."""

    level = 8
    seed = 1418
