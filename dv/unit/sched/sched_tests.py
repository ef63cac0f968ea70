import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from gsk_tb.clock import reset
from sched_env import (CAND_LLR_ERROR, CAND_OK, CAND_PARITY, CAND_TIMEOUT, CAND_WITHDRAWN,
                       JOB_ABORTED, JOB_OK, JOB_STALE,
                       JOB_WATCHDOG, TASK_CANCELLED, TASK_DONE, Cand, Env, Job, Outcome,
                       expected_code, payload_of, value)


async def setup(dut, clock=True, **kwargs):
    env = Env(dut, **kwargs)
    if not clock:
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env.drive()
    if clock:
        # The clock starts low, so the first rising edge already sees the driven inputs.
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await Timer(1, "ns")
    await reset(dut)
    return env


def finish(env):
    assert not env.errors, "\n".join(env.errors[:20])


def key(region, occasion, cand, a):
    return (region, occasion, cand.start, cand.aggregation, a)


def all_done(env, jobs):
    return lambda: all(env.done_of(j.ring, j.seq) for j in jobs)


def check_miss_record(rec, sizes, cand, region=0):
    """A candidate with no detection reports its last payload size."""
    a = sizes[-1]
    n_log2, _ = expected_code(a, cand.aggregation)
    assert rec["status"] == CAND_OK and rec["detected"] == 0, rec
    assert rec["size_index"] == len(sizes) - 1, rec
    assert rec["et_index"] == (1 << n_log2) - a, rec
    assert rec["payload"] == 0 and rec["metric"] == 0 and rec["selected_path"] == 0, rec


@cocotb.test()
async def expansion_order(dut):
    """Tasks are candidate by payload size, in that order, with N and mode from K and E."""
    env = await setup(dut)
    cands = [Cand(0, 2), Cand(4, 4), Cand(8, 8)]
    sizes = [20, 40, 60]
    job = Job(ring=1, seq=5, cands=cands, sizes=sizes)
    env.set_valid(0, 0, 16)
    env.add_job(job)
    await env.run(6000, until=all_done(env, [job]))
    finish(env)

    order = [(c, s) for c in range(len(cands)) for s in range(len(sizes))]
    index = {key(0, 0, cands[c], sizes[s]): (c, s) for c, s in order}
    seen = [index[run.key] for run in env.accepted]
    assert sorted(seen) == order, f"tasks run {seen}"
    for core in range(env.num_cores):
        mine = [index[run.key] for run in env.accepted if run.core == core]
        assert mine == sorted(mine), f"core {core} took tasks out of order: {mine}"
    # Every fresh load is requested in expansion order.
    loads = [(req[3]["start"], req[3]["aggregation"]) for req in env.rr.requests]
    cand_order = [[(c.start, c.aggregation) for c in cands].index(load) for load in loads]
    assert cand_order == sorted(cand_order), f"rate recovery order {loads}"
    plans = [(req[3]["k"] - 24, req[3]["e"]) for req in env.planner.requests]
    plan_order = [order.index((c, sizes.index(a))) for a, e in plans
                  for c in range(len(cands)) if cands[c].aggregation * 108 == e]
    assert plan_order == sorted(plan_order), f"planner order {plans}"

    records = env.records_of(1, 5)
    assert sorted(records) == [0, 1, 2], records
    for c, cand in enumerate(cands):
        check_miss_record(records[c], sizes, cand)
    done = env.done_of(1, 5)
    assert len(done) == 1 and done[0][3] == JOB_OK, env.job_dones
    assert done[0][0] > max(cycle for cycle, _ in env.records), "job done before its records"


def least_loaded_choice(loads, counts, n):
    """Least-loaded core with room, ties to the lower index."""
    best = None
    for core, (load, count) in enumerate(zip(loads, counts)):
        if count < 2 and (best is None or load < loads[best]):
            best = core
    return best


@cocotb.test()
async def least_loaded(dut):
    """Each task goes to the core with the least queued and running N that has room."""
    env = await setup(dut)
    cands = [Cand(0, 8), Cand(8, 1), Cand(12, 2), Cand(9, 1), Cand(16, 4)]
    job = Job(ring=1, seq=1, cands=cands, sizes=[20])
    env.set_valid(0, 0, 32)
    held = {"all": True, "free": set()}
    for core in env.cores:
        core.hold = lambda run: held["all"] and run.key[2] not in held["free"]
    env.add_job(job)
    capacity = 2 * env.num_cores
    await env.run(400, until=lambda: len(env.accepted) >= capacity)
    await env.run(60)

    loads = [0] * env.num_cores
    counts = [0] * env.num_cores
    expected = []
    for cand in cands[:capacity]:
        n_log2, _ = expected_code(20, cand.aggregation)
        core = least_loaded_choice(loads, counts, n_log2)
        expected.append(core)
        loads[core] += 1 << n_log2
        counts[core] += 1
    seen = [run.core for run in env.accepted]
    assert seen == expected, f"cores {seen}, expected {expected}"

    # A running task ends (the first AL1 one when there are two cores); the next task goes
    # where the rule says.
    first_done = 1 if env.num_cores > 1 else 0
    finished = cands[first_done]
    held["free"].add(finished.start)
    count_before = len(env.accepted)
    await env.run(400, until=lambda: len(env.accepted) > count_before)
    done_core = expected[first_done]
    n_log2, _ = expected_code(20, finished.aggregation)
    loads[done_core] -= 1 << n_log2
    counts[done_core] -= 1
    nxt = cands[capacity]
    n_log2, _ = expected_code(20, nxt.aggregation)
    choice = least_loaded_choice(loads, counts, n_log2)
    assert env.accepted[-1].key[2] == nxt.start, "wrong next task"
    assert env.accepted[-1].core == choice, f"next task on core {env.accepted[-1].core}, expected {choice}"

    held["all"] = False
    await env.run(4000, until=all_done(env, [job]))
    finish(env)
    assert len(env.records_of(1, 1)) == len(cands)


