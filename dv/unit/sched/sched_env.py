"""Behavioural cores, planner, rate recovery, ingest and tracker around the scheduler."""

import os
import random
from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge, ReadOnly

from gsk_model import blind
from gsk_model.coding import rm_mode, select_n_log2
from gsk_tb.pkg import build, package

MODE_CODE = {"repeat": 0, "puncture": 1, "shorten": 2}
TASK_DONE, TASK_PARITY, TASK_CANCELLED = 0, 1, 2
CAND_OK, CAND_LLR_ERROR, CAND_PARITY, CAND_ABORTED, CAND_TIMEOUT, CAND_WITHDRAWN = range(6)
JOB_OK, JOB_ABORTED, JOB_WATCHDOG, JOB_STALE = 0x00, 0x30, 0x32, 0x33
LLR_PER_CCE = 108
NUM_REGIONS = 4


def value(handle):
    raw = handle.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


def expected_code(a, aggregation, n_max_log2=9):
    """N and fill mode of a task, by TS 38.212 sections 5.3.1.2 and 5.4.1.1 in the model."""
    k = a + 24
    e = LLR_PER_CCE * aggregation
    n_log2 = select_n_log2(k, e, n_max_log2)
    return n_log2, MODE_CODE[rm_mode(k, e, 1 << n_log2)]


@dataclass
class Cand:
    start: int
    aggregation: int

    @property
    def al_log2(self):
        return self.aggregation.bit_length() - 1


@dataclass
class Job:
    ring: int
    seq: int
    cands: list
    sizes: list
    region: int = 0
    occasion: int = 0
    last: bool = False
    n_max_log2: int = 9
    list_log2: int = 3
    rnti: tuple = (0x1234, 0, 0, 0)
    rnti_valid: int = 1
    tag: int = 0
    limit_enable: bool = False
    base_factor: int = 0
    slope_factor: int = 0
    gate_factor: int = 0

    def profile(self):
        """Word 3 fields that every task of this job carries, read through the model's job."""
        job = blind.DecodeJob(region=None, candidates=[], sizes=list(self.sizes),
                              rnti=list(self.rnti), limit_enable=self.limit_enable,
                              base_factor=self.base_factor, slope_factor=self.slope_factor,
                              gate_factor=self.gate_factor)
        limit = job.limit
        return dict(limit_enable=int(limit is not None),
                    base_factor=limit.base_factor if limit else self.base_factor,
                    slope_factor=limit.slope_factor if limit else self.slope_factor,
                    gate_factor=job.gate_factor)

    def packed(self, types):
        if getattr(self, "_word", None) is None:
            self._word = self._pack(types)
        return self._word

    def _pack(self, types):
        return types["gsk_dec_job_t"].pack(
            ring=self.ring, seq=self.seq, tag=self.tag, region=self.region,
            occasion=self.occasion, last_of_occasion=int(self.last),
            num_cands=len(self.cands),
            cands=[{"start_cce": c.start, "al_log2": c.al_log2} for c in self.cands]
            + [{"start_cce": 0, "al_log2": 0}] * (64 - len(self.cands)),
            num_sizes=len(self.sizes), sizes=list(self.sizes) + [0] * (4 - len(self.sizes)),
            n_max_log2_ten=int(self.n_max_log2 == 10), rnti_valid=self.rnti_valid,
            rnti=list(self.rnti), list_log2=self.list_log2,
            limit_enable=int(self.limit_enable), base_factor=self.base_factor,
            slope_factor=self.slope_factor, gate_factor=self.gate_factor, result_addr=0)


@dataclass
class Outcome:
    """What the behavioural core reports for one task."""

    detected: bool = False
    cycles: int = 60
    parity_runs: int = 0  # the first runs of this task end with a parity error


def payload_of(region, start, aggregation, a):
    return (region << 60) | (start << 40) | (aggregation << 20) | a


@dataclass
class TaskRun:
    tag: int
    core: int
    cycle: int
    chan: dict
    plan: dict
    task: dict
    remaining: int = 0
    cancelled: bool = False
    key: tuple = field(default=())


