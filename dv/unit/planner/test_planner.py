import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import plan_oracle
from plan_oracle import coding

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "tb"))
from gsk_tb import runner  # noqa: E402

MODE_CODE = {coding.REPEAT: 0, coding.PUNCTURE: 1, coding.SHORTEN: 2}
SEL_HEADER, SEL_NODE, SEL_INFO = 0, 1, 2
MAX_NODES = 512
TARGET = (512, 64, 40, 432, coding.PUNCTURE)


def generic_cases(n_max_log2, count, seed):
    """Random (N, K, A, E, mode) over every code length and rate-matching mode."""
    rng = random.Random(seed)
    cases = []
    for n_log2 in range(5, n_max_log2 + 1):
        n = 1 << n_log2
        for _ in range(count):
            k = rng.randint(25, min(164, n))
            choices = []
            if 1727 >= n:
                choices.append(rng.randint(n, 1727))
            low_puncture = max(k, -(-16 * k // 7))
            if low_puncture <= n - 1:
                choices.append(rng.randint(low_puncture, n - 1))
            high_shorten = min(n - 1, (16 * k - 1) // 7)
            if k <= high_shorten:
                choices.append(rng.randint(k, high_shorten))
            for e in choices:
                cases.append((n, k, k - 24, e, coding.rm_mode(k, e, n)))
    return cases


def all_cases(n_max_log2):
    dci = sorted(set(plan_oracle.dci_jobs(tuple(range(9, n_max_log2 + 1)))))
    corner = [TARGET, (32, 25, 1, 108, coding.REPEAT), (32, 32, 8, 32, coding.REPEAT),
              (32, 25, 1, 26, coding.SHORTEN), (32, 32, 8, 1727, coding.REPEAT)]
    if n_max_log2 >= 10:
        corner += [(1024, 164, 140, 1728, coding.REPEAT), (1024, 164, 140, 300, coding.SHORTEN),
                   (1024, 100, 76, 800, coding.PUNCTURE), (1024, 25, 1, 64, coding.PUNCTURE)]
    cases = corner + generic_cases(n_max_log2, 12, 7) + dci
    assert all(mode == coding.rm_mode(k, e, n) for n, k, _, e, mode in cases)
    return cases


async def run_case(dut, case, core, slot):
    n, k, a, e, mode = case
    dut.req_core_i.value = core
    dut.req_slot_i.value = slot
    dut.req_n_log2_i.value = n.bit_length() - 1
    dut.req_k_i.value = k
    dut.req_a_i.value = a
    dut.req_e_i.value = e
    dut.req_mode_i.value = MODE_CODE[mode]
    dut.req_valid_i.value = 1
    while True:
        await RisingEdge(dut.clk_i)
        if int(dut.req_ready_o.value):
            break
    dut.req_valid_i.value = 0
    cycles = 0
    writes = []
    error = 0
    while True:
        await ReadOnly()
        valid = int(dut.wr_valid_o.value)
        if valid:
            sel = int(dut.wr_sel_o.value)
            item = dict(valid=valid, slot=int(dut.wr_slot_o.value), sel=sel,
                        addr=int(dut.wr_addr_o.value))
            if sel == SEL_HEADER:
                item.update(n_log2=int(dut.hdr_n_log2_o.value), k=int(dut.hdr_k_o.value),
                            a=int(dut.hdr_a_o.value), num_nodes=int(dut.hdr_num_nodes_o.value),
                            crc_init=int(dut.hdr_crc_init_o.value))
            elif sel == SEL_NODE:
                item.update(kind=int(dut.node_kind_o.value), rep_crc=int(dut.node_rep_crc_o.value),
                            size_log2=int(dut.node_size_log2_o.value),
                            leaf=int(dut.node_leaf_o.value), info=int(dut.node_info_o.value),
                            last=int(dut.node_last_o.value))
            else:
                item.update(entry=(int(dut.info_is_crc_o.value), int(dut.info_index_o.value),
                                   int(dut.info_row_o.value)))
            writes.append(item)
        if int(dut.done_valid_o.value):
            error = int(dut.error_o.value)
            break
        await RisingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 2000, f"no completion for {case}"
    await RisingEdge(dut.clk_i)
    return writes, cycles + 1, error


def compare(case, core, slot, writes, error):
    header, nodes, infos = plan_oracle.build_plan(*case)
    problems = []
    if error:
        problems.append("error_o asserted")
    seen_nodes, seen_infos, seen_headers = {}, {}, []
    for item in writes:
        if item["valid"] != core or item["slot"] != slot:
            problems.append(f"write to core {item['valid']:#x} slot {item['slot']}")
        if item["sel"] == SEL_HEADER:
            seen_headers.append(item)
        elif item["sel"] == SEL_NODE:
            if item["addr"] in seen_nodes:
                problems.append(f"node {item['addr']} written twice")
            seen_nodes[item["addr"]] = item
        else:
            if item["addr"] in seen_infos:
                problems.append(f"info {item['addr']} written twice")
            seen_infos[item["addr"]] = item["entry"]
    if len(seen_headers) != 1:
        problems.append(f"{len(seen_headers)} header writes")
    elif writes[-1]["sel"] != SEL_HEADER:
        problems.append("header is not the last write")
    else:
        got = {key: seen_headers[0][key] for key in header}
        if got != header:
            problems.append(f"header expected {header}, seen {got}")
    if sorted(seen_infos) != list(range(len(infos))):
        problems.append(f"info addresses {sorted(seen_infos)[:8]}... for K={len(infos)}")
    for index, expected in enumerate(infos):
        if seen_infos.get(index) != expected:
            problems.append(f"info {index} expected {expected}, seen {seen_infos.get(index)}")
            break
    if sorted(seen_nodes) != list(range(len(nodes))):
        problems.append(f"{len(seen_nodes)} nodes written, expected {len(nodes)}")
    for index, expected in enumerate(nodes):
        got = seen_nodes.get(index)
        got = {key: got[key] for key in expected} if got else None
        if got != expected:
            problems.append(f"node {index} expected {expected}, seen {got}")
            break
    return problems


async def reset(dut, cycles=3):
    dut.req_valid_i.value = 0
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def watch_idle(dut, cycles):
    """Cycles with a slot write or a done pulse while no request was made."""
    seen = []
    for cycle in range(cycles):
        await ReadOnly()
        if int(dut.wr_valid_o.value) or int(dut.done_valid_o.value):
            seen.append(cycle)
        await RisingEdge(dut.clk_i)
    return seen


PARTS = 4


async def plans_match_model(dut, part):
    """Every PARTS-th case from index part, on the core and slot the whole list gives it."""
    n_max_log2 = int(os.environ["GSK_N_MAX_LOG2"])
    num_cores = int(os.environ["GSK_NUM_CORES"])
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)

    cases = list(enumerate(all_cases(n_max_log2)))[part::PARTS]
    failures = []
    cycles_by_case = {}
    for number, case in cases:
        core = 1 << (number % num_cores)
        slot = (number // num_cores) % 2
        writes, cycles, error = await run_case(dut, case, core, slot)
        cycles_by_case[case] = cycles
        problems = compare(case, core, slot, writes, error)
        if problems:
            failures.append((case, problems))
    for case, problems in failures[:10]:
        dut._log.error("%s: %s", case, "; ".join(problems[:3]))
    worst = max(cycles_by_case.items(), key=lambda item: item[1])
    if TARGET in cycles_by_case:
        dut._log.info("target N=512 K=64 E=432 planned in %d cycles", cycles_by_case[TARGET])
    dut._log.info("%d cases, %d failing; slowest %s in %d cycles", len(cases), len(failures),
                  worst[0], worst[1])
    assert not failures, f"{len(failures)} of {len(cases)} plans differ from the model"


@cocotb.test()
async def planner_matches_model_0(dut):
    await plans_match_model(dut, 0)


@cocotb.test()
async def planner_matches_model_1(dut):
    await plans_match_model(dut, 1)


@cocotb.test()
async def planner_matches_model_2(dut):
    await plans_match_model(dut, 2)


@cocotb.test()
async def planner_matches_model_3(dut):
    await plans_match_model(dut, 3)


@cocotb.test()
async def planner_reset_mid_plan(dut):
    """Reset at points through a plan: nothing is written afterwards, and the next plan is whole."""
    num_cores = int(os.environ["GSK_NUM_CORES"])
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)
    idle = await watch_idle(dut, 50)
    assert not idle, f"write or done pulse in idle cycles {idle[:5]} after the first reset"

    core = 1 << (num_cores - 1)
    writes, full_cycles, error = await run_case(dut, TARGET, core, 1)
    problems = compare(TARGET, core, 1, writes, error)
    assert not problems, f"plan before the resets: {problems[:3]}"

    failures = []
    cuts = sorted({0, 1, 2, 3, 4, 6, 10, full_cycles // 4, full_cycles // 2,
                   3 * full_cycles // 4, full_cycles - 3, full_cycles - 2, full_cycles - 1})
    for number, cut in enumerate(cuts):
        n, k, a, e, mode = TARGET
        dut.req_core_i.value = core
        dut.req_slot_i.value = number % 2
        dut.req_n_log2_i.value = n.bit_length() - 1
        dut.req_k_i.value = k
        dut.req_a_i.value = a
        dut.req_e_i.value = e
        dut.req_mode_i.value = MODE_CODE[mode]
        dut.req_valid_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.req_valid_i.value = 0
        for _ in range(cut):
            await ReadOnly()
            assert not int(dut.done_valid_o.value), f"plan done before the cut at {cut}"
            await RisingEdge(dut.clk_i)
        await reset(dut, cycles=1 + number % 3)
        idle = await watch_idle(dut, full_cycles + 20)
        if idle:
            failures.append(f"cut at {cut}: write or done in cycles {idle[:5]} after the reset")
        # The next plan starts in the first cycle the planner is ready
        case = (64, 30, 6, 216, coding.rm_mode(30, 216, 64)) if number % 2 else TARGET
        writes, _, error = await run_case(dut, case, core, number % 2)
        problems = compare(case, core, number % 2, writes, error)
        if problems:
            failures.append(f"cut at {cut}: next plan {case}: {problems[:3]}")
    for failure in failures:
        dut._log.error(failure)
    dut._log.info("%d reset points across a %d-cycle plan, %d failing", len(cuts), full_cycles,
                  len(failures))
    assert not failures, f"{len(failures)} of {len(cuts)} reset points failed"


def test_node_list_bound():
    """Longest node list of a legal decode job, and of a wider sweep, stays within MaxNodes."""
    longest = 0
    for case in set(plan_oracle.dci_jobs()) | set(generic_cases(10, 40, 11)):
        longest = max(longest, len(plan_oracle.model_plan(*case).nodes))
    print(f"longest node list {longest}")
    assert longest <= MAX_NODES


TESTS = [f"planner_matches_model_{part}" for part in range(PARTS)] + ["planner_reset_mid_plan"]


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("build", ["large", "small"])
def test_planner(build, testcase):
    # Every flop starts random, so nothing passes on a zero initial state
    sources = runner.read_file_list(ROOT / "rtl" / "front" / "front.f")
    runner.run("planner", build, "tb_gsk_planner", sources + [HERE / "tb_gsk_planner.sv"],
               __file__, testcase, seed=3,
               extra_env={"GSK_N_MAX_LOG2": "10" if build == "large" else "9",
                          "GSK_NUM_CORES": "2" if build == "large" else "1"})