@cocotb.test()
async def shared_rate_recovery(dut):
    """Equal channel keys share one rate recovery on the core holding the LLRs."""
    env = await setup(dut)
    cand = Cand(0, 4)
    job_a = Job(ring=1, seq=1, cands=[cand], sizes=[20, 24])
    job_b = Job(ring=0, seq=1, cands=[cand], sizes=[20])
    assert expected_code(20, 4) == expected_code(24, 4)
    env.set_valid(0, 0, 4)
    held = {"on": True}
    for core in env.cores:
        core.hold = lambda run: held["on"]
    env.add_job(job_b)
    await env.run(300, until=lambda: env.accepted)
    env.add_job(job_a)
    await env.run(300, until=lambda: len(env.accepted) >= min(3, 2 * env.num_cores))
    await env.run(40)

    # B, then A size 0 on the same key and plan: both on core 0 with one load.
    first = env.accepted[:2]
    assert [run.core for run in first] == [0, 0], [(r.core, r.key) for r in first]
    assert [run.key[4] for run in first] == [20, 20]
    assert first[0].task["chan_slot"] == first[1].task["chan_slot"]
    assert first[0].task["plan_slot"] == first[1].task["plan_slot"]
    held["on"] = False
    await env.run(3000, until=all_done(env, [job_a, job_b]))
    finish(env)

    # Core 0 is full when A size 1 arrives, so the large build loads it again on core 1.
    expected_loads = 2 if env.num_cores > 1 else 1
    assert len(env.rr.requests) == expected_loads, env.rr.requests
    assert len(env.planner.requests) == 2, env.planner.requests
    assert len(env.records_of(0, 1)) == 1 and len(env.records_of(1, 1)) == 1


@cocotb.test()
async def withdraw_after_detect(dut):
    """Later sizes of a detected candidate are withdrawn or cancelled by their tags."""
    env = await setup(dut)
    cand = Cand(0, 4)
    sizes = [20, 24, 28, 32]
    job = Job(ring=1, seq=9, cands=[cand, Cand(8, 4)], sizes=sizes)
    env.set_valid(0, 0, 12)
    env.outcomes[key(0, 0, cand, 20)] = Outcome(cycles=10)
    env.outcomes[key(0, 0, cand, 24)] = Outcome(detected=True, cycles=10)
    env.outcomes[key(0, 0, cand, 28)] = Outcome(cycles=300)
    env.outcomes[key(0, 0, cand, 32)] = Outcome(cycles=300)
    env.add_job(job)
    await env.run(6000, until=all_done(env, [job]))
    finish(env)

    rec = env.records_of(1, 9)[0]
    assert rec["status"] == CAND_OK and rec["detected"] == 1 and rec["size_index"] == 1, rec
    assert rec["payload"] == payload_of(0, 0, 4, 24) and rec["metric"] == 124, rec
    assert rec["rnti_index"] == 1 and rec["selected_path"] == 2, rec
    for a in (28, 32):
        outcomes = [status for _, run, status, _ in env.results if run.key == key(0, 0, cand, a)]
        assert all(status == TASK_CANCELLED for status in outcomes), (a, outcomes)
    for _, _, tag, hit in env.cancels:
        assert hit is None or hit[2] == cand.start, f"cancel {tag:#x} hit {hit}"
    last = max(cycle for cycle, run, _, _ in env.results if run.key[2] == cand.start)
    rec_cycle = [c for c, r in env.records if r["cand"] == 0][0]
    assert rec_cycle > last, "record written before every task of the candidate resolved"


@cocotb.test()
async def cancel_while_switching(dut):
    """A cancel for a task that just ended on one core leaves the core's next task alone."""
    env = await setup(dut)
    assert env.num_cores > 1, "needs two cores"
    c_cand = Cand(0, 4)
    d_cand = Cand(8, 4)
    sizes = [20, 24, 28]
    job = Job(ring=1, seq=3, cands=[c_cand, d_cand], sizes=sizes)
    env.set_valid(0, 0, 12)
    c2 = key(0, 0, c_cand, 28)
    env.outcomes[key(0, 0, c_cand, 20)] = Outcome(cycles=20)
    env.outcomes[key(0, 0, c_cand, 24)] = Outcome(detected=True, cycles=30)
    env.outcomes[c2] = Outcome(cycles=1)
    env.outcomes[key(0, 0, d_cand, 20)] = Outcome(cycles=200)
    state = {"c1_reported": False}
    # Core 1 keeps C size 2 until the detection of C size 1 is handed over, then ends it at
    # once and switches to D, while it holds back the C size 2 result for a while.
    env.cores[1].hold = lambda run: run.key == c2 and not state["c1_reported"]
    original_sample = env.sample

    def sample():
        original_sample()
        if any(run.key == key(0, 0, c_cand, 24) for _, run, _, _ in env.results):
            state["c1_reported"] = True

    env.sample = sample
    env.cores[1].result_delay = lambda run: 12 if run.key == c2 else 0
    env.add_job(job)
    await env.run(6000, until=all_done(env, [job]))
    finish(env)

    placement = {run.key: run.core for run in env.accepted}
    assert placement.get(c2) == 1 and placement.get(key(0, 0, d_cand, 20)) == 1, placement
    c2_tags = [run.tag for run in env.accepted if run.key == c2]
    ignored = [tag for _, tag in env.cores[1].ignored_cancels]
    assert any(tag in c2_tags for tag in ignored), \
        f"no cancel for C size 2 reached core 1 after it switched (cancels {env.cancels})"
    for _, _, tag, hit in env.cancels:
        assert hit is None or hit[2] == c_cand.start, f"cancel {tag:#x} hit {hit}"
    d_results = [status for _, run, status, _ in env.results if run.key == key(0, 0, d_cand, 20)]
    assert d_results == [TASK_DONE], d_results
    records = env.records_of(1, 3)
    assert records[0]["detected"] == 1 and records[0]["size_index"] == 1, records[0]
    check_miss_record(records[1], sizes, d_cand)