class CoreModel:
    """Holds one running and one queued task, honours tagged cancels and reports every task."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.chan = [None, None]
        self.plan = [None, None]
        self.held = []  # running first
        self.results = []
        self.ignored_cancels = []
        self.hold = None  # predicate on a TaskRun: keep it running
        self.result_delay = lambda run: 0

    def ready(self):
        return len(self.held) < 2

    def accept(self, task):
        chan = self.chan[task["chan_slot"]]
        plan = self.plan[task["plan_slot"]]
        env = self.env
        env.check(chan is not None and chan["loaded"], f"core {self.index} task on an unloaded channel slot")
        env.check(plan is not None and plan["loaded"], f"core {self.index} task on an unloaded plan slot")
        a = task["a"]
        key = (chan["region"], chan["occasion"], chan["start"], chan["aggregation"], a)
        n_log2, mode = expected_code(a, chan["aggregation"], env.n_max_log2)
        env.check(task["n_log2"] == n_log2, f"task N 2^{task['n_log2']} for {key}, expected 2^{n_log2}")
        env.check(chan["n_log2"] == n_log2 and chan["mode"] == mode,
                  f"channel slot (N 2^{chan['n_log2']}, mode {chan['mode']}) does not fit task {key}")
        env.check(task["k"] == a + 24 and plan["k"] == task["k"] and plan["n_log2"] == n_log2
                  and plan["mode"] == mode and plan["e"] == LLR_PER_CCE * chan["aggregation"],
                  f"plan slot {plan} does not fit task {key}")
        env.check_profile(task, chan)
        run = TaskRun(task["tag"], self.index, env.cycle, chan, plan, task, key=key)
        outcome = env.outcome(key)
        run.remaining = outcome.cycles
        self.held.append(run)
        env.accepted.append(run)

    def cancel(self, tag):
        for run in self.held:
            if run.tag == tag and not run.cancelled:
                run.cancelled = True
                run.remaining = min(run.remaining, 3)
                self.env.cancels.append((self.env.cycle, self.index, tag, run.key))
                return
        self.ignored_cancels.append((self.env.cycle, tag))
        self.env.cancels.append((self.env.cycle, self.index, tag, None))

    def step(self):
        if not self.held:
            return
        run = self.held[0]
        if self.hold is not None and not run.cancelled and self.hold(run):
            return
        run.remaining -= 1
        if run.remaining > 0:
            return
        self.held.pop(0)
        result = self.env.make_result(run)
        self.results.append((run, result[1], self.env.cycle + self.result_delay(run)))

    def result_ready(self):
        return bool(self.results) and self.results[0][2] <= self.env.cycle

    def slot_in_use(self, kind, slot):
        return any(r.task[f"{kind}_slot"] == slot for r in self.held)


class LoaderModel:
    """Planner or rate recovery: one request at a time, done pulse after a fixed time."""

    def __init__(self, env, kind, latency):
        self.env = env
        self.kind = kind
        self.latency = latency
        self.busy = None
        self.done_pulse = False
        self.requests = []

    def ready(self):
        return self.busy is None

    def accept(self, req):
        core = req["core"].bit_length() - 1
        slot = req["slot"]
        model = self.env.cores[core]
        self.env.check(not model.slot_in_use(self.kind, slot),
                       f"{self.kind} write into core {core} slot {slot} while a task uses it")
        if self.kind == "chan":
            region = self.env.region_of_base(req["region"]["base_slot"])
            content = dict(region=region, occasion=self.env.occasion[region],
                           start=req["start_cce"], aggregation=1 << req["al_log2"],
                           n_log2=req["n_log2"], mode=req["mode"], e=req["e"],
                           scale=self.env.scale_rng.randint(0, 63 << req["n_log2"]))
            self.env.check(req["e"] == LLR_PER_CCE << req["al_log2"], "rate recovery E")
        else:
            content = dict(n_log2=req["n_log2"], k=req["k"], a=req["a"], e=req["e"],
                           mode=req["mode"])
        content["loaded"] = False
        getattr(model, self.kind)[slot] = content
        self.requests.append((self.env.cycle, core, slot, dict(content)))
        self.busy = [self.latency, core, slot, content]

    def step(self):
        self.done_pulse = False
        if self.busy is None:
            return
        self.busy[0] -= 1
        if self.busy[0] == 0:
            _, core, slot, content = self.busy
            self.env.check(not self.env.cores[core].slot_in_use(self.kind, slot),
                           f"{self.kind} slot {slot} of core {core} written under a task")
            content["loaded"] = True
            self.done_pulse = True
            self.finished = content
            self.busy = None


class Env:
    def __init__(self, dut, rr_latency=12, plan_latency=8):
        self.dut = dut
        self.build = build(os.environ.get("GSK_BUILD", "large"))
        self.types = package(("GSK_BUILD_SMALL",) if self.build.name == "small" else ())
        self.num_cores = self.build.num_cores
        self.n_max_log2 = 9
        # S of each recovery, and a different value on the port outside the done pulse
        self.scale_rng = random.Random(20261221)
        self.cycle = 0
        self.errors = []
        self.cores = [CoreModel(self, c) for c in range(self.num_cores)]
        self.rr = LoaderModel(self, "chan", rr_latency)
        self.planner = LoaderModel(self, "plan", plan_latency)
        self.jobs = [[], []]
        self.posted = []
        self.records = []
        self.job_dones = []
        self.releases = []
        self.accepted = []
        self.cancels = []
        self.results = []
        self.parity_events = []
        self.job_accepts = []
        self.outcomes = {}
        if self.build.cce_slots >= 160:
            self.base = [0, 40, 80, 120]  # region base slots
            self.cce_count = [32, 32, 32, 32]
        else:
            self.base = [0, 32, 48, 56]
            self.cce_count = [32, 16, 8, 8]
        self.occasion = [0] * NUM_REGIONS
        self.ring_mask = [0] * NUM_REGIONS  # RING_MASK of each region, 0 after reset
        self.overlap = 0  # OVERLAP flag of each region, one bit each
        self.slot_valid = 0
        self.flush = 0
        self.ring_abort = 0  # RING_CTRL.ABORT level of each ring
        self.isolate = 0
        self.forces = {}  # cycle -> regions whose counter FORCE steps at the end of it
        self.watchdog = 0
        self.held = None  # (region, occasion) of a job accepted at the host
        self.rec_ready = lambda cycle: True
        self.done_ready = lambda cycle: True
        self.release_follows = True
        self.pending_release = []

    # CHECKS
    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def region_of_base(self, base):
        return self.base.index(base)

    def outcome(self, key):
        return self.outcomes.get(key, Outcome())

    def set_valid(self, region, start, count):
        for cce in range(start, min(start + count, self.cce_count[region])):
            self.slot_valid |= 1 << (self.base[region] + cce)

    def make_result(self, run):
        region, occasion, start, aggregation, a = run.key
        outcome = self.outcome(run.key)
        status = TASK_DONE
        if run.cancelled:
            status = TASK_CANCELLED
        else:
            runs = sum(1 for r in self.results if r[1].key == run.key and r[2] == TASK_PARITY)
            if runs < outcome.parity_runs:
                status = TASK_PARITY
        detected = outcome.detected and status == TASK_DONE
        value = dict(tag=run.tag, status=status, detected=int(detected),
                     payload=payload_of(region, start, aggregation, a) if detected else 0,
                     rnti_index=1 if detected else 0, metric=100 + a if detected else 0,
                     path_metrics=[a + p for p in range(8)], selected_path=2 if detected else 0,
                     cycles=run.remaining + outcome.cycles, et_index=(1 << run.task["n_log2"]) - a)
        return (run, value)

    # STIMULUS
    def add_job(self, job):
        self.jobs[job.ring].append(job)
        self.posted.append(job)

    def check_profile(self, task, chan):
        """A task carries the list size, RNTIs and termination fields of a job that holds its
        candidate."""
        wanted = []
        for job in self.posted:
            if (job.region == chan["region"] and job.occasion == chan["occasion"]
                    and any(c.start == chan["start"] and c.aggregation == chan["aggregation"]
                            for c in job.cands)):
                fields = job.profile()
                fields.update(list_log2=job.list_log2, rnti_valid=job.rnti_valid,
                              rnti=list(job.rnti), scale=chan["scale"])
                wanted.append(fields)
        seen = {name: task[name] for name in ("limit_enable", "base_factor", "slope_factor",
                                              "gate_factor", "list_log2", "rnti_valid", "rnti",
                                              "scale")}
        self.check(seen in wanted, f"task {task['tag']:#x} at AL{chan['aggregation']} of region "
                   f"{chan['region']} occasion {chan['occasion']} carries {seen}, "
                   f"expected one of {wanted}")

    def region_cfg_word(self):
        if getattr(self, "_region_word", None) is not None:
            return self._region_word
        layout = self.types["gsk_region_cfg_t"]
        word = 0
        for r in range(NUM_REGIONS):
            word |= layout.pack(base_slot=self.base[r], cce_count=self.cce_count[r],
                                duration=1) << (32 * r)
        self._region_word = word
        return word

    def drive(self):
        dut = self.dut
        dut.job_valid_i.value = int(bool(self.jobs[0])) | (int(bool(self.jobs[1])) << 1)
        dut.job0_i.value = self.jobs[0][0].packed(self.types) if self.jobs[0] else 0
        dut.job1_i.value = self.jobs[1][0].packed(self.types) if self.jobs[1] else 0
        self.rec_ready_now = bool(self.rec_ready(self.cycle))
        self.done_ready_now = bool(self.done_ready(self.cycle))
        dut.cand_rec_ready_i.value = int(self.rec_ready_now)
        dut.job_done_ready_i.value = int(self.done_ready_now)
        dut.region_cfg_i.value = self.region_cfg_word()
        dut.ring_mask_i.value = sum((m & 0b11) << (2 * r) for r, m in enumerate(self.ring_mask))
        dut.region_overlap_i.value = self.overlap
        dut.occasion_i.value = sum((o & 0xFF) << (8 * r) for r, o in enumerate(self.occasion))
        dut.slot_valid_i.value = self.slot_valid
        ready = 0
        result_valid = 0
        result_word = 0
        width = self.types["gsk_task_result_t"].width
        for core in self.cores:
            ready |= int(core.ready()) << core.index
            if core.result_ready():
                result_valid |= 1 << core.index
                word = self.types["gsk_task_result_t"].pack(core.results[0][1])
                result_word |= word << (width * core.index)
        dut.task_ready_i.value = ready
        dut.result_valid_i.value = result_valid
        dut.result_i.value = result_word
        dut.plan_req_ready_i.value = int(self.planner.ready())
        dut.plan_done_i.value = int(self.planner.done_pulse)
        dut.rr_req_ready_i.value = int(self.rr.ready())
        dut.rr_done_valid_i.value = int(self.rr.done_pulse)
        dut.rr_llr_error_i.value = int(self.rr.done_pulse and self.llr_error_now())
        if self.rr.done_pulse:
            dut.rr_scale_i.value = self.rr.finished["scale"]
        else:
            dut.rr_scale_i.value = self.scale_rng.getrandbits(16)
        dut.flush_i.value = self.flush
        dut.ring_abort_i.value = self.ring_abort
        dut.isolate_i.value = self.isolate
        dut.watchdog_i.value = self.watchdog
        dut.held_valid_i.value = int(self.held is not None)
        dut.held_region_i.value = self.held[0] if self.held else 0
        dut.held_occasion_i.value = (self.held[1] & 0xFF) if self.held else 0

    def llr_error_now(self):
        content = self.rr.busy[3] if self.rr.busy else self.rr.requests[-1][3]
        key = (content["region"], content["start"], content["aggregation"])
        return key in getattr(self, "llr_errors", set())

    def sample(self):
        dut = self.dut
        types = self.types
        cycle = self.cycle
        # Tracker side
        job_ready = value(dut.job_ready_o)
        for ring in range(2):
            if self.jobs[ring] and (job_ready >> ring) & 1:
                job = self.jobs[ring].pop(0)
                self.job_accepts.append((cycle, job))
        if value(dut.cand_rec_valid_o) and self.rec_ready_now:
            rec = types["gsk_cand_rec_t"].unpack(value(dut.cand_rec_o))
            self.records.append((cycle, rec))
        if value(dut.job_done_valid_o) and self.done_ready_now:
            self.job_dones.append((cycle, value(dut.job_done_ring_o), value(dut.job_done_seq_o),
                                   value(dut.job_done_status_o)))
        release = value(dut.release_o)
        for region in range(NUM_REGIONS):
            if (release >> region) & 1:
                self.releases.append((cycle, region))
                if self.release_follows:
                    self.pending_release.append(region)
        if value(dut.parity_valid_o):
            self.parity_events.append((cycle, value(dut.parity_core_o), value(dut.parity_job_o)))
        # Cores
        task_valid = value(dut.task_valid_o)
        cancel_valid = value(dut.cancel_valid_o)
        result_ready = value(dut.result_ready_o)
        task_word = value(dut.task_o)
        cancel_word = value(dut.cancel_tag_o)
        twidth = types["gsk_task_t"].width
        for core in self.cores:
            c = core.index
            if (result_ready >> c) & 1 and core.result_ready():
                run, res, _ = core.results.pop(0)
                self.results.append((cycle, run, res["status"], res))
            if (cancel_valid >> c) & 1:
                core.cancel((cancel_word >> (8 * c)) & 0xFF)
            if (task_valid >> c) & 1 and core.ready():
                task = types["gsk_task_t"].unpack((task_word >> (twidth * c)) & ((1 << twidth) - 1))
                core.accept(task)
        # Loaders
        if value(dut.rr_req_valid_o) and self.rr.ready():
            self.rr.accept(types["gsk_rr_req_t"].unpack(value(dut.rr_req_o)))
        if value(dut.plan_req_valid_o) and self.planner.ready():
            self.planner.accept(types["gsk_plan_req_t"].unpack(value(dut.plan_req_o)))

    def advance(self):
        for core in self.cores:
            core.step()
        self.rr.step()
        self.planner.step()
        # The counter shows a release or FORCE from the next cycle, and the two give one step
        # when they meet in a cycle.
        for region in set(self.pending_release) | self.forces.pop(self.cycle, set()):
            self.occasion[region] = (self.occasion[region] + 1) & 0xFF
            mask = ((1 << self.cce_count[region]) - 1) << self.base[region]
            self.slot_valid &= ~mask
        self.pending_release = []
        self.cycle += 1

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.drive()
            await ReadOnly()
            self.sample()
            self.advance()
            if until is not None and until():
                break

    # VIEWS
    def records_of(self, ring, seq):
        return {rec["cand"]: rec["result"] for _, rec in self.records
                if rec["ring"] == ring and rec["seq"] == seq}

    def done_of(self, ring, seq):
        return [d for d in self.job_dones if d[1] == ring and d[2] == seq]
