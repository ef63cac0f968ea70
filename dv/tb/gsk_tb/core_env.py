import os
import random

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge
from pyuvm import (ConfigDB, uvm_analysis_port, uvm_component, uvm_driver, uvm_env,
                   uvm_sequence_item, uvm_sequencer, uvm_tlm_analysis_fifo)

from . import model
from .pkg import build as get_build
from .pkg import package

TASK_DONE = 0
TASK_CANCELLED = 2
COMPARED_FIELDS = ("detected", "payload", "rnti_index", "metric", "path_metrics",
                   "selected_path", "et_index")


def current_build():
    return get_build(os.environ.get("GSK_BUILD", "large"))


# SEQUENCE ITEMS
class CoreTask(uvm_sequence_item):
    """One decode task with its slot contents and the model's expected result."""

    def __init__(self, name, plan, llrs, list_size, rnti=(0,), rnti_valid=None, limit=None,
                 tag=0, plan_slot=None, chan_slot=None, load_plan=True, load_chan=True,
                 expect_cancel=False, gate_factor=0, scale=None):
        super().__init__(name)
        self.kind = "task"
        self.plan = plan
        self.llrs = [int(v) for v in llrs]
        self.list_size = list_size
        self.rnti = list(rnti) + [0] * (4 - len(rnti))
        self.rnti_valid = (1 << len(rnti)) - 1 if rnti_valid is None else rnti_valid
        # S as rate recovery forms it, unless a test drives its own
        self.limit = limit
        self.gate_factor = gate_factor
        self.scale = model.llr_scale(plan, self.llrs) if scale is None else int(scale)
        self.tag = tag
        self.plan_slot = plan_slot
        self.chan_slot = chan_slot
        self.load_plan = load_plan
        self.load_chan = load_chan
        self.expect_cancel = expect_cancel
        self.expected = model.expected(plan, self.llrs, list_size, rnti, self.rnti_valid,
                                       limit, self.scale, gate_factor)
        self.accept_cycle = None
        self.result = None
        self.result_cycle = None

    def task_fields(self):
        return dict(tag=self.tag, chan_slot=self.chan_slot, plan_slot=self.plan_slot,
                    n_log2=self.plan.n_log2, k=self.plan.k, a=self.plan.a,
                    list_log2=self.list_size.bit_length() - 1, rnti_valid=self.rnti_valid,
                    rnti=self.rnti, scale=self.scale, limit_enable=int(self.limit is not None),
                    base_factor=self.limit.base_factor if self.limit else 0,
                    slope_factor=self.limit.slope_factor if self.limit else 0,
                    gate_factor=self.gate_factor)

    @property
    def latency(self):
        return self.result_cycle - self.accept_cycle

    def __str__(self):
        return (f"{self.get_name()} tag={self.tag} N={self.plan.n} K={self.plan.k} "
                f"A={self.plan.a} L={self.list_size} rnti_valid={self.rnti_valid:#x} "
                f"S={self.scale} limit={tuple(self.limit) if self.limit else None} "
                f"gate_factor={self.gate_factor}")


class CoreCancel(uvm_sequence_item):
    def __init__(self, name, tag):
        super().__init__(name)
        self.kind = "cancel"
        self.tag = tag