@cocotb.test()
async def urgent_first(dut):
    """Once cores are busy, a newly arrived urgent job takes the next free core slots."""
    env = await setup(dut)
    normal = Job(ring=1, seq=1, cands=[Cand(4 * i, 4) for i in range(6)], sizes=[20])
    urgent = Job(ring=0, seq=1, cands=[Cand(24, 4), Cand(28, 4)], sizes=[20])
    env.set_valid(0, 0, 32)
    held = {"on": True}
    for core in env.cores:
        core.hold = lambda run: held["on"]
    env.add_job(normal)
    await env.run(400, until=lambda: len(env.accepted) >= 2 * env.num_cores)
    await env.run(40)
    env.add_job(urgent)
    await env.run(40)
    arrived = len(env.accepted)
    held["on"] = False
    await env.run(6000, until=all_done(env, [normal, urgent]))
    finish(env)

    later = [run.key[2] for run in env.accepted[arrived:]]
    urgent_starts = [c.start for c in urgent.cands]
    assert later[:2] == urgent_starts, f"tasks after the urgent job arrived: {later}"
    assert env.done_of(0, 1)[0][3] == JOB_OK and env.done_of(1, 1)[0][3] == JOB_OK


@cocotb.test()
async def release_two_jobs(dut):
    """The region is released once each ring's flagged job and every other job of the occasion
    resolve."""
    env = await setup(dut)
    region = 1
    env.ring_mask[region] = 0b11
    job_a = Job(ring=1, seq=1, cands=[Cand(0, 4), Cand(4, 4)], sizes=[20], region=region)
    # Ring 1 closes occasion 0 with a job of no candidate, which resolves long before job A.
    close_a = Job(ring=1, seq=2, cands=[], sizes=[20], region=region, last=True)
    job_b = Job(ring=0, seq=1, cands=[Cand(8, 2)], sizes=[20], region=region, last=True)
    job_c = Job(ring=1, seq=3, cands=[Cand(0, 4)], sizes=[20], region=region, occasion=1,
                last=True)
    close_c = Job(ring=0, seq=2, cands=[], sizes=[20], region=region, occasion=1, last=True)
    for cand in job_a.cands:
        env.outcomes[key(region, 0, cand, 20)] = Outcome(cycles=300)
    env.outcomes[key(region, 0, job_b.cands[0], 20)] = Outcome(cycles=30)
    env.set_valid(region, 0, 12)
    env.add_job(job_a)
    env.add_job(close_a)
    env.add_job(job_b)
    env.add_job(close_c)
    env.add_job(job_c)
    await env.run(3000, until=lambda: env.releases)
    assert env.releases and env.releases[0][1] == region, env.releases
    release_cycle = env.releases[0][0]
    first_tasks = [r for r in env.results if r[1].key[1] == 0]
    assert len(first_tasks) == 3, first_tasks
    assert release_cycle > max(cycle for cycle, _, _, _ in first_tasks), \
        f"release at {release_cycle} before the last task result"
    assert not any(run.key[1] == 1 for run in env.accepted), "occasion 1 ran before the release"
    # New occasion in the stream
    await env.run(20)
    env.set_valid(region, 0, 4)
    await env.run(3000, until=all_done(env, [job_a, job_b, job_c, close_a, close_c]))
    await env.run(50)
    finish(env)
    assert [r for _, r in env.releases] == [region, region], env.releases
    for job in (close_a, close_c):
        assert env.done_of(job.ring, job.seq)[0][3] == JOB_OK and not env.records_of(job.ring, job.seq)
    loads = [req for req in env.rr.requests if req[3]["start"] == 0 and req[3]["aggregation"] == 4]
    assert sorted(req[3]["occasion"] for req in loads) == [0, 1], \
        "occasion 1 reused the occasion-0 channel slot"


@cocotb.test()
async def occasion_hold(dut):
    """Dispatch waits for the job's occasion and for every CCE of the candidate."""
    env = await setup(dut)
    region = 2
    cand = Cand(0, 4)
    job = Job(ring=1, seq=7, cands=[cand], sizes=[20], region=region, occasion=2)
    stale = Job(ring=0, seq=4, cands=[cand], sizes=[20], region=region, occasion=1)
    env.add_job(job)
    await env.run(200)
    assert not env.accepted and not env.rr.requests, "dispatched before the occasion"
    env.occasion[region] = 2
    env.set_valid(region, 0, 3)
    await env.run(200)
    assert not env.accepted and not env.rr.requests, "dispatched with a CCE missing"
    env.add_job(stale)
    env.set_valid(region, 3, 1)
    await env.run(2000, until=all_done(env, [job, stale]))
    finish(env)
    assert len(env.accepted) == 1
    assert env.done_of(1, 7)[0][3] == JOB_OK
    assert env.done_of(0, 4)[0][3] == JOB_STALE and not env.records_of(0, 4)


@cocotb.test()
async def parity_retry(dut):
    """A parity error is retried once on the other core, then reported."""
    env = await setup(dut)
    bad = Cand(0, 4)
    once = Cand(4, 4)
    job = Job(ring=0, seq=2, cands=[bad, once], sizes=[20])
    env.outcomes[key(0, 0, bad, 20)] = Outcome(parity_runs=2)
    env.outcomes[key(0, 0, once, 20)] = Outcome(parity_runs=1, detected=True)
    env.set_valid(0, 0, 8)
    env.add_job(job)
    await env.run(4000, until=all_done(env, [job]))
    finish(env)
    records = env.records_of(0, 2)
    assert records[0]["status"] == CAND_PARITY and records[0]["detected"] == 0, records[0]
    assert records[1]["status"] == CAND_OK and records[1]["detected"] == 1, records[1]
    assert len(env.parity_events) == 3, env.parity_events
    for cand, runs in ((bad, 2), (once, 2)):
        cores = [run.core for run in env.accepted if run.key[2] == cand.start]
        assert len(cores) == runs, (cand, cores)
        if env.num_cores > 1:
            assert cores[0] != cores[1], f"retry on the same core {cores}"


@cocotb.test()
async def ring_flush(dut):
    """A flushed ring withdraws its tasks and ends its jobs as aborted; the other ring runs on."""
    env = await setup(dut)
    normal = Job(ring=1, seq=1, cands=[Cand(4 * i, 4) for i in range(4)], sizes=[20, 24])
    urgent = Job(ring=0, seq=1, cands=[Cand(16, 4)], sizes=[20])
    late = Job(ring=1, seq=2, cands=[Cand(0, 4)], sizes=[20])
    env.set_valid(0, 0, 32)
    held = {"on": True}
    for core in env.cores:
        core.hold = lambda run: held["on"] and run.key[2] < 16
    env.add_job(normal)
    await env.run(300, until=lambda: len(env.accepted) >= 2 * env.num_cores)
    env.add_job(urgent)
    env.flush = 0b10
    env.add_job(late)
    await env.run(3000, until=all_done(env, [normal, late]))
    env.flush = 0
    held["on"] = False
    await env.run(3000, until=all_done(env, [urgent]))
    finish(env)
    assert env.done_of(1, 1)[0][3] == JOB_ABORTED and env.done_of(1, 2)[0][3] == JOB_ABORTED
    assert env.done_of(0, 1)[0][3] == JOB_OK and len(env.records_of(0, 1)) == 1
    normal_results = [s for _, run, s, _ in env.results if run.key[2] < 16]
    assert all(s == TASK_CANCELLED for s in normal_results), normal_results
    assert all(cycle < env.done_of(1, 1)[0][0] for cycle, _, s, _ in env.results
               if s == TASK_CANCELLED)
    assert not any(run.key[2] == 0 and run.cycle > env.done_of(1, 1)[0][0] for run in env.accepted)


@cocotb.test()
async def watchdog(dut):
    """A watchdog expiry cancels the job's tasks and gives TIMEOUT records."""
    env = await setup(dut)
    job = Job(ring=1, seq=6, cands=[Cand(0, 4), Cand(4, 4), Cand(8, 4)], sizes=[20])
    env.set_valid(0, 0, 12)
    for core in env.cores:
        core.hold = lambda run: True
    env.add_job(job)
    await env.run(300, until=lambda: len(env.accepted) >= 2)
    slot = (value(env.dut.job_active_o) & 0b1100).bit_length() - 1
    env.watchdog = 1 << slot
    await env.run(1)
    env.watchdog = 0
    await env.run(2000, until=all_done(env, [job]))
    finish(env)
    assert env.done_of(1, 6)[0][3] == JOB_WATCHDOG
    records = env.records_of(1, 6)
    assert sorted(records) == [0, 1, 2], records
    assert all(rec["status"] == CAND_TIMEOUT for rec in records.values()), records


@cocotb.test()
async def llr_error(dut):
    """An uncorrectable gather ends the candidate with LLR_ERROR and the job goes on."""
    env = await setup(dut)
    bad = Cand(0, 4)
    good = Cand(4, 4)
    job = Job(ring=1, seq=8, cands=[bad, good], sizes=[20, 24])
    env.llr_errors = {(0, bad.start, bad.aggregation)}
    env.outcomes[key(0, 0, good, 24)] = Outcome(detected=True)
    env.set_valid(0, 0, 8)
    env.add_job(job)
    await env.run(3000, until=all_done(env, [job]))
    finish(env)
    records = env.records_of(1, 8)
    assert records[0]["status"] == CAND_LLR_ERROR and records[0]["detected"] == 0, records[0]
    assert records[1]["status"] == CAND_OK and records[1]["detected"] == 1, records[1]
    assert records[1]["size_index"] == 1, records[1]
    assert not any(run.key[2] == bad.start for run in env.accepted), "task ran on bad LLRs"
    assert env.done_of(1, 8)[0][3] == JOB_OK


@cocotb.test()
async def forced_release_withdraws(dut):
    """Candidates of a job whose occasion passes without its CCEs are withdrawn."""
    env = await setup(dut)
    job = Job(ring=1, seq=2, cands=[Cand(0, 4), Cand(4, 4), Cand(8, 8)], sizes=[20],
              region=3)
    env.add_job(job)
    await env.run(150)
    assert not env.accepted
    env.occasion[3] = 1  # a forced release advanced the counter
    await env.run(2000, until=all_done(env, [job]))
    finish(env)
    records = env.records_of(1, 2)
    assert sorted(records) == [0, 1, 2], records
    assert all(rec["status"] == CAND_WITHDRAWN for rec in records.values()), records
    assert env.done_of(1, 2)[0][3] == JOB_OK