# DRIVER
class CoreDriver(uvm_driver):
    """Loads plan and channel slots, then hands the task over; never reloads a busy slot."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.build = current_build()
        self.pkg = package()
        self.users = {("plan", 0): set(), ("plan", 1): set(), ("chan", 0): set(),
                      ("chan", 1): set()}
        self.freed = Event()
        self.next_slot = 0

    def release(self, item):
        for key in (("plan", item.plan_slot), ("chan", item.chan_slot)):
            self.users[key].discard(item.tag)
        self.freed.set()

    async def idle_inputs(self):
        dut = self.dut
        for name in ("task_valid_i", "cancel_valid_i", "plan_wr_valid_i", "chan_wr_valid_i",
                     "parity_inject_i", "task_i", "cancel_tag_i", "plan_wr_i",
                     "chan_wr_slot_i", "chan_wr_row_i", "chan_wr_data_i"):
            getattr(dut, name).value = 0

    async def run_phase(self):
        await self.idle_inputs()
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.kind == "cancel":
                await self.cancel(item)
            else:
                await self.issue(item)
            self.seq_item_port.item_done()

    async def cancel(self, item):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.cancel_valid_i.value = 1
        dut.cancel_tag_i.value = item.tag
        await RisingEdge(dut.clk_i)
        dut.cancel_valid_i.value = 0

    def _pick(self, kind, wanted):
        if wanted is not None:
            return wanted
        for slot in (self.next_slot, 1 - self.next_slot):
            if not self.users[(kind, slot)]:
                return slot
        return self.next_slot

    async def issue(self, item):
        dut = self.dut
        item.plan_slot = self._pick("plan", item.plan_slot)
        item.chan_slot = self._pick("chan", item.chan_slot)
        self.next_slot = 1 - item.chan_slot
        while ((item.load_plan and self.users[("plan", item.plan_slot)])
               or (item.load_chan and self.users[("chan", item.chan_slot)])):
            self.freed.clear()
            await self.freed.wait()
        await RisingEdge(dut.clk_i)
        if item.load_plan:
            layout = self.pkg["gsk_plan_wr_t"]
            for entry in model.plan_entries(item.plan, item.plan_slot):
                dut.plan_wr_valid_i.value = 1
                dut.plan_wr_i.value = layout.pack(entry)
                await RisingEdge(dut.clk_i)
            dut.plan_wr_valid_i.value = 0
        if item.load_chan:
            rows = model.channel_rows(item.llrs, self.build.row_llrs)
            for number, row in enumerate(rows):
                word = 0
                for index, value in enumerate(row):
                    word |= (value & 0x7F) << (7 * index)
                dut.chan_wr_valid_i.value = 1
                dut.chan_wr_slot_i.value = item.chan_slot
                dut.chan_wr_row_i.value = number
                dut.chan_wr_data_i.value = word
                await RisingEdge(dut.clk_i)
            dut.chan_wr_valid_i.value = 0
        self.users[("plan", item.plan_slot)].add(item.tag)
        self.users[("chan", item.chan_slot)].add(item.tag)
        dut.task_i.value = self.pkg["gsk_task_t"].pack(item.task_fields())
        dut.task_valid_i.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            ready = int(dut.task_ready_o.value)
            await RisingEdge(dut.clk_i)
            if ready:
                break
        item.accept_cycle = self.cdb_counter().value
        dut.task_valid_i.value = 0
        self.logger.info(f"accepted at cycle {item.accept_cycle}: {item}")
        self.ap.write(item)

    def cdb_counter(self):
        return ConfigDB().get(None, "", "CYCLES")


# MONITOR AND RESULT READY
class CoreMonitor(uvm_component):
    """Collects results at their handshake and checks that a pending result holds still."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.pkg = package()
        self.protocol_errors = []
        self.ready_probability = 1.0
        self.rng = random.Random(7)

    async def drive_ready(self):
        dut = self.dut
        while True:
            dut.result_ready_i.value = int(self.rng.random() < self.ready_probability)
            await RisingEdge(dut.clk_i)

    async def run_phase(self):
        dut = self.dut
        cocotb.start_soon(self.drive_ready())
        counter = ConfigDB().get(None, "", "CYCLES")
        pending = None
        first_valid = None
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                pending = None
                continue
            valid = int(dut.result_valid_o.value)
            if pending is not None and not valid:
                self.protocol_errors.append(f"cycle {counter.value}: result_valid_o dropped "
                                            "before its handshake")
                pending = None
            if not valid:
                continue
            word = int(dut.result_o.value)
            if pending is not None and word != pending:
                self.protocol_errors.append(f"cycle {counter.value}: result_o changed while "
                                            "waiting for result_ready_i")
            if pending is None:
                first_valid = counter.value
            pending = word
            if int(dut.result_ready_i.value):
                result = self.pkg["gsk_task_result_t"].unpack(word)
                self.ap.write((result, first_valid))
                pending = None


# SCOREBOARD
class CoreScoreboard(uvm_component):
    """Matches each result with its accepted task by tag and compares it with the model."""

    def build_phase(self):
        self.task_fifo = uvm_tlm_analysis_fifo("task_fifo", self)
        self.result_fifo = uvm_tlm_analysis_fifo("result_fifo", self)
        self.task_export = self.task_fifo.analysis_export
        self.result_export = self.result_fifo.analysis_export
        self.outstanding = {}
        self.completed = []
        self.failures = []
        self.driver = None

    async def run_phase(self):
        cocotb.start_soon(self._collect_tasks())
        while True:
            result, cycle = await self.result_fifo.get()
            await self._drain_tasks()
            self.check(result, cycle)

    async def _collect_tasks(self):
        while True:
            item = await self.task_fifo.get()
            self._accept(item)

    async def _drain_tasks(self):
        while True:
            ok, item = self.task_fifo.try_get()
            if not ok:
                return
            self._accept(item)

    def _accept(self, item):
        if item.tag in self.outstanding:
            self.failures.append((str(item), "tag unused", "tag already outstanding"))
        self.outstanding[item.tag] = item

    def check(self, result, cycle):
        tag = result["tag"]
        item = self.outstanding.pop(tag, None)
        if item is None:
            self.failures.append((f"result tag {tag}", "a result only for an accepted task",
                                  "result with no outstanding task"))
            return
        item.result = result
        item.result_cycle = cycle
        if self.driver is not None:
            self.driver.release(item)
        self.completed.append(item)
        self.compare(item, result)

    def compare(self, item, result):
        if item.expect_cancel:
            if result["status"] != TASK_CANCELLED:
                self.failures.append((str(item), "status TaskCancelled",
                                      f"status {result['status']}"))
            return
        if result["status"] != TASK_DONE:
            self.failures.append((str(item), "status TaskDone", f"status {result['status']}"))
            return
        expected = expected_fields(item.expected)
        seen = {name: result[name] for name in COMPARED_FIELDS}
        seen["path_metrics"] = list(seen["path_metrics"])
        diff = {name: (expected[name], seen[name]) for name in COMPARED_FIELDS
                if expected[name] != seen[name]}
        if diff:
            self.failures.append((str(item), {k: hexify(v[0]) for k, v in diff.items()},
                                  {k: hexify(v[1]) for k, v in diff.items()}))


def hexify(value):
    if isinstance(value, list):
        return [hex(v) for v in value]
    return hex(value)


def expected_fields(result):
    return dict(detected=int(result.detected), payload=result.payload_int,
                rnti_index=int(result.rnti_index), metric=int(result.metric),
                path_metrics=[int(v) for v in result.path_metrics],
                selected_path=int(result.selected_path), et_index=int(result.et_index))


# ENVIRONMENT
class CoreEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = CoreDriver("driver", self)
        self.monitor = CoreMonitor("monitor", self)
        self.scoreboard = CoreScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.driver.ap.connect(self.scoreboard.task_export)
        self.monitor.ap.connect(self.scoreboard.result_export)
        self.scoreboard.driver = self.driver


__all__ = ["CoreTask", "CoreCancel", "CoreEnv", "current_build"]