@cocotb.test()
async def force_at_dispatch(dut):
    """A FORCE swept across the issue of a job's last candidate, two sizes, from before its
    first task is chosen to after its record is complete. Every edge leaves the candidate either
    WITHDRAWN or the record of a full decode (a miss at the last size), never a record of a
    decode that did not run or of the first size alone."""
    region = 1
    cand = Cand(0, 4)
    sizes = [20, 24]
    cycles = 40
    reference = None
    seen = {}
    for force in [None] + list(range(0, 120)):
        env = await setup(dut, clock=force is None)
        job = Job(ring=0, seq=3, cands=[cand], sizes=sizes, region=region)
        for a in sizes:
            env.outcomes[key(region, 0, cand, a)] = Outcome(cycles=cycles)
        env.set_valid(region, 0, 4)
        if force is not None:
            env.forces[force] = {region}
        env.add_job(job)
        await env.run(1500, until=all_done(env, [job]))
        await env.run(20)
        finish(env)
        label = f"FORCE at the end of cycle {force}"
        assert len(env.done_of(0, 3)) == 1 and env.done_of(0, 3)[0][3] == JOB_OK, \
            (label, env.job_dones)
        rec = env.records_of(0, 3).get(0)
        assert rec is not None and len(env.records) == 1, (label, env.records)
        if force is None:
            reference = max(run.cycle for run in env.accepted)
            assert len(env.accepted) == 2, env.accepted
            check_miss_record(rec, sizes, cand, region)
            continue
        if rec["status"] == CAND_WITHDRAWN:
            assert rec["detected"] == 0 and rec["payload"] == 0 and rec["metric"] == 0, (label, rec)
            assert rec["cycles"] == 0 and rec["et_index"] == 0, (label, rec)
            seen.setdefault("withdrawn", []).append(force)
        else:
            check_miss_record(rec, sizes, cand, region)
            assert rec["cycles"] == cycles, (label, rec)
            seen.setdefault("decoded", []).append(force)
    assert reference is not None and reference + cycles < 110, \
        f"last task accepted in cycle {reference}"
    assert seen.get("withdrawn") and seen.get("decoded"), seen


@cocotb.test()
async def limit_fields(dut):
    """Four jobs at once with their own word 3: each task carries its job's fields and the S of
    its channel slot, and tasks that share a recovery share S."""
    env = await setup(dut)
    small = env.cce_count[2] < 16
    specs = [
        (1, 0, dict(limit_enable=True, base_factor=13, slope_factor=61, gate_factor=0),
         [Cand(0, 1), Cand(2, 2), Cand(4, 4), Cand(8, 8), Cand(16, 16)]),
        (0, 1, dict(limit_enable=False, base_factor=255, slope_factor=1, gate_factor=255),
         [Cand(0, 1), Cand(2, 2), Cand(4, 4), Cand(8, 8)]),
        (1, 2, dict(limit_enable=True, base_factor=0, slope_factor=255, gate_factor=17),
         [Cand(0, 1), Cand(2, 2), Cand(4, 4)] + ([] if small else [Cand(8, 8)])),
        (0, 3, dict(limit_enable=True, base_factor=200, slope_factor=0, gate_factor=128),
         [Cand(0, 1), Cand(2, 2), Cand(4, 4)]),
    ]
    jobs = []
    for seq, (ring, region, fields, cands) in enumerate(specs):
        job = Job(ring=ring, seq=seq // 2, cands=cands, sizes=[20, 24, 40], region=region,
                  **fields)
        env.set_valid(region, 0, env.cce_count[region])
        env.add_job(job)
        jobs.append(job)
    await env.run(20000, until=all_done(env, jobs))
    finish(env)

    # every task was checked on acceptance against its slot; here against its job and level
    taken = {}
    for run in env.accepted:
        region, _, _, aggregation, _ = run.key
        want = jobs[region].profile()
        seen = {name: run.task[name] for name in want}
        assert seen == want, (run.key, seen, want)
        assert run.task["scale"] == run.chan["scale"], (run.key, run.task["scale"], run.chan)
        assert run.task["scale"] <= 63 << run.task["n_log2"], (run.key, run.task["scale"])
        taken.setdefault((region, aggregation), set()).add(run.task["scale"])
    wanted = {(job.region, cand.aggregation) for job in jobs for cand in job.cands}
    assert set(taken) == wanted, f"levels run {sorted(taken)}, posted {sorted(wanted)}"

    # A = 20 and 24 give one code at every level, so they share a recovery unless the slot
    # was loaded again, and each load draws its own S.
    shared = [run for run in env.accepted if run.key[4] in (20, 24)]
    loads = {}
    for run in shared:
        loads.setdefault(id(run.chan), set()).add(run.task["scale"])
    assert all(len(scales) == 1 for scales in loads.values()), loads
    for seq, job in enumerate(jobs):
        done = env.done_of(job.ring, job.seq)
        assert len(done) == 1 and done[0][3] == JOB_OK, (seq, env.job_dones)


@cocotb.test()
async def random_traffic(dut):
    """Both rings, several occasions, random outcomes and backpressure, fixed seed."""
    rng = random.Random(20260101)
    env = await setup(dut)
    env.rec_ready = lambda cycle: rng.random() < 0.7
    env.done_ready = lambda cycle: rng.random() < 0.6
    expected = {}
    jobs = []
    # Termination fields come from a generator of their own, so the traffic stays as it was.
    draw = random.Random(20261220)
    profiles = [dict(limit_enable=bool(draw.getrandbits(1)), base_factor=draw.getrandbits(8),
                     slope_factor=draw.getrandbits(8), gate_factor=draw.getrandbits(8))
                for _ in range(10)]
    for ring, region in ((0, 1), (1, 0)):
        env.ring_mask[region] = 1 << ring
        count = env.cce_count[region]
        for seq in range(5):
            cands = []
            for _ in range(rng.randint(1, 6)):
                aggregation = rng.choice([1, 2, 4, 8])
                start = aggregation * rng.randrange(count // aggregation)
                cands.append(Cand(start, aggregation))
            sizes = [rng.randint(12, 60) for _ in range(rng.randint(1, 4))]
            job = Job(ring=ring, seq=seq, cands=cands, sizes=sizes, region=region,
                      occasion=seq, last=True, **profiles.pop())
            for cand in cands:
                for a in sizes:
                    k = key(region, seq, cand, a)
                    if k not in env.outcomes:
                        env.outcomes[k] = Outcome(detected=rng.random() < 0.3,
                                                  cycles=rng.randint(20, 200),
                                                  parity_runs=int(rng.random() < 0.1))
            for c, cand in enumerate(cands):
                hits = [i for i, a in enumerate(sizes)
                        if env.outcomes[key(region, seq, cand, a)].detected]
                expected[(ring, seq, c)] = (hits[0] if hits else len(sizes) - 1, bool(hits),
                                            cand, sizes)
            jobs.append(job)
            env.add_job(job)
    # The stream delivers each region's next occasion a little after every release.
    original_advance = env.advance
    refill = []

    def advance():
        for region in env.pending_release:
            refill.append((env.cycle + 20, region))
        original_advance()
        for item in list(refill):
            if env.cycle >= item[0]:
                env.set_valid(item[1], 0, env.cce_count[item[1]])
                refill.remove(item)

    env.advance = advance
    env.set_valid(0, 0, env.cce_count[0])
    env.set_valid(1, 0, env.cce_count[1])
    await env.run(int(os.environ.get("GSK_RANDOM_CYCLES", "60000")), until=all_done(env, jobs))
    finish(env)
    state = (f"accepted {[(j.ring, j.seq) for _, j in env.job_accepts]}, done {env.job_dones}, "
             f"releases {env.releases}, tasks {len(env.accepted)}, records {len(env.records)}, "
             f"occasion {env.occasion}")

    for ring in range(2):
        dones = [d for d in env.job_dones if d[1] == ring]
        assert [d[2] for d in dones] == list(range(5)), f"ring {ring} job order: {state}"
        assert all(d[3] == JOB_OK for d in dones), dones
    assert len(env.records) == len(expected), "one record per candidate"
    for (ring, seq, c), (size, detected, cand, sizes) in expected.items():
        rec = env.records_of(ring, seq)[c]
        assert rec["status"] == CAND_OK, rec
        assert rec["detected"] == int(detected) and rec["size_index"] == size, \
            (ring, seq, c, rec, size, detected)
        if detected:
            region = 1 if ring == 0 else 0
            assert rec["payload"] == payload_of(region, cand.start, cand.aggregation, sizes[size])
        record_cycle = [cy for cy, r in env.records if (r["ring"], r["seq"], r["cand"]) == (ring, seq, c)][0]
        assert record_cycle < env.done_of(ring, seq)[0][0], "job done before its record"
    assert len(env.releases) == 10, env.releases


@cocotb.test()
async def release_with_records_held(dut):
    """The release follows the last task result even while the candidate records wait."""
    env = await setup(dut)
    region = 1
    cands = [Cand(0, 4), Cand(4, 4), Cand(8, 4)]
    job = Job(ring=0, seq=3, cands=cands, sizes=[20], region=region, last=True)
    env.ring_mask[region] = 0b01
    held = {"on": True}
    env.rec_ready = lambda cycle: not held["on"]
    env.set_valid(region, 0, 12)
    env.add_job(job)
    await env.run(3000, until=lambda: len(env.results) == len(cands))
    assert len(env.results) == len(cands), env.results
    last_result = max(cycle for cycle, _, _, _ in env.results)
    await env.run(100, until=lambda: env.releases)
    assert not env.records, "a record was taken while the port was held"
    assert [r for _, r in env.releases] == [region], \
        f"no release within 100 cycles of the last result at {last_result}: {env.releases}"
    assert not env.done_of(0, 3), "job done before its records"

    # Records drain once the port opens.
    held["on"] = False
    await env.run(2000, until=all_done(env, [job]))
    finish(env)
    assert sorted(env.records_of(0, 3)) == [0, 1, 2], env.records
    assert env.done_of(0, 3)[0][3] == JOB_OK
    assert [r for _, r in env.releases] == [region], env.releases


@cocotb.test()
async def cce_checks_rotate(dut):
    """A job whose CCEs turn valid is dispatched while two other jobs keep failing their checks."""
    # Two jobs on the normal ring and one urgent job fill three job slots. Each round frees
    # the CCEs of a different one, so every slot position gets its turn at being the one
    # that must not starve.
    for free in range(3):
        env = await setup(dut, clock=free == 0)
        jobs = [Job(ring=1, seq=1, cands=[Cand(0, 4)], sizes=[20], region=0, last=True),
                Job(ring=1, seq=2, cands=[Cand(0, 4)], sizes=[20], region=1, last=True),
                Job(ring=0, seq=1, cands=[Cand(0, 4)], sizes=[20], region=2, last=True)]
        for job in jobs:
            env.ring_mask[job.region] = 1 << job.ring
            env.add_job(job)
        await env.run(100)
        assert len(env.job_accepts) == 3, f"round {free}: jobs accepted {env.job_accepts}"
        assert not env.rr.requests, f"round {free}: dispatched without valid CCEs"

        env.set_valid(jobs[free].region, 0, 4)
        start = env.cycle
        await env.run(100, until=lambda: env.rr.requests)
        assert env.rr.requests, \
            f"round {free}: region {jobs[free].region} not loaded within 100 cycles of its CCEs"
        assert env.rr.requests[0][3]["region"] == jobs[free].region, env.rr.requests
        dut._log.info("round %d: load requested %d cycles after the CCEs turned valid", free,
                      env.rr.requests[0][0] - start)

        for job in jobs:
            env.set_valid(job.region, 0, 4)
        await env.run(3000, until=all_done(env, jobs))
        finish(env)
        for job in jobs:
            done = env.done_of(job.ring, job.seq)
            assert len(done) == 1 and done[0][3] == JOB_OK, (free, env.job_dones)
            assert sorted(env.records_of(job.ring, job.seq)) == [0], (free, env.records)


def release_cycles(env, region):
    return [cycle for cycle, r in env.releases if r == region]


@cocotb.test()
async def closing_per_ring(dut):
    """With both rings in the mask, each ring's closing job is needed, and a closing job with no
    candidate waits for its own occasion."""
    env = await setup(dut)
    region = 2
    env.ring_mask[region] = 0b11
    job_a = Job(ring=0, seq=1, cands=[Cand(0, 4)], sizes=[20], region=region, last=True)
    close_d = Job(ring=0, seq=2, cands=[], sizes=[20], region=region, occasion=1, last=True)
    job_b = Job(ring=1, seq=1, cands=[Cand(4, 4)], sizes=[20, 24], region=region)
    close_c = Job(ring=1, seq=2, cands=[], sizes=[20], region=region, last=True)
    close_e = Job(ring=1, seq=3, cands=[], sizes=[20], region=region, occasion=1, last=True)
    env.set_valid(region, 0, 8)
    env.add_job(job_a)
    env.add_job(close_d)
    env.add_job(job_b)
    await env.run(3000, until=all_done(env, [job_a, job_b]))
    assert env.done_of(0, 1) and env.done_of(1, 1), env.job_dones
    await env.run(300)
    assert not env.releases, f"released before ring 1 closed its part: {env.releases}"
    assert not env.done_of(0, 2), "empty closing job of occasion 1 resolved in occasion 0"

    env.add_job(close_c)
    env.add_job(close_e)
    await env.run(300, until=lambda: len(env.releases) >= 2)
    await env.run(50)
    finish(env)
    accepted = {(job.ring, job.seq): cycle for cycle, job in env.job_accepts}
    first, second = release_cycles(env, region)
    assert first > accepted[(1, 2)], f"release at {first} before ring 1's closing job came"
    assert env.done_of(0, 2)[0][0] > first, "occasion 1 closing job done before occasion 1"
    assert second > env.done_of(0, 2)[0][0] - 2 and second > first, env.releases
    assert env.occasion[region] == 2, env.occasion
    for job in (close_c, close_d, close_e):
        done = env.done_of(job.ring, job.seq)
        assert len(done) == 1 and done[0][3] == JOB_OK, env.job_dones
        assert not env.records_of(job.ring, job.seq), env.records
    assert [len(env.records_of(0, 1)), len(env.records_of(1, 1))] == [1, 1], env.records


@cocotb.test()
async def abort_closes_ring(dut):
    """An abort closes its ring's part of the occasion current at its start and of no later
    one, even when the region is released while the abort goes on."""
    env = await setup(dut)
    region = 3
    env.ring_mask[region] = 0b11
    job_f = Job(ring=1, seq=1, cands=[Cand(0, 4)], sizes=[20], region=region)
    close_g = Job(ring=1, seq=2, cands=[], sizes=[20], region=region, last=True)
    # Ring 0's job of occasion 0 waits for CCEs that never come, and its closing job is never
    # posted.
    waiting = Job(ring=0, seq=1, cands=[Cand(4, 4)], sizes=[20], region=region)
    env.set_valid(region, 0, 4)
    env.add_job(job_f)
    env.add_job(close_g)
    env.add_job(waiting)
    await env.run(3000, until=all_done(env, [job_f, close_g]))
    await env.run(300)
    assert not env.releases and not env.done_of(0, 1), (env.releases, env.job_dones)

    # The recovery controller flushes the ring one cycle after the abort level rises.
    env.ring_abort = 0b01
    await env.run(1)
    env.flush = 0b01
    await env.run(300, until=lambda: env.releases)
    assert release_cycles(env, region), "abort did not close ring 0's part"
    assert env.done_of(0, 1)[0][3] == JOB_ABORTED, env.job_dones
    assert release_cycles(env, region)[0] > env.done_of(0, 1)[0][0] - 2, \
        "released while the aborted job of the occasion still counted"
    await env.run(20)
    env.ring_abort = 0
    env.flush = 0
    await env.run(20)

    # Occasion 1 began during the abort, but ring 0 must still close it itself.
    close_h = Job(ring=1, seq=3, cands=[], sizes=[20], region=region, occasion=1, last=True)
    env.add_job(close_h)
    await env.run(400)
    finish(env)
    assert len(release_cycles(env, region)) == 1, env.releases
    assert env.occasion[region] == 1, env.occasion
    for job in (close_g, close_h):
        assert env.done_of(job.ring, job.seq)[0][3] == JOB_OK, env.job_dones


@cocotb.test()
async def empty_closing_job(dut):
    """A closing job with no candidate completes in ring order with no record, a stale one closes
    nothing, and a region with an empty mask is never released."""
    env = await setup(dut)
    job_k = Job(ring=0, seq=1, cands=[Cand(0, 4), Cand(4, 4)], sizes=[20], region=0)
    close_l = Job(ring=0, seq=2, cands=[], sizes=[20], region=0, last=True)
    unmasked = Job(ring=1, seq=1, cands=[], sizes=[20], region=1, last=True)
    env.ring_mask[0] = 0b01
    for cand in job_k.cands:
        env.outcomes[key(0, 0, cand, 20)] = Outcome(cycles=150)
    env.set_valid(0, 0, 8)
    env.add_job(job_k)
    env.add_job(close_l)
    env.add_job(unmasked)
    await env.run(3000, until=lambda: env.releases)
    last_result = max(cycle for cycle, _, _, _ in env.results)
    assert release_cycles(env, 0) and release_cycles(env, 0)[0] > last_result, \
        f"release {env.releases} before the last task result at {last_result}"
    await env.run(50)
    assert env.done_of(0, 1)[0][0] < env.done_of(0, 2)[0][0], "closing job done out of order"
    assert env.done_of(0, 2)[0][3] == JOB_OK and not env.records_of(0, 2), env.records
    assert env.done_of(1, 1)[0][3] == JOB_OK, env.job_dones

    stale = Job(ring=0, seq=3, cands=[], sizes=[20], region=0, occasion=0, last=True)
    env.add_job(stale)
    await env.run(400)
    finish(env)
    assert env.done_of(0, 3)[0][3] == JOB_STALE, env.job_dones
    assert [r for _, r in env.releases] == [0], env.releases
    assert env.occasion == [1, 0, 0, 0], env.occasion


@cocotb.test()
async def force_meets_release(dut):
    """A FORCE that steps the counter just before or with a release gives one step in all."""
    region = 1
    reference = None
    for offset in (None, -3, -2, -1, 0):
        env = await setup(dut, clock=offset is None)
        env.ring_mask[region] = 0b01
        job = Job(ring=0, seq=1, cands=[Cand(0, 4)], sizes=[20], region=region, last=True)
        env.outcomes[key(region, 0, job.cands[0], 20)] = Outcome(cycles=40)
        env.set_valid(region, 0, 4)
        if offset is not None:
            env.forces[reference + offset] = {region}
        env.add_job(job)
        await env.run(1000, until=all_done(env, [job]))
        await env.run(100)
        finish(env)
        assert len(env.done_of(0, 1)) == 1, (offset, env.job_dones)
        if offset is None:
            assert len(env.releases) == 1, env.releases
            reference = env.releases[0][0]
        assert env.occasion[region] == 1, f"FORCE {offset} cycles from the release: {env.occasion}"
        assert len(env.releases) == (1 if offset is None or offset == 0 else 0), \
            (offset, env.releases)


@cocotb.test()
async def overlap_never_dispatched(dut):
    """No task of a region flagged as overlapping is dispatched, and FORCE withdraws it."""
    env = await setup(dut)
    region = 2
    env.ring_mask[region] = 0b10
    env.overlap = 1 << region
    job = Job(ring=1, seq=4, cands=[Cand(0, 4), Cand(4, 2)], sizes=[20], region=region,
              last=True)
    other = Job(ring=0, seq=1, cands=[Cand(0, 4)], sizes=[20], region=0)
    env.set_valid(region, 0, 8)
    env.set_valid(0, 0, 4)
    env.add_job(job)
    env.add_job(other)
    await env.run(2000, until=all_done(env, [other]))
    await env.run(300)
    assert not any(run.key[0] == region for run in env.accepted), "overlapping region dispatched"
    assert not env.rr.requests[1:] and not env.done_of(1, 4), (env.rr.requests, env.job_dones)
    env.forces[env.cycle] = {region}
    await env.run(1000, until=all_done(env, [job]))
    finish(env)
    records = env.records_of(1, 4)
    assert sorted(records) == [0, 1], records
    assert all(rec["status"] == CAND_WITHDRAWN for rec in records.values()), records
    assert env.done_of(1, 4)[0][3] == JOB_OK and not env.releases, env.releases


@cocotb.test()
async def release_held_while_isolated(dut):
    """No release is decided while the engine ports are isolated."""
    env = await setup(dut)
    region = 0
    env.ring_mask[region] = 0b10
    env.isolate = 1
    job = Job(ring=1, seq=1, cands=[], sizes=[20], region=region, last=True)
    env.add_job(job)
    await env.run(300, until=all_done(env, [job]))
    await env.run(100)
    assert env.done_of(1, 1) and not env.releases, (env.job_dones, env.releases)
    env.isolate = 0
    await env.run(100, until=lambda: env.releases)
    finish(env)
    assert [r for _, r in env.releases] == [region], env.releases


@cocotb.test()
async def occasion_wrap(dut):
    """Across the counter's wrap from 255 to 0, a job of the next occasion waits for the step,
    an unfinished job of the old occasion is withdrawn by it, and occasion 0 is released."""
    env = await setup(dut)
    region = 1
    env.ring_mask[region] = 0b11
    env.occasion[region] = 255
    await env.run(5)
    job_a = Job(ring=0, seq=1, cands=[Cand(0, 4)], sizes=[20], region=region, occasion=255,
                last=True)
    # CCEs 8 to 15 never arrive in occasion 255.
    waiting = Job(ring=1, seq=1, cands=[Cand(8, 4), Cand(12, 4)], sizes=[20], region=region,
                  occasion=255, last=True)
    job_b = Job(ring=0, seq=2, cands=[Cand(4, 4)], sizes=[20], region=region, occasion=0,
                last=True)
    close_c = Job(ring=1, seq=2, cands=[], sizes=[20], region=region, occasion=0, last=True)
    # Job B's CCEs are valid, but only in occasion 255.
    env.set_valid(region, 0, 8)
    for job in (job_a, waiting, job_b, close_c):
        env.add_job(job)
    await env.run(2000, until=all_done(env, [job_a]))
    await env.run(200)
    assert not env.releases and not env.done_of(1, 1), (env.releases, env.job_dones)
    assert [run.key[1] for run in env.accepted] == [255], "occasion 0 ran in occasion 255"

    force_cycle = env.cycle
    env.forces[force_cycle] = {region}
    await env.run(300, until=all_done(env, [waiting]))
    records = env.records_of(1, 1)
    assert sorted(records) == [0, 1], records
    assert all(rec["status"] == CAND_WITHDRAWN for rec in records.values()), records
    assert env.done_of(1, 1)[0][3] == JOB_OK, env.job_dones
    await env.run(100)
    assert len(env.accepted) == 1, "a task ran before occasion 0's CCEs came"

    env.set_valid(region, 4, 4)
    await env.run(2000, until=all_done(env, [job_b, close_c]))
    await env.run(100)
    finish(env)
    late = [run for run in env.accepted if run.key[1] == 0]
    assert len(late) == 1 and late[0].cycle > force_cycle, env.accepted
    assert late[0].key[2] == 4, late[0].key
    assert [r for _, r in env.releases] == [region], env.releases
    assert env.occasion[region] == 1, env.occasion
    for job in (job_a, job_b, close_c):
        assert env.done_of(job.ring, job.seq)[0][3] == JOB_OK, env.job_dones
    assert len(env.records_of(0, 1)) == 1 and len(env.records_of(0, 2)) == 1, env.records
