import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from host_env import (BUILD, CPL_BASE, DESC_BASE, PAYLOAD_BASE, RESULT_BASE, SMALL, TABLE_BASE, H,
                      HostEnv, candidate_table, decode_descriptor, encode_descriptor, get,
                      n_log2_encode, region_reg, rings_reg, ring_reg, limit_mismatches)

OK = H["GSK_STATUS_OK"]


def global_registers():
    """(name, offset, reset, rw mask) of every global register, from the header."""
    build0 = H["GSK_BUILD0_RESET_SMALL"] if SMALL else H["GSK_BUILD0_RESET_LARGE"]
    build1 = H["GSK_BUILD1_RESET_SMALL"] if SMALL else H["GSK_BUILD1_RESET_LARGE"]
    return [
        ("BUILD0", H["GSK_BUILD0"], build0, 0),
        ("BUILD1", H["GSK_BUILD1"], build1, 0),
        ("CTRL", H["GSK_CTRL"], H["GSK_CTRL_RESET"], H["GSK_CTRL_RW_MASK"]),
        ("ENGINE_RESET", H["GSK_ENGINE_RESET"], H["GSK_ENGINE_RESET_RESET"], 0),
        ("STATUS", H["GSK_STATUS"], 0, 0),
        ("IRQ_ENABLE", H["GSK_IRQ_ENABLE"], H["GSK_IRQ_ENABLE_RESET"], H["GSK_IRQ_ENABLE_RW_MASK"]),
        ("IRQ_STATUS", H["GSK_IRQ_STATUS"], H["GSK_IRQ_STATUS_RESET"], 0),
        ("WATCHDOG_LIMIT", H["GSK_WATCHDOG_LIMIT"], H["GSK_WATCHDOG_LIMIT_RESET"],
         H["GSK_WATCHDOG_LIMIT_RW_MASK"]),
        ("SCRUB_INTERVAL", H["GSK_SCRUB_INTERVAL"], H["GSK_SCRUB_INTERVAL_RESET"],
         H["GSK_SCRUB_INTERVAL_RW_MASK"]),
        ("ECC_INJECT", H["GSK_ECC_INJECT"], H["GSK_ECC_INJECT_RESET"], H["GSK_ECC_INJECT_RW_MASK"]),
        ("PARITY_INJECT", H["GSK_PARITY_INJECT"], H["GSK_PARITY_INJECT_RESET"],
         H["GSK_PARITY_INJECT_RW_MASK"]),
        ("ERRLOG_STATUS", H["GSK_ERRLOG_STATUS"], H["GSK_ERRLOG_STATUS_RESET"], 0),
        ("ERRLOG_CODE", H["GSK_ERRLOG_CODE"], H["GSK_ERRLOG_CODE_RESET"], 0),
        ("ERRLOG_INFO", H["GSK_ERRLOG_INFO"], H["GSK_ERRLOG_INFO_RESET"], 0),
        ("ERRLOG_POP", H["GSK_ERRLOG_POP"], H["GSK_ERRLOG_POP_RESET"], 0),
        ("CNT_ECC_CORRECTED", H["GSK_CNT_ECC_CORRECTED"], H["GSK_CNT_RESET"], 0),
        ("CNT_ECC_UNCORRECTABLE", H["GSK_CNT_ECC_UNCORRECTABLE"], H["GSK_CNT_RESET"], 0),
        ("CNT_MALFORMED_CCE", H["GSK_CNT_MALFORMED_CCE"], H["GSK_CNT_RESET"], 0),
        ("CNT_STALE_CCE", H["GSK_CNT_STALE_CCE"], H["GSK_CNT_RESET"], 0),
        ("CNT_JOBS", H["GSK_CNT_JOBS"], H["GSK_CNT_RESET"], 0),
        ("CNT_CANDIDATES", H["GSK_CNT_CANDIDATES"], H["GSK_CNT_RESET"], 0),
        ("CNT_SCRUB_PASSES", H["GSK_CNT_SCRUB_PASSES"], H["GSK_CNT_RESET"], 0),
    ]


def ring_registers():
    names = ["DESC_BASE_LO", "DESC_BASE_HI", "DESC_SIZE", "DESC_PROD", "DESC_CONS", "CPL_BASE_LO",
             "CPL_BASE_HI", "CPL_SIZE", "CPL_PROD", "CPL_CONS", "RING_CTRL", "RING_STATUS",
             "NEXT_SEQ"]
    out = []
    for name in names:
        key = f"GSK_RING_{name}" if not name.startswith("RING_") else f"GSK_{name}"
        if name == "NEXT_SEQ":
            key = "GSK_RING_NEXT_SEQ"
        rw = H.get(key + "_RW_MASK", 0)
        if name == "RING_CTRL":
            rw = 0  # ENABLE is checked by the ring tests, since it starts fetching
        out.append((name, H[key], H["GSK_RING_REG_RESET"], rw))
    return out


def region_registers():
    return [
        ("REGION_SLOTS", H["GSK_REGION_SLOTS"], H["GSK_REGION_SLOTS_RESET"],
         H["GSK_REGION_SLOTS_RW_MASK"]),
        ("REGION_MAP", H["GSK_REGION_MAP"], H["GSK_REGION_MAP_RESET"], H["GSK_REGION_MAP_RW_MASK"]),
        ("REGION_OCCASION", H["GSK_REGION_OCCASION"], H["GSK_REGION_OCCASION_RESET"], 0),
        ("REGION_RELEASE", H["GSK_REGION_RELEASE"], H["GSK_REGION_RELEASE_RESET"], 0),
    ]


def all_registers():
    regs = [(name, offset, reset, rw) for name, offset, reset, rw in global_registers()]
    for ring in range(2):
        regs += [(f"RING{ring}.{n}", ring_reg(ring, o), r, m) for n, o, r, m in ring_registers()]
    for region in range(4):
        regs += [(f"REGION{region}.{n}", region_reg(region, o), r, m)
                 for n, o, r, m in region_registers()]
        regs.append((f"REGION{region}.REGION_RINGS", rings_reg(region), H["GSK_REGION_RINGS_RESET"],
                     H["GSK_REGION_RINGS_RW_MASK"]))
    return regs


async def check_reset_values(env):
    for name, offset, reset, _ in all_registers():
        value = await env.read(offset)
        assert value == reset, f"{name} at {offset:#05x}: read {value:#010x}, reset {reset:#010x}"


@cocotb.test()
async def registers_reset_and_access(dut):
    """Reset values, RW masks, read-only bits, byte strobes and unmapped offsets."""
    env = HostEnv(dut)
    await env.start()
    await check_reset_values(env)

    # read-write bits take ones and zeros, read-only bits never move
    for name, offset, reset, rw in all_registers():
        if name in ("ENGINE_RESET", "ERRLOG_POP", "ERRLOG_STATUS"):
            continue
        if name.endswith("RING_STATUS") or name.endswith("REGION_RELEASE") or name == "CTRL":
            continue
        await env.write(offset, 0xFFFFFFFF)
        value = await env.read(offset)
        w1s = H.get(f"GSK_{name}_W1S_MASK", 0)
        assert value & ~w1s == (reset & ~rw) | rw, (
            f"{name}: after all ones read {value:#010x}, rw mask {rw:#010x}")
        await env.write(offset, 0)
        value = await env.read(offset)
        assert value & ~w1s == reset & ~rw, f"{name}: after zero read {value:#010x}"

    # CTRL: COUNTER_CLEAR reads 0, the enables are RW
    await env.write(H["GSK_CTRL"], 0xFFFFFFFF)
    assert await env.read(H["GSK_CTRL"]) == H["GSK_CTRL_RW_MASK"]
    await env.write(H["GSK_CTRL"], 0)
    assert await env.read(H["GSK_CTRL"]) == 0

    # byte strobes
    await env.write(H["GSK_WATCHDOG_LIMIT"], 0x11223344)
    await env.axil.write(H["GSK_WATCHDOG_LIMIT"] + 2, b"\xAA")
    assert await env.read(H["GSK_WATCHDOG_LIMIT"]) == 0x11AA3344

    # unmapped offsets answer SLVERR and read 0
    for offset in (0x01C, 0x030, 0x050, 0x0FC, ring_reg(0, 0x34), ring_reg(1, 0x3C), 0x250, 0x2FC,
                   0x7F0, 0xFFC):
        response = await env.axil.read(offset, 4)
        assert int(response.resp) == 2, f"read of {offset:#05x} answered {response.resp}"
        assert bytes(response.data) == bytes(4)
        response = await env.axil.write(offset, b"\xFF\xFF\xFF\xFF")
        assert int(response.resp) == 2, f"write of {offset:#05x} answered {response.resp}"

    # an illegal ring size refuses ENABLE and sets CONFIG_ERROR
    await env.write(ring_reg(0, H["GSK_RING_DESC_SIZE"]), 13)
    await env.write(ring_reg(0, H["GSK_RING_CPL_SIZE"]), 4)
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    assert await env.read(ring_reg(0, H["GSK_RING_CTRL"])) == 0
    status = await env.read(ring_reg(0, H["GSK_RING_STATUS"]))
    assert status & H["GSK_RING_STATUS_CONFIG_ERROR_MASK"]

    # configuration registers are frozen while the ring is enabled
    await env.write(ring_reg(0, H["GSK_RING_DESC_SIZE"]), 4)
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    assert await env.read(ring_reg(0, H["GSK_RING_CTRL"])) == H["GSK_RING_CTRL_ENABLE_MASK"]
    status = await env.read(ring_reg(0, H["GSK_RING_STATUS"]))
    assert not status & H["GSK_RING_STATUS_CONFIG_ERROR_MASK"]
    await env.write(ring_reg(0, H["GSK_RING_DESC_BASE_LO"]), 0x5540)
    assert await env.read(ring_reg(0, H["GSK_RING_DESC_BASE_LO"])) == 0
    await env.write(ring_reg(0, H["GSK_RING_DESC_CONS"]), 3)
    assert await env.read(ring_reg(0, H["GSK_RING_DESC_CONS"])) == 0

    # counters count, saturate is not reachable here, COUNTER_CLEAR empties them
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        dut.ecc_corrected_i.value = 1
        dut.stale_cce_i.value = 1
        dut.scrub_pass_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.ecc_corrected_i.value = 0
    dut.stale_cce_i.value = 0
    dut.scrub_pass_i.value = 0
    assert await env.read(H["GSK_CNT_ECC_CORRECTED"]) == 3
    assert await env.read(H["GSK_CNT_STALE_CCE"]) == 3
    assert await env.read(H["GSK_CNT_SCRUB_PASSES"]) == 3
    assert await env.read(H["GSK_CNT_MALFORMED_CCE"]) == 0
    await env.write(H["GSK_CTRL"], H["GSK_CTRL_COUNTER_CLEAR_MASK"])
    assert await env.read(H["GSK_CNT_ECC_CORRECTED"]) == 0
    assert await env.read(H["GSK_CNT_SCRUB_PASSES"]) == 0


@cocotb.test()
async def error_log_fifo(dut):
    """Log entries from a unit source, pop, overflow and its W1C."""
    env = HostEnv(dut)
    await env.start()
    depth = H["GSK_ERRLOG_DEPTH"]
    for index in range(depth + 2):
        await FallingEdge(dut.clk_i)
        dut.log_valid_i.value = 1
        dut.log_code_i.value = H["GSK_LOG_MALFORMED_CCE"]
        dut.log_info_i.value = 0x1000 + index
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.log_ready_o.value):
                break
        dut.log_valid_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.log_valid_i.value = 0
    status = await env.read(H["GSK_ERRLOG_STATUS"])
    assert get(status, H["GSK_ERRLOG_STATUS_COUNT_MASK"]) == depth
    assert status & H["GSK_ERRLOG_STATUS_OVERFLOW_MASK"]
    for index in range(depth):
        code = await env.read(H["GSK_ERRLOG_CODE"])
        assert get(code, H["GSK_ERRLOG_CODE_CODE_MASK"]) == H["GSK_LOG_MALFORMED_CCE"]
        assert get(code, H["GSK_ERRLOG_CODE_SOURCE_MASK"]) == H["GSK_SOURCE_INGEST"]
        assert await env.read(H["GSK_ERRLOG_INFO"]) == 0x1000 + index
        await env.write(H["GSK_ERRLOG_POP"], 1)
    status = await env.read(H["GSK_ERRLOG_STATUS"])
    assert get(status, H["GSK_ERRLOG_STATUS_COUNT_MASK"]) == 0
    await env.write(H["GSK_ERRLOG_STATUS"], H["GSK_ERRLOG_STATUS_OVERFLOW_MASK"])
    assert await env.read(H["GSK_ERRLOG_STATUS"]) == 0
    assert await env.read(H["GSK_ERRLOG_CODE"]) == 0


@cocotb.test()
async def ring_fetch_decode(dut):
    """Decode jobs on both rings through an AXI RAM: job fields, candidate and job records, IRQ."""
    env = HostEnv(dut, seed=7)
    await env.start()
    env.sched.ready_prob = 0.5
    await env.setup_region(0, base=0, count=16)
    await env.setup_region(2, base=16, count=30, duration=2, interleaved=1, bundle=2,
                           interleaver=1, shift=5)
    await env.setup_ring(0)
    await env.setup_ring(1)
    await env.write(H["GSK_IRQ_ENABLE"], H["GSK_IRQ_CPL0_MASK"] | H["GSK_IRQ_CPL1_MASK"])

    rng = random.Random(3)
    posted = {0: [], 1: []}
    job_index = 0
    for ring, count in ((1, 5), (0, 3)):
        descs = []
        for _ in range(count):
            region = rng.choice([0, 2])
            cce_count = 16 if region == 0 else 30
            cands = []
            for _ in range(rng.randrange(1, 12)):
                level = rng.choice([2, 4, 8] if region == 0 else [2, 4, 8, 16])
                start = level * rng.randrange(cce_count // level)
                cands.append((start, level))
            sizes = [rng.randrange(12, 141) for _ in range(rng.randrange(1, 5))]
            list_size = rng.choice([1, 2, 4, BUILD["L"]])
            table = TABLE_BASE + 0x100 * job_index
            result = RESULT_BASE + 0x1000 * job_index
            env.ram.write(table, candidate_table(cands))
            fields = dict(tag=0x100 * ring + job_index, region=region, occasion=rng.randrange(256),
                          last=rng.randrange(2), cands=cands, sizes=sizes, list_size=list_size,
                          rnti_valid=rng.randrange(1, 16),
                          rntis=[rng.getrandbits(16) for _ in range(4)],
                          limit_enable=rng.getrandbits(1), base_factor=rng.getrandbits(8),
                          slope_factor=rng.getrandbits(8), gate_factor=rng.getrandbits(8),
                          table_addr=table, result_addr=result)
            descs.append(decode_descriptor(**fields))
            posted[ring].append(fields)
            job_index += 1
        await env.post(ring, descs)

    for ring in (0, 1):
        records = await env.wait_records(ring, len(posted[ring]))
        for seq, (record, fields) in enumerate(zip(records, posted[ring])):
            assert record.seq == seq, record
            assert record.tag == fields["tag"], record
            assert record.status == OK, record
            assert record.opcode == H["GSK_OPCODE_DECODE"], record
            assert record.failed == 0 and record.cand_errors == 0, record
            assert record.written == len(fields["cands"]), record
            expected = env.check_candidate_records(ring, seq)
            assert record.detected == sum(r["detected"] for r in expected), record
            assert record.words[4:] == [0] * 12

    # job fields as the scheduler saw them
    seen = {(job["ring"], job["seq"]): job for job in env.sched.jobs}
    for ring in (0, 1):
        for seq, fields in enumerate(posted[ring]):
            job = seen[(ring, seq)]
            assert job["tag"] == fields["tag"]
            assert job["region"] == fields["region"]
            assert job["occasion"] == fields["occasion"]
            assert job["last"] == fields["last"]
            assert job["cands"] == list(fields["cands"])
            assert job["num_sizes"] == len(fields["sizes"])
            assert job["sizes"][:len(fields["sizes"])] == fields["sizes"]
            assert job["rnti_valid"] == fields["rnti_valid"]
            assert job["rntis"] == fields["rntis"]
            assert 1 << job["list_log2"] == fields["list_size"]
            assert not limit_mismatches(job, fields), (job, fields)
            assert job["result_addr"] == fields["result_addr"]
            assert job["n_max_ten"] == 0

    # indices, counters and the interrupt level
    for ring in (0, 1):
        assert await env.read(ring_reg(ring, H["GSK_RING_DESC_CONS"])) == len(posted[ring])
        assert await env.read(ring_reg(ring, H["GSK_RING_NEXT_SEQ"])) == len(posted[ring])
    assert await env.read(H["GSK_CNT_JOBS"]) == 8
    total = sum(len(f["cands"]) for ring in (0, 1) for f in posted[ring])
    assert await env.read(H["GSK_CNT_CANDIDATES"]) == total
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.irq_o.value) == 0

    # one more record raises the ring's level until the host catches up
    env.ram.write(TABLE_BASE, candidate_table([(0, 1)]))
    await env.post(0, [decode_descriptor(tag=0x55, cands=[(0, 1)])])
    for _ in range(5000):
        await RisingEdge(dut.clk_i)
        if int(dut.irq_o.value) & 1:
            break
    assert int(dut.irq_o.value) == 1
    assert await env.read(H["GSK_IRQ_STATUS"]) == H["GSK_IRQ_CPL0_MASK"]
    await env.wait_records(0, 1)
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.irq_o.value) == 0
    await env.write(H["GSK_IRQ_ENABLE"], 0)


async def wait_cons(env, ring, value, cycles=3000):
    for _ in range(cycles // 10):
        if await env.read(ring_reg(ring, H["GSK_RING_DESC_CONS"])) == value:
            return
        await ClockCycles(env.dut.clk_i, 10)
    cons = await env.read(ring_reg(ring, H["GSK_RING_DESC_CONS"]))
    assert cons == value, f"ring {ring}: DESC_CONS {cons}, expected {value}"


@cocotb.test()
async def urgent_ring_overtakes(dut):
    """A job waiting for scheduler slots or the encoder never holds the other ring."""
    env = HostEnv(dut, seed=61)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_region(1, base=16, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2), (4, 4)]))

    def dec(tag, region=0, occasion=0):
        return decode_descriptor(tag=tag, region=region, occasion=occasion,
                                 cands=[(0, 2), (4, 4)], result_addr=RESULT_BASE + 0x100 * tag)

    # the normal ring's scheduler slots are full, so its first job waits in its stage
    env.sched.ring_accept[1] = False
    await env.post(1, [dec(0x10 + i, region=1, occasion=7) for i in range(3)])
    await wait_cons(env, 1, 1)
    await ClockCycles(dut.clk_i, 100)
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 1
    assert int(dut.held_valid_o.value) == 0b10
    assert (int(dut.held_region_o.value) >> 2) & 0x3 == 1
    assert (int(dut.held_occasion_o.value) >> 8) & 0xFF == 7

    # urgent decode and encode jobs pass it and complete
    await env.post(0, [dec(0x01), encode_descriptor(tag=0x02), dec(0x03)])
    records = await env.wait_records(0, 3)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 1, OK), (1, 2, OK), (2, 3, OK)]
    assert not [j for j in env.sched.jobs if j["ring"] == 1]
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 1
    assert int(dut.held_valid_o.value) == 0b10

    # once slots free up, the normal ring runs in its own order
    env.sched.ring_accept[1] = True
    records = await env.wait_records(1, 3)
    assert [(r.seq, r.tag, r.status) for r in records] == [(i, 0x10 + i, OK) for i in range(3)]
    assert [j["seq"] for j in env.sched.jobs if j["ring"] == 1] == [0, 1, 2]

    # the other way round: a waiting urgent job does not hold the normal ring
    env.sched.ring_accept[0] = False
    await env.post(0, [dec(0x04), dec(0x05)])
    await wait_cons(env, 0, 4)
    await env.post(1, [dec(0x13, region=1)])
    records = await env.wait_records(1, 1)
    assert records[0].tag == 0x13 and records[0].status == OK
    assert await env.read(ring_reg(0, H["GSK_RING_DESC_CONS"])) == 4
    env.sched.ring_accept[0] = True
    records = await env.wait_records(0, 2)
    assert [r.tag for r in records] == [4, 5]

    # with both stages holding an encode job, the encoder port takes the urgent one first
    env.sched.enc_accept = False
    env.sched.enc_jobs.clear()
    await env.post(1, [encode_descriptor(tag=0x14)])
    await wait_cons(env, 1, 5)
    await env.post(0, [encode_descriptor(tag=0x06)])
    await wait_cons(env, 0, 6)
    await ClockCycles(dut.clk_i, 20)
    assert int(dut.enc_valid_o.value) == 1 and int(dut.enc_ring_o.value) == 0
    env.sched.enc_accept = True
    await env.wait_records(0, 1)
    await env.wait_records(1, 1)
    assert [(j["ring"], j["tag"]) for j in env.sched.enc_jobs] == [(0, 0x06), (1, 0x14)]


def illegal_cases():
    """(descriptor, table or None, expected status, expected info or None), from the spec."""
    n10 = 10 if not SMALL else None
    ok_cands = [(0, 2), (4, 4)]
    cases = [
        (dict(opcode=0x07), ok_cands, H["GSK_ERR_BAD_OPCODE"], 0),
        (dict(region=1), ok_cands, H["GSK_ERR_BAD_REGION"], 1),
        (dict(cand_count=0), ok_cands, H["GSK_ERR_BAD_CAND_COUNT"], 1),
        (dict(cand_count=65), ok_cands, H["GSK_ERR_BAD_CAND_COUNT"], 1),
        (dict(size_count=0), ok_cands, H["GSK_ERR_BAD_SIZE_COUNT"], 1),
        (dict(size_count=5, sizes=(40, 40, 40, 40)), ok_cands, H["GSK_ERR_BAD_SIZE_COUNT"], 1),
        (dict(sizes=(11,)), ok_cands, H["GSK_ERR_BAD_PAYLOAD_SIZE"], 4),
        (dict(sizes=(40, 141)), ok_cands, H["GSK_ERR_BAD_PAYLOAD_SIZE"], 4),
        (dict(n_max=8), ok_cands, H["GSK_ERR_BAD_N_MAX"], 2),
        (dict(list_size=3), ok_cands, H["GSK_ERR_BAD_LIST_SIZE"], 2),
        (dict(rnti_valid=0), ok_cands, H["GSK_ERR_BAD_RNTI_MASK"], 2),
        (dict(table_addr=TABLE_BASE + 4), ok_cands, H["GSK_ERR_BAD_ALIGNMENT"], 8),
        (dict(result_addr=RESULT_BASE + 0x20), ok_cands, H["GSK_ERR_BAD_ALIGNMENT"], 10),
        (dict(table_addr=1 << 40), ok_cands, H["GSK_ERR_BAD_ADDRESS"], 8),
        (dict(result_addr=(1 << 40) - 64), ok_cands, H["GSK_ERR_BAD_ADDRESS"], 10),
        (dict(sizes=(84,)), [(0, 1)], OK, None),
        (dict(cand_count=0, rnti_valid=0), ok_cands, H["GSK_ERR_BAD_CAND_COUNT"], 1),
        (dict(list_size=1), ok_cands, OK, None),
        (dict(list_size=8), ok_cands, OK if not SMALL else H["GSK_ERR_BAD_LIST_SIZE"],
         None if not SMALL else 2),
        (dict(n_max=10), ok_cands, OK if n10 else H["GSK_ERR_BAD_N_MAX"], None if n10 else 2),
    ]
    return cases + table_cases() + limit_cases(ok_cands)


def table_cases():
    """Candidate-table errors, with status and INFO from the model's job checks."""
    tables = [
        (dict(), [(0, 2), (4, 3), (8, 4)]),
        (dict(), [(0, 2), (15, 2)]),
        (dict(), [(0, 2), (4, 4), (2, 4)]),
        (dict(sizes=(40, 100)), [(0, 1)]),
        # BAD_K_E names the lowest candidate whose E is below the largest K
        (dict(sizes=(40, 100)), [(0, 4), (4, 2), (8, 1)]),
        (dict(sizes=(100,)), [(0, 2), (2, 1)]),
        (dict(sizes=(100, 12)), [(0, 1), (2, 2), (4, 1)]),
        (dict(), [(0, 2), (16, 1), (4, 5), (1, 2)]),
    ]
    return [(fields, cands) + model_outcome(fields, cands) for fields, cands in tables]


def model_outcome(fields, cands, region_cces=16):
    """Status and INFO of a decode descriptor as the model's job checks decide them."""
    from gsk_model import blind, coreset
    sizes = list(fields.get("sizes", (40,)))
    rntis = list(fields.get("rntis", (0x1234, 0, 0, 0)))
    job = blind.DecodeJob(
        region=coreset.Region(cce_count=region_cces),
        candidates=[blind.Candidate(start, level) for start, level in cands], sizes=sizes,
        rnti=rntis, rnti_valid=fields.get("rnti_valid", 1),
        list_size=fields.get("list_size", BUILD["L"]), n_max_log2=fields.get("n_max", 9),
        limit_enable=bool(fields.get("limit_enable", 0)), base_factor=fields.get("base_factor", 0),
        slope_factor=fields.get("slope_factor", 0), gate_factor=fields.get("gate_factor", 0))
    rejection = job.check(list_max=BUILD["L"], n_max_log2_max=BUILD["n_max_log2"])
    if rejection is None:
        return OK, None
    return rejection.code, rejection.info


def limit_cases(ok_cands):
    """Word 3 at its extremes, with its spare bits and the reserved words set: no value is
    rejected, and the other checks still decide. Status and INFO come from the model, except
    where a region, alignment or address check decides, which the model does not cover."""
    junk = {7: 0xFFFFFFFF, 12: 0xFFFFFFFF, 13: 0x000000FF}
    modelled = [
        (dict(limit_enable=1, base_factor=255, slope_factor=255, gate_factor=255), ok_cands),
        (dict(limit_enable=0, base_factor=13, slope_factor=61, word3_spare=0xFFFFFFFF),
         ok_cands),
        (dict(gate_factor=0x80, reserved_words=junk), ok_cands),
        (dict(limit_enable=1, reserved_words={13: 0x03}), ok_cands),
        (dict(gate_factor=0xFF, rnti_valid=0), ok_cands),
        (dict(word3_spare=0xFFFFFFFF, list_size=3), ok_cands),
        (dict(reserved_words=junk, sizes=(40, 100)), [(0, 1)]),
        (dict(limit_enable=1, base_factor=1, slope_factor=255), [(0, 2), (15, 2)]),
    ]
    cases = [(fields, cands) + model_outcome(fields, cands) for fields, cands in modelled]
    return cases + [
        (dict(reserved_words={13: 0x03}, region=1), ok_cands, H["GSK_ERR_BAD_REGION"], 1),
        (dict(gate_factor=0x80, result_addr=RESULT_BASE + 0x20), ok_cands,
         H["GSK_ERR_BAD_ALIGNMENT"], 10),
        (dict(word3_spare=0xFFFFFFFF, table_addr=1 << 40), ok_cands, H["GSK_ERR_BAD_ADDRESS"],
         8),
    ]


def encode_cases():
    """(encode descriptor fields, expected status); N for the OK cases comes from the model."""
    small_n = 1000 if SMALL else None
    cases = [
        (dict(a=12, e=100), OK),
        (dict(a=24, e=200, extra_words={7: 0xFF, 13: 0x03}), OK),
        (dict(a=40, e=300, bit_interleave=0), OK),
        (dict(a=40, e=432, loopback=1, bit_interleave=0, rnti=0xBEEF), OK),
        (dict(a=11, e=100), H["GSK_ERR_BAD_PAYLOAD_SIZE"]),
        (dict(a=141, e=432, loopback=1, bit_interleave=0), H["GSK_ERR_BAD_PAYLOAD_SIZE"]),
        (dict(a=1013, e=1080), H["GSK_ERR_BAD_PAYLOAD_SIZE"]),
        (dict(a=40, e=0), H["GSK_ERR_BAD_E"]),
        (dict(a=40, e=8193), H["GSK_ERR_BAD_E"]),
        (dict(a=40, e=432, loopback=1, bit_interleave=1), H["GSK_ERR_BAD_ENC_CONFIG"]),
        (dict(a=400, e=1200), H["GSK_ERR_BAD_SEGMENTATION"]),
        (dict(a=40, e=300, payload_addr=PAYLOAD_BASE + 8), H["GSK_ERR_BAD_ALIGNMENT"]),
        (dict(a=40, e=300, payload_addr=1 << 40), H["GSK_ERR_BAD_ADDRESS"]),
        (dict(a=40, e=50), H["GSK_ERR_BAD_K_E"]),
        (dict(a=16, e=24), H["GSK_ERR_BAD_K_E"]),
        (dict(a=1000, e=1080), H["GSK_ERR_BAD_N"] if small_n else OK),
        (dict(a=40, e=8192), OK),
    ]
    return cases


@cocotb.test()
async def illegal_fields_in_order(dut):
    """Every illegal field gives its error record, in ring order, mixed with legal jobs."""
    env = HostEnv(dut, seed=11)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0, log2=6)
    expected = []
    for index, (fields, cands, status, info) in enumerate(illegal_cases()):
        table = TABLE_BASE + 0x100 * index
        result = RESULT_BASE + 0x1000 * index
        env.ram.write(table, candidate_table(cands))
        args = dict(tag=index, cands=cands, table_addr=table, result_addr=result)
        args.update(fields)
        env.put(0, decode_descriptor(**args))
        expected.append((H["GSK_OPCODE_DECODE"] if "opcode" not in fields else fields["opcode"],
                         status, info, index))
    for index, (fields, status) in enumerate(encode_cases()):
        tag = 0x200 + index
        env.put(0, encode_descriptor(tag=tag, **fields))
        expected.append((H["GSK_OPCODE_ENCODE"], status, None, tag))
    await env.doorbell(0)

    records = await env.wait_records(0, len(expected), timeout=100000)
    for seq, (record, (opcode, status, info, tag)) in enumerate(zip(records, expected)):
        assert record.seq == seq, record
        assert record.tag == tag, record
        assert record.status == status, f"seq {seq}: {record}, want status {status:#x}"
        assert record.opcode == opcode, record
        if info is not None:
            assert record.info == info, f"seq {seq}: {record}, want info {info:#x}"
        if status != OK:
            assert not any(j["ring"] == 0 and j["seq"] == seq for j in env.sched.jobs), (
                f"seq {seq} was dispatched although rejected")

    # decode jobs that passed carry their word 3 fields
    seen = {job["seq"]: job for job in env.sched.jobs if job["ring"] == 0}
    for seq, (fields, _, status, _) in enumerate(illegal_cases()):
        if status == OK:
            wrong = limit_mismatches(seen[seq], fields)
            assert not wrong, f"seq {seq}: (seen, descriptor) {wrong}"

    # encode jobs that passed carry the model's K, N and mode
    ok_encodes = [(fields, seq) for seq, (fields, status) in
                  enumerate(encode_cases(), start=len(illegal_cases())) if status == OK]
    seen = {job["seq"]: job for job in env.sched.enc_jobs}
    for fields, seq in ok_encodes:
        job = seen[seq]
        loopback = fields.get("loopback", 0)
        k, n_log2 = n_log2_encode(fields["a"], fields["e"], loopback)
        assert job["k"] == k and job["n_log2"] == n_log2, (job, k, n_log2)
        from gsk_model import coding
        mode = coding.rm_mode(k, fields["e"], 1 << n_log2)
        assert job["mode"] == {coding.REPEAT: 0, coding.PUNCTURE: 1, coding.SHORTEN: 2}[mode], job
        assert job["n_pc"] == (3 if (not loopback and fields["a"] <= 19) else 0)
        assert job["e"] == fields["e"] and job["a"] == fields["a"]
        assert job["payload_addr"] == fields.get("payload_addr", PAYLOAD_BASE)


@cocotb.test()
async def limit_fields(dut):
    """Word 3 reaches the job whole, with any spare bits and reserved words, and no value of it
    is rejected (BAD_TERMINATION is never raised)."""
    env = HostEnv(dut, seed=13)
    await env.start()
    env.sched.ready_prob = 0.5
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(1, log2=5)
    rng = random.Random(23)
    cands = [(0, 2), (4, 4), (8, 8)]
    posted = []
    corners = [(0, 0, 0, 0), (1, 255, 255, 255), (1, 13, 61, 0), (0, 255, 0, 128),
               (1, 0, 255, 127), (1, 1, 1, 1)]
    for index in range(12):
        if index < len(corners):
            enable, base, slope, gate = corners[index]
        else:
            enable, base, slope, gate = (rng.getrandbits(1), rng.getrandbits(8),
                                         rng.getrandbits(8), rng.getrandbits(8))
        table = TABLE_BASE + 0x100 * index
        env.ram.write(table, candidate_table(cands))
        fields = dict(tag=index, cands=cands, table_addr=table,
                      result_addr=RESULT_BASE + 0x1000 * index, limit_enable=enable,
                      base_factor=base, slope_factor=slope, gate_factor=gate,
                      word3_spare=rng.getrandbits(32),
                      reserved_words={7: rng.getrandbits(32), 12: rng.getrandbits(32),
                                      13: rng.getrandbits(32)})
        posted.append(fields)
        env.put(1, decode_descriptor(**fields))
    await env.doorbell(1)
    records = await env.wait_records(1, len(posted), timeout=50000)
    seen = {job["seq"]: job for job in env.sched.jobs if job["ring"] == 1}
    for seq, (record, fields) in enumerate(zip(records, posted)):
        assert record.status == OK and record.tag == fields["tag"], record
        wrong = limit_mismatches(seen[seq], fields)
        assert not wrong, f"seq {seq}: (seen, descriptor) {wrong}"


@cocotb.test()
async def read_errors(dut):
    """An error response on a descriptor or a candidate-table read gives its error record."""
    env = HostEnv(dut, seed=12)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    env.ram.write(TABLE_BASE + 0x100, candidate_table([(0, 2)]))
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = DESC_BASE[1] + 64
    await env.post(1, [decode_descriptor(tag=1, cands=[(0, 2)]),
                       decode_descriptor(tag=2, cands=[(0, 2)])])
    records = await env.wait_records(1, 2)
    dut.inject_rd_addr_i.value = TABLE_BASE + 0x100
    await env.post(1, [decode_descriptor(tag=3, cands=[(0, 2)], table_addr=TABLE_BASE + 0x100)])
    records += await env.wait_records(1, 1)
    assert [r.status for r in records] == [OK, H["GSK_ERR_DESC_READ_ERROR"],
                                           H["GSK_ERR_TABLE_READ_ERROR"]], records
    assert records[1].opcode == 0 and records[1].tag == 0, records[1]
    assert records[2].tag == 3
    dut.inject_rd_error_i.value = 0


@cocotb.test()
async def abort_with_jobs_in_flight(dut):
    """Abort of the normal ring with jobs running and waiting; the urgent ring runs on."""
    env = HostEnv(dut, seed=21)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.sched.auto_reply = False
    for index in range(8):
        env.ram.write(TABLE_BASE + 0x100 * index, candidate_table([(0, 2), (2, 2), (4, 4)]))

    def job(index):
        return decode_descriptor(tag=0x40 + index, cands=[(0, 2), (2, 2), (4, 4)],
                                 table_addr=TABLE_BASE + 0x100 * index,
                                 result_addr=RESULT_BASE + 0x1000 * index)

    await env.post(1, [job(i) for i in range(6)])
    while len([j for j in env.sched.jobs if j["ring"] == 1]) < 3:
        await RisingEdge(dut.clk_i)
    env.sched.accept = False
    await ClockCycles(dut.clk_i, 200)
    await env.post(0, [job(6)])
    cons = await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"]))
    assert cons == 4, f"ring 1 accepted {cons} descriptors, expected 3 dispatched and 1 waiting"

    # one dispatched job has written one candidate record before the abort
    first = [j for j in env.sched.jobs if j["ring"] == 1][0]
    env.sched.held.remove(first)
    rec_job = dict(first)
    rec_job["cands"] = first["cands"][:1]
    env.sched.reply_job(rec_job)
    env.sched.replies.pop()  # keep the job open
    await ClockCycles(dut.clk_i, 50)

    await env.write(ring_reg(1, H["GSK_RING_CTRL"]),
                    H["GSK_RING_CTRL_ENABLE_MASK"] | H["GSK_RING_CTRL_ABORT_MASK"])
    assert int(dut.ring_abort_o.value) == 0b10
    assert await env.read(ring_reg(1, H["GSK_RING_CTRL"])) & H["GSK_RING_CTRL_ABORT_MASK"]

    # the scheduler withdraws what it holds of ring 1 and answers each with ABORTED
    env.sched.auto_reply = True
    env.sched.accept = True
    held = [j for j in env.sched.held if j["ring"] == 1]
    env.sched.held = [j for j in env.sched.held if j["ring"] != 1]
    for item in [first] + held:
        env.sched.replies.append(("done", 1, item["seq"], H["GSK_ERR_JOB_ABORTED"], env.sched.cycle))
    records = await env.wait_records(1, 4)
    assert [r.seq for r in records] == [0, 1, 2, 3]
    assert all(r.status == H["GSK_ERR_JOB_ABORTED"] for r in records), records
    for _ in range(200):
        if not await env.read(ring_reg(1, H["GSK_RING_CTRL"])):
            break
    assert await env.read(ring_reg(1, H["GSK_RING_CTRL"])) == 0
    status = await env.read(ring_reg(1, H["GSK_RING_STATUS"]))
    assert status == H["GSK_RING_STATUS_ABORTED_MASK"], f"RING_STATUS {status:#x}"
    assert int(dut.ring_abort_o.value) == 0
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 4

    # the urgent ring was not disturbed
    records = await env.wait_records(0, 1)
    assert records[0].status == OK and records[0].seq == 0

    # re-enable resumes at DESC_CONS with the next sequence numbers
    await env.write(ring_reg(1, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    status = await env.read(ring_reg(1, H["GSK_RING_STATUS"]))
    assert not status & H["GSK_RING_STATUS_ABORTED_MASK"]
    records = await env.wait_records(1, 2)
    assert [(r.seq, r.status, r.tag) for r in records] == [(4, OK, 0x44), (5, OK, 0x45)], records


@cocotb.test()
async def job_record_write_error(dut):
    """A failed job-record write stops the ring: FATAL, log, IRQ, index held, later jobs dropped."""
    env = HostEnv(dut, seed=31)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.write(H["GSK_IRQ_ENABLE"], H["GSK_IRQ_FATAL0_MASK"])
    env.ram.write(TABLE_BASE, candidate_table([(0, 2), (2, 2)]))
    dut.inject_wr_error_i.value = 1
    dut.inject_wr_addr_i.value = CPL_BASE[0] + 64 * 1
    abort_levels = []

    async def watch_abort():
        while True:
            await FallingEdge(dut.clk_i)
            abort_levels.append(int(dut.ring_abort_o.value))

    watcher = cocotb.start_soon(watch_abort())
    await env.post(0, [decode_descriptor(tag=0x70 + i, cands=[(0, 2), (2, 2)],
                                         result_addr=RESULT_BASE + 0x1000 * i) for i in range(4)])
    records = await env.wait_records(0, 1)
    assert records[0].status == OK and records[0].seq == 0
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if int(dut.irq_o.value) & 1:
            break
    assert int(dut.irq_o.value) & 1, "fatal interrupt not raised"
    status = await env.read(ring_reg(0, H["GSK_RING_STATUS"]))
    assert status & H["GSK_RING_STATUS_FATAL_MASK"]
    assert await env.read(ring_reg(0, H["GSK_RING_CPL_PROD"])) == 1
    assert await env.read(H["GSK_IRQ_STATUS"]) & H["GSK_IRQ_FATAL0_MASK"]
    code = await env.read(H["GSK_ERRLOG_CODE"])
    assert get(code, H["GSK_ERRLOG_CODE_CODE_MASK"]) == H["GSK_ERR_JOB_WRITE_ERROR"]
    assert get(code, H["GSK_ERRLOG_CODE_SEQ_MASK"]) == 1
    assert code & H["GSK_ERRLOG_CODE_SEQ_VALID_MASK"]
    assert get(code, H["GSK_ERRLOG_CODE_SOURCE_MASK"]) == H["GSK_SOURCE_HOST"]
    assert await env.read(H["GSK_ERRLOG_INFO"]) == 1
    for _ in range(100):
        status = await env.read(ring_reg(0, H["GSK_RING_STATUS"]))
        if not status & H["GSK_RING_STATUS_BUSY_MASK"]:
            break
    assert not status & H["GSK_RING_STATUS_BUSY_MASK"], f"ring still busy {status:#x}"
    assert await env.read(ring_reg(0, H["GSK_RING_CTRL"])) == 0
    # the abort level of ring 0 rose with the fatal stop and fell once the ring drained
    watcher.cancel()
    assert 0b01 in abort_levels and 0b10 not in abort_levels and 0b11 not in abort_levels
    assert abort_levels[-1] == 0
    assert await env.read(ring_reg(0, H["GSK_RING_CPL_PROD"])) == 1
    assert await env.read(H["GSK_CNT_JOBS"]) == 1

    # recovery: clear the fault and re-enable, the next job lands at index 1
    dut.inject_wr_error_i.value = 0
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 0
    next_seq = await env.read(ring_reg(0, H["GSK_RING_NEXT_SEQ"]))
    await env.post(0, [decode_descriptor(tag=0x7F, cands=[(0, 2), (2, 2)])])
    records = await env.wait_records(0, 1)
    assert records[0].status == OK and records[0].tag == 0x7F and records[0].seq == next_seq


@cocotb.test()
async def candidate_record_write_error(dut):
    """A failed candidate-record write turns the job record into CAND_WRITE_ERROR with the count."""
    env = HostEnv(dut, seed=41)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2), (2, 2), (4, 4)]))
    dut.inject_wr_error_i.value = 1
    dut.inject_wr_addr_i.value = RESULT_BASE + 64
    await env.post(0, [decode_descriptor(tag=1, cands=[(0, 2), (2, 2), (4, 4)])])
    records = await env.wait_records(0, 1)
    record = records[0]
    assert record.status == H["GSK_ERR_CAND_WRITE_ERROR"], record
    assert record.failed == 1 and record.written == 2, record
    dut.inject_wr_error_i.value = 0


async def watch_reset_ports(dut, failures):
    """No handshake-ready or valid output while rst_ni is low."""
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.rst_ni.value) == 0:
            busy = {name: int(getattr(dut, name).value) for name in (
                "s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "irq_o",
                "dec_valid_o", "enc_valid_o")}
            if any(busy.values()):
                failures.append(busy)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """rst_ni under traffic: ports quiet, registers back to reset, a job runs again afterwards."""
    env = HostEnv(dut, seed=51)
    failures = []
    cocotb.start_soon(watch_reset_ports(dut, failures))
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.sched.ready_prob = 0.3
    for index in range(6):
        env.ram.write(TABLE_BASE + 0x100 * index, candidate_table([(0, 2), (2, 2), (4, 4)]))
    await env.post(0, [decode_descriptor(tag=i, cands=[(0, 2), (2, 2), (4, 4)],
                                         table_addr=TABLE_BASE + 0x100 * i,
                                         result_addr=RESULT_BASE + 0x1000 * i) for i in range(3)])
    await env.post(1, [decode_descriptor(tag=i, cands=[(0, 2), (2, 2), (4, 4)],
                                         table_addr=TABLE_BASE + 0x100 * i,
                                         result_addr=RESULT_BASE + 0x1000 * i) for i in range(3, 6)])
    # wait for DMA traffic, then reset in the middle of it
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if int(dut.m_axi_wvalid.value) or int(dut.m_axi_rvalid.value):
            break
    env.sched.replies.clear()
    env.sched.held.clear()
    await env.reset(cycles=4)
    assert not failures, failures[:3]
    await check_reset_values(env)
    env.prod = [0, 0]
    env.cons = [0, 0]
    env.sched.ready_prob = 1.0
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    await env.post(0, [decode_descriptor(tag=0x99, cands=[(0, 2)])])
    records = await env.wait_records(0, 1)
    assert (records[0].seq, records[0].tag, records[0].status) == (0, 0x99, OK), records


async def manual_read(dut, addr):
    """AXI-Lite read by hand, for tests that drive the port without the master."""
    await FallingEdge(dut.clk_i)
    dut.s_axil_araddr.value = addr
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    while True:
        taken = int(dut.s_axil_arready.value)
        await FallingEdge(dut.clk_i)
        if taken:
            break
    dut.s_axil_arvalid.value = 0
    assert int(dut.s_axil_rvalid.value) == 1
    return int(dut.s_axil_rdata.value)


@cocotb.test()
async def first_cycle_after_reset(dut):
    """AXI-Lite requests held from the release of rst_ni: not taken in reset, taken on the second edge."""
    env = HostEnv(dut, seed=52)
    env.sched.start()
    # drive the AXI-Lite signals by hand, so the requests are up before the release
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.s_axil_araddr.value = H["GSK_SCRUB_INTERVAL"]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awaddr.value = H["GSK_WATCHDOG_LIMIT"]
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x1234
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    await RisingEdge(dut.clk_i)
    assert int(dut.s_axil_arready.value) == 0 and int(dut.s_axil_awready.value) == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    edges = 0
    read_edge = write_edge = None
    while read_edge is None or write_edge is None:
        await FallingEdge(dut.clk_i)
        # sampled before the coming edge
        if read_edge is None and int(dut.s_axil_arready.value):
            read_edge = edges
        if write_edge is None and int(dut.s_axil_awready.value):
            write_edge = edges
        await RisingEdge(dut.clk_i)
        edges += 1
        assert edges < 10
    # sample k precedes edge k + 1 after the release, so 0 means the second edge
    assert read_edge == 0 and write_edge == 0, (read_edge, write_edge)
    await FallingEdge(dut.clk_i)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    assert int(dut.s_axil_rvalid.value) == 1
    # the read met the write of another register in one cycle and returns the reset value
    assert int(dut.s_axil_rdata.value) == H["GSK_SCRUB_INTERVAL_RESET"]
    assert int(dut.s_axil_bvalid.value) == 1 and int(dut.s_axil_bresp.value) == 0
    assert await manual_read(dut, H["GSK_WATCHDOG_LIMIT"]) == 0x1234


@cocotb.test()
async def read_write_same_register(dut):
    """A read and a write of one register in the same cycle: the read returns the old value."""
    env = HostEnv(dut, seed=53)
    env.sched.start()
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.s_axil_araddr.value = H["GSK_WATCHDOG_LIMIT"]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awaddr.value = H["GSK_WATCHDOG_LIMIT"]
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0xCAFE
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.s_axil_rvalid.value) == 1 and int(dut.s_axil_bvalid.value) == 1
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    assert int(dut.s_axil_rdata.value) == H["GSK_WATCHDOG_LIMIT_RESET"]
    assert await manual_read(dut, H["GSK_WATCHDOG_LIMIT"]) == 0xCAFE


async def hand_write_half(dut, addr=None, data=None):
    """Offer only the address or only the data of a write and return once it is taken."""
    await FallingEdge(dut.clk_i)
    dut.s_axil_bready.value = 1
    if addr is not None:
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awvalid.value = 1
        ready = dut.s_axil_awready
    else:
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        ready = dut.s_axil_wready
    for _ in range(10):
        await ReadOnly()
        taken = int(ready.value)
        await FallingEdge(dut.clk_i)
        if taken:
            break
    else:
        raise AssertionError("half of a write never taken")
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    assert int(dut.s_axil_bvalid.value) == 0, "a write taken from one half"


async def hand_write(dut, addr, data):
    """Offer a whole write with AW and W together and return after its response."""
    await FallingEdge(dut.clk_i)
    dut.s_axil_awaddr.value = addr
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    aw_taken = w_taken = False
    for _ in range(10):
        await ReadOnly()
        aw_taken = aw_taken or bool(int(dut.s_axil_awready.value))
        w_taken = w_taken or bool(int(dut.s_axil_wready.value))
        await FallingEdge(dut.clk_i)
        if aw_taken:
            dut.s_axil_awvalid.value = 0
        if w_taken:
            dut.s_axil_wvalid.value = 0
        if int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            return
    raise AssertionError("no response to a whole write")


@cocotb.test()
async def write_half_lost_in_reset(dut):
    """An address or data taken alone before rst_ni is lost, and the next whole write after the
    reset lands with its own address and data."""
    env = HostEnv(dut, seed=54)
    env.sched.start()
    for half in ("address", "data"):
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 3)
        if half == "address":
            await hand_write_half(dut, addr=H["GSK_WATCHDOG_LIMIT"])
            assert int(dut.s_axil_awready.value) == 0, "address not held"
            assert int(dut.s_axil_wready.value) == 1, "data not awaited"
        else:
            await hand_write_half(dut, data=0x5A5A)
            assert int(dut.s_axil_wready.value) == 0, "data not held"
            assert int(dut.s_axil_awready.value) == 1, "address not awaited"
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 3)
        await hand_write(dut, H["GSK_SCRUB_INTERVAL"], 0x77)
        assert await manual_read(dut, H["GSK_SCRUB_INTERVAL"]) == 0x77, half
        assert await manual_read(dut, H["GSK_WATCHDOG_LIMIT"]) == \
            H["GSK_WATCHDOG_LIMIT_RESET"], half


@cocotb.test()
async def engine_soft_reset(dut):
    """Sequenced engine reset: edge counts, ENGINE_RESET records in order, later jobs run."""
    env = HostEnv(dut, seed=61)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.sched.auto_reply = False
    for index in range(6):
        env.ram.write(TABLE_BASE + 0x100 * index, candidate_table([(0, 2), (2, 2)]))

    def job(index):
        return decode_descriptor(tag=index, cands=[(0, 2), (2, 2)],
                                 table_addr=TABLE_BASE + 0x100 * index,
                                 result_addr=RESULT_BASE + 0x1000 * index)

    await env.post(0, [job(0), job(1)])
    await env.post(1, [job(2), job(3)])
    while len(env.sched.jobs) < 4:
        await RisingEdge(dut.clk_i)
    first = env.sched.jobs[0]
    env.sched.held.remove(first)
    env.sched.reply_job(first)
    env.sched.replies.pop()  # candidate records only, the job stays open
    await ClockCycles(dut.clk_i, 30)

    samples = []

    async def sample():
        while True:
            await FallingEdge(dut.clk_i)
            samples.append((int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
                            and int(dut.s_axil_awaddr.value) == H["GSK_ENGINE_RESET"],
                            int(dut.engine_clamp_o.value), int(dut.engine_rst_no.value),
                            int(dut.occasion_advance_o.value)))

    sampler = cocotb.start_soon(sample())
    await env.write(H["GSK_ENGINE_RESET"], H["GSK_ENGINE_RESET_START_MASK"])
    env.sched.auto_reply = True
    assert await env.read(H["GSK_ENGINE_RESET"]) == 1
    assert await env.read(H["GSK_STATUS"]) & H["GSK_STATUS_ENGINE_RESET_BUSY_MASK"]
    await env.post(0, [job(4)])
    await ClockCycles(dut.clk_i, 40)
    sampler.cancel()
    start = next(i for i, s in enumerate(samples) if s[0])
    # the sample after the write edge is index 0, so index k follows edge k
    clamp = [s[1] for s in samples[start + 1:]]
    reset_n = [s[2] for s in samples[start + 1:]]
    assert clamp.index(1) == H["GSK_SRST_EDGE_CLAMP"], clamp
    assert reset_n.index(0) == H["GSK_SRST_EDGE_ASSERT"], reset_n
    release = reset_n.index(1, H["GSK_SRST_EDGE_ASSERT"])
    assert release == H["GSK_SRST_EDGE_RELEASE"], reset_n
    unclamp = clamp.index(0, H["GSK_SRST_EDGE_CLAMP"])
    assert unclamp == H["GSK_SRST_EDGE_UNCLAMP"], clamp
    # the counters step on at the clamp edge, so the advance is seen once, just before it
    advance = [s[3] for s in samples]
    assert sum(advance) == 1 and advance.index(1) == start + H["GSK_SRST_EDGE_CLAMP"], advance
    assert await env.read(H["GSK_ENGINE_RESET"]) == 0

    # the reset scheduler holds nothing, so nothing more comes from it for the old jobs
    env.sched.held.clear()
    records0 = await env.wait_records(0, 3)
    records1 = await env.wait_records(1, 2)
    reset_code = H["GSK_ERR_ENGINE_RESET"]
    assert [(r.seq, r.status) for r in records0] == [(0, reset_code), (1, reset_code), (2, OK)], records0
    assert [(r.seq, r.status) for r in records1] == [(0, reset_code), (1, reset_code)], records1
    assert records0[0].written == 2, records0[0]


@cocotb.test()
async def stage_jobs_under_abort_and_reset(dut):
    """Both dispatch stages full: disable, abort and engine reset reach only their own jobs."""
    env = HostEnv(dut, seed=83)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2), (4, 4)]))
    aborted = H["GSK_ERR_JOB_ABORTED"]
    busy = H["GSK_RING_STATUS_BUSY_MASK"]

    def dec(tag):
        return decode_descriptor(tag=tag, cands=[(0, 2), (4, 4)],
                                 result_addr=RESULT_BASE + 0x100 * tag)

    # each ring's first job waits in its stage, and its second is not read
    env.sched.ring_accept = [False, False]
    await env.post(0, [dec(0x01), dec(0x02)])
    await env.post(1, [dec(0x11), dec(0x12)])
    await wait_cons(env, 0, 1)
    await wait_cons(env, 1, 1)
    await ClockCycles(dut.clk_i, 50)
    assert int(dut.held_valid_o.value) == 0b11
    for ring in range(2):
        assert await env.read(ring_reg(ring, H["GSK_RING_DESC_CONS"])) == 1

    # ENABLE cleared on ring 1 keeps its stage job, BUSY set and DESC_CONS locked
    await env.write(ring_reg(1, H["GSK_RING_CTRL"]), 0)
    assert await env.read(ring_reg(1, H["GSK_RING_STATUS"])) & busy
    await env.write(ring_reg(1, H["GSK_RING_DESC_CONS"]), 5)
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 1

    # an abort of ring 0 ends its stage job with ABORTED and leaves ring 1's stage alone
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]),
                    H["GSK_RING_CTRL_ENABLE_MASK"] | H["GSK_RING_CTRL_ABORT_MASK"])
    records = await env.wait_records(0, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0x01, aborted)], records
    for _ in range(100):
        if not await env.read(ring_reg(0, H["GSK_RING_CTRL"])):
            break
    assert await env.read(ring_reg(0, H["GSK_RING_CTRL"])) == 0
    assert await env.read(ring_reg(0, H["GSK_RING_DESC_CONS"])) == 1
    assert int(dut.held_valid_o.value) == 0b10

    # ring 1's accepted job completes normally with ENABLE clear, and fetch stays stopped
    env.sched.ring_accept = [True, True]
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0x11, OK)], records
    await ClockCycles(dut.clk_i, 200)
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 1
    assert not await env.read(ring_reg(1, H["GSK_RING_STATUS"])) & busy
    assert not [j for j in env.sched.jobs if j["ring"] == 0]

    # with both stages full again, the engine reset ends both jobs and the next ones run
    env.sched.ring_accept = [False, False]
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    await env.write(ring_reg(1, H["GSK_RING_CTRL"]), H["GSK_RING_CTRL_ENABLE_MASK"])
    await wait_cons(env, 0, 2)
    await wait_cons(env, 1, 2)
    await ClockCycles(dut.clk_i, 50)
    await env.write(H["GSK_ENGINE_RESET"], H["GSK_ENGINE_RESET_START_MASK"])
    env.sched.ring_accept = [True, True]
    reset_code = H["GSK_ERR_ENGINE_RESET"]
    records = await env.wait_records(0, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(1, 0x02, reset_code)], records
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(1, 0x12, reset_code)], records
    await env.post(0, [dec(0x03)])
    await env.post(1, [dec(0x13)])
    records = await env.wait_records(0, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(2, 0x03, OK)], records
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(2, 0x13, OK)], records
    assert sorted((j["ring"], j["seq"]) for j in env.sched.jobs) == [(0, 2), (1, 0), (1, 2)]


# OCCASION RELEASE SUPPORT

def overlap_flags(slots):
    """OVERLAP of each region from (BASE_SLOT, CCE_COUNT): set when its slot range shares a slot
    with that of a lower-numbered region."""
    ranges = [set(range(base, base + count)) for base, count in slots]
    return [int(any(ranges[k] & ranges[j] for j in range(k))) for k in range(len(slots))]


async def watch_bursts(dut, reads, writes):
    """Addresses of the AXI4 read and write bursts, in order."""
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            reads.append(int(dut.m_axi_araddr.value))
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            writes.append(int(dut.m_axi_awaddr.value))


async def write_slots(env, region, base, count):
    await env.write(region_reg(region, H["GSK_REGION_SLOTS"]),
                    (base << H["GSK_REGION_SLOTS_BASE_SLOT_SHIFT"])
                    | (count << H["GSK_REGION_SLOTS_CCE_COUNT_SHIFT"]))


async def check_overlap(env, slots):
    await ClockCycles(env.dut.clk_i, 2)
    want = overlap_flags(slots)
    port = int(env.dut.region_overlap_o.value)
    for region in range(4):
        value = await env.read(rings_reg(region))
        seen = get(value, H["GSK_REGION_RINGS_OVERLAP_MASK"])
        assert seen == want[region], f"{slots}: region {region} OVERLAP {seen}, want {want[region]}"
        assert (port >> region) & 1 == want[region], f"{slots}: port {port:#x}, want {want}"


@cocotb.test()
async def region_rings_and_overlap(dut):
    """RING_MASK reaches its port, OVERLAP follows the slot ranges in any write order, and a job
    naming an overlapping region is refused with BAD_REGION."""
    env = HostEnv(dut, seed=71)
    await env.start()
    rng = random.Random(71)

    # the mask is RW, OVERLAP and the other bits ignore writes
    masks = (0b01, 0b10, 0b11, 0b00)
    for region, mask in enumerate(masks):
        await env.write(rings_reg(region), 0xFFFFFFFC | mask)
    await ClockCycles(dut.clk_i, 2)
    port = int(dut.region_ring_mask_o.value)
    for region, mask in enumerate(masks):
        assert await env.read(rings_reg(region)) == mask
        assert (port >> (2 * region)) & 0b11 == mask, f"ring mask port {port:#x}"

    # slot ranges written in a shuffled region order
    cases = [
        [(0, 16), (8, 16), (16, 8), (32, 4)],
        [(16, 8), (0, 16), (40, 4), (0, 16)],
        [(250, 20), (252, 4), (0, 0), (5, 0)],
        [(10, 0), (10, 4), (12, 1), (13, 1)],
        [(0, 255), (255, 1), (254, 2), (100, 0)],
    ]
    cases += [[(rng.randrange(256), rng.choice([0, 1, 2, 8, 24, 64, 255])) for _ in range(4)]
              for _ in range(20)]
    for slots in cases:
        order = list(range(4))
        rng.shuffle(order)
        for region in order:
            await write_slots(env, region, *slots[region])
        await check_overlap(env, slots)

    # a region that overlaps is refused, and stops being refused when moved away
    for region in range(4):
        await env.write(rings_reg(region), 0b11)
    slots = [(0, 16), (8, 16), (16, 8), (32, 4)]
    for region, (base, count) in enumerate(slots):
        await write_slots(env, region, base, count)
    await check_overlap(env, slots)
    await env.setup_ring(0)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    await env.post(0, [decode_descriptor(tag=region, region=region, cands=[(0, 2)])
                       for region in range(4)])
    records = await env.wait_records(0, 4)
    bad_region = H["GSK_ERR_BAD_REGION"]
    assert [(r.status, r.info) for r in records] == [
        (OK, 0), (bad_region, 1), (bad_region, 1), (OK, 0)], records

    slots[1] = (16, 8)
    await write_slots(env, 1, *slots[1])
    await check_overlap(env, slots)
    await env.post(0, [decode_descriptor(tag=0x10 + region, region=region, cands=[(0, 2)])
                       for region in range(4)])
    records = await env.wait_records(0, 4)
    assert [(r.status, r.info) for r in records] == [
        (OK, 0), (OK, 0), (bad_region, 1), (OK, 0)], records
    dispatched = sorted(job["seq"] for job in env.sched.jobs)
    assert dispatched == [0, 3, 4, 5, 7], dispatched

    # OVERLAP follows a slot write from the next cycle: write by hand, read in the cycle after
    await write_slots(env, 1, 40, 4)
    await check_overlap(env, [(0, 16), (40, 4), (16, 8), (32, 4)])
    await FallingEdge(dut.clk_i)
    dut.s_axil_awaddr.value = region_reg(1, H["GSK_REGION_SLOTS"])
    dut.s_axil_wdata.value = (8 << H["GSK_REGION_SLOTS_BASE_SLOT_SHIFT"]) | (
        16 << H["GSK_REGION_SLOTS_CCE_COUNT_SHIFT"])
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    while True:
        await ReadOnly()
        taken = int(dut.s_axil_awready.value)
        await FallingEdge(dut.clk_i)
        if taken:
            break
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_araddr.value = rings_reg(1)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 1, "read not taken in the cycle after the write"
    await FallingEdge(dut.clk_i)
    dut.s_axil_arvalid.value = 0
    assert int(dut.s_axil_rvalid.value) == 1, "read not taken in the cycle after the write"
    value = int(dut.s_axil_rdata.value)
    assert get(value, H["GSK_REGION_RINGS_OVERLAP_MASK"]) == 1, f"REGION_RINGS {value:#x}"
    await ClockCycles(dut.clk_i, 2)
    assert (int(dut.region_overlap_o.value) >> 1) & 1 == 1


@cocotb.test()
async def ring_mask_checks(dut):
    """BAD_RING is the last descriptor check: INFO word 1, no table read, every other descriptor
    fault reported first, and a mask change seen by later jobs."""
    env = HostEnv(dut, seed=73)
    await env.start()
    reads, writes = [], []
    cocotb.start_soon(watch_bursts(dut, reads, writes))
    await env.setup_region(0, base=0, count=16, rings=0b01)
    await env.setup_region(1, base=16, count=16, rings=0b10)
    await env.setup_region(2, base=32, count=16, rings=0b00)
    await env.setup_ring(0)
    await env.setup_ring(1)
    ok_cands = [(0, 2), (4, 4)]
    bad_table = [(0, 3)]
    bad_ring = H["GSK_ERR_BAD_RING"]
    cases = {
        0: [
            (dict(region=0), ok_cands, OK, 0),
            (dict(region=1), ok_cands, bad_ring, 1),
            (dict(region=2), ok_cands, bad_ring, 1),
            (dict(region=1), bad_table, bad_ring, 1),
            (dict(region=2, last=1), bad_table, bad_ring, 1),
            (dict(region=1, rnti_valid=0), ok_cands, H["GSK_ERR_BAD_RNTI_MASK"], 2),
            (dict(region=1, list_size=3), ok_cands, H["GSK_ERR_BAD_LIST_SIZE"], 2),
            (dict(region=1, cand_count=65), ok_cands, H["GSK_ERR_BAD_CAND_COUNT"], 1),
            (dict(region=1, table_addr=TABLE_BASE + 0x1004), ok_cands,
             H["GSK_ERR_BAD_ALIGNMENT"], 8),
            (dict(region=1, result_addr=(1 << 40) - 64), ok_cands, H["GSK_ERR_BAD_ADDRESS"], 10),
            (dict(region=3), ok_cands, H["GSK_ERR_BAD_REGION"], 1),
            (dict(region=0), bad_table, H["GSK_ERR_BAD_AGG_LEVEL"], 8),
        ],
        1: [
            (dict(region=1), ok_cands, OK, 0),
            (dict(region=0), ok_cands, bad_ring, 1),
            (dict(region=0), bad_table, bad_ring, 1),
            (dict(region=2, sizes=(11,)), ok_cands, H["GSK_ERR_BAD_PAYLOAD_SIZE"], 4),
        ],
    }
    tables = {}
    for ring in (0, 1):
        descriptors = []
        for index, (fields, cands, _, _) in enumerate(cases[ring]):
            table = TABLE_BASE + 0x2000 * ring + 0x100 * index
            env.ram.write(table, candidate_table(cands))
            args = dict(tag=0x100 * ring + index, cands=cands, table_addr=table,
                        result_addr=RESULT_BASE + 0x1000 * index)
            args.update(fields)
            tables[(ring, index)] = args["table_addr"]
            descriptors.append(decode_descriptor(**args))
        descriptors.insert(2, encode_descriptor(tag=0x100 * ring + 0xE0))
        await env.post(ring, descriptors)
    for ring in (0, 1):
        expected = [(status, info) for _, _, status, info in cases[ring]]
        expected.insert(2, (OK, None))
        records = await env.wait_records(ring, len(expected), timeout=60000)
        for seq, (record, (status, info)) in enumerate(zip(records, expected)):
            assert record.seq == seq and record.status == status, (
                f"ring {ring} seq {seq}: {record}, want status {status:#x}")
            if info is not None:
                assert record.info == info, f"ring {ring} seq {seq}: {record}, want info {info}"
            dispatched = any(j["ring"] == ring and j["seq"] == seq
                             for j in env.sched.jobs + env.sched.enc_jobs)
            assert dispatched == (status == OK), f"ring {ring} seq {seq} dispatched {dispatched}"

    # a job refused by its ring or its own fields reads no candidate table
    for ring in (0, 1):
        for index, (fields, _, status, _) in enumerate(cases[ring]):
            table_read = tables[(ring, index)] in reads
            want = status in (OK, H["GSK_ERR_BAD_AGG_LEVEL"])
            assert table_read == want, f"ring {ring} case {index}: table read {table_read}"

    # later jobs see a changed mask
    await env.write(rings_reg(1), 0b11)
    await env.write(rings_reg(0), 0b10)
    env.ram.write(TABLE_BASE, candidate_table(ok_cands))
    await env.post(0, [decode_descriptor(tag=0x50, region=1, cands=ok_cands),
                       decode_descriptor(tag=0x51, region=0, cands=ok_cands)])
    await env.post(1, [decode_descriptor(tag=0x52, region=0, cands=ok_cands)])
    records = await env.wait_records(0, 2)
    assert [(r.tag, r.status) for r in records] == [(0x50, OK), (0x51, bad_ring)], records
    records = await env.wait_records(1, 1)
    assert [(r.tag, r.status) for r in records] == [(0x52, OK)], records


@cocotb.test()
async def empty_closing_jobs(dut):
    """CAND_COUNT 0 with LAST_OF_OCCASION: other fields checked as usual, no table read, no
    candidate record, num_cands 0 at the scheduler and an OK job record with zero counts."""
    env = HostEnv(dut, seed=75)
    await env.start()
    reads, writes = [], []
    cocotb.start_soon(watch_bursts(dut, reads, writes))
    env.sched.ready_prob = 0.5
    await env.setup_region(0, base=0, count=16)
    await env.setup_region(1, base=16, count=16, rings=0b01)
    await env.setup_ring(0)
    await env.setup_ring(1)
    cases = [
        (dict(last=1, cand_count=0, occasion=3), OK, 0),
        (dict(last=0, cand_count=0), H["GSK_ERR_BAD_CAND_COUNT"], 1),
        (dict(last=1, cand_count=0, rnti_valid=0), H["GSK_ERR_BAD_RNTI_MASK"], 2),
        (dict(last=1, cand_count=0, table_addr=TABLE_BASE + 0x804), H["GSK_ERR_BAD_ALIGNMENT"],
         8),
        (dict(last=1, cand_count=0, region=1), H["GSK_ERR_BAD_RING"], 1),
        (dict(last=1, cand_count=0, region=2), H["GSK_ERR_BAD_REGION"], 1),
        (dict(last=1, occasion=3), OK, 0),
        (dict(last=1, cand_count=0, occasion=4, list_size=1), OK, 0),
        (dict(last=1, cand_count=0, occasion=5, result_addr=0), OK, 0),
    ]
    descriptors = []
    for index, (fields, _, _) in enumerate(cases):
        args = dict(tag=index, cands=[(0, 2), (2, 2)], table_addr=TABLE_BASE + 0x100 * index,
                    result_addr=RESULT_BASE + 0x1000 * index)
        args.update(fields)
        env.ram.write(args["table_addr"], candidate_table(args["cands"]))
        descriptors.append(decode_descriptor(**args))
    descriptors.insert(1, encode_descriptor(tag=0xE0))
    await env.post(1, descriptors)

    expected = [(status, info) for _, status, info in cases]
    expected.insert(1, (OK, None))
    fields_of = [fields for fields, _, _ in cases]
    fields_of.insert(1, None)
    records = await env.wait_records(1, len(expected), timeout=60000)
    seen = {job["seq"]: job for job in env.sched.jobs if job["ring"] == 1}
    for seq, (record, (status, info), fields) in enumerate(zip(records, expected, fields_of)):
        assert record.seq == seq and record.status == status, (
            f"seq {seq}: {record}, want status {status:#x}")
        if info is not None:
            assert record.info == info, f"seq {seq}: {record}, want info {info}"
        if fields is None:
            continue
        empty = fields.get("cand_count") == 0
        table = fields.get("table_addr", TABLE_BASE + 0x100 * (seq - int(seq > 1)))
        if empty:
            assert table not in reads, f"seq {seq}: table read for an empty job"
        if status == OK:
            job = seen[seq]
            assert job["last"] == 1 and job["occasion"] == fields["occasion"], job
            assert job["cands"] == ([] if empty else [(0, 2), (2, 2)]), job
            if empty:
                assert (record.written, record.detected, record.cand_errors) == (0, 0, 0), record
        else:
            assert seq not in seen, f"seq {seq} was dispatched although rejected"

    # only job records and the one non-empty job's candidate records were written
    candidate_writes = [addr for addr in writes if addr >= RESULT_BASE or addr < CPL_BASE[0]]
    assert candidate_writes == [RESULT_BASE + 0x1000 * 6, RESULT_BASE + 0x1000 * 6 + 64], (
        [hex(addr) for addr in candidate_writes])


async def force_write(env, occasion_field, force, counter, counter_after):
    """Write REGION_RELEASE of region 0 with the counter at one value when the write is taken
    and at another from the next edge, and return the force_release_o pulses that follow."""
    dut = env.dut
    dut.occasion0_i.value = counter
    await ClockCycles(dut.clk_i, 2)
    value = (H["GSK_REGION_RELEASE_FORCE_MASK"] if force else 0) | (
        occasion_field << H["GSK_REGION_RELEASE_OCCASION_SHIFT"])
    writer = cocotb.start_soon(env.write(region_reg(0, H["GSK_REGION_RELEASE"]), value))
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            break
    await RisingEdge(dut.clk_i)
    dut.occasion0_i.value = counter_after
    pulses = []
    for _ in range(8):
        await FallingEdge(dut.clk_i)
        pulses.append(int(dut.force_release_o.value))
    await writer
    return pulses


@cocotb.test()
async def force_release_by_occasion(dut):
    """REGION_RELEASE.FORCE gives one release pulse only when OCCASION equals the counter as the
    write is taken, and none when the counter moves on at that edge."""
    env = HostEnv(dut, seed=77)
    await env.start()
    cases = [
        # OCCASION, FORCE, counter when taken, counter after, release pulses of region 0
        (0x5A, 1, 0x5A, 0x5A, 1),
        (0x59, 1, 0x5A, 0x5A, 0),
        (0x5A, 0, 0x5A, 0x5A, 0),
        (0x5A, 1, 0x5A, 0x5B, 0),
        (0x5B, 1, 0x5A, 0x5B, 0),
        (0x00, 1, 0x00, 0x00, 1),
        (0xFF, 1, 0xFF, 0x00, 0),
        (0x80, 1, 0x00, 0x00, 0),
    ]
    for occasion_field, force, counter, counter_after, count in cases:
        pulses = await force_write(env, occasion_field, force, counter, counter_after)
        assert all(value in (0, 1) for value in pulses), pulses
        assert sum(pulses) == count, (
            f"OCCASION {occasion_field:#x} FORCE {force} counter {counter:#x} then "
            f"{counter_after:#x}: pulses {pulses}")

    # the other regions compare with their own counters, which read 0 here
    dut.occasion0_i.value = 0x33
    for region, occasion_field, count in ((1, 0x00, 1), (2, 0x33, 0), (3, 0x00, 1)):
        pulses = []
        writer = cocotb.start_soon(env.write(
            region_reg(region, H["GSK_REGION_RELEASE"]),
            H["GSK_REGION_RELEASE_FORCE_MASK"]
            | (occasion_field << H["GSK_REGION_RELEASE_OCCASION_SHIFT"])))
        for _ in range(12):
            await FallingEdge(dut.clk_i)
            pulses.append(int(dut.force_release_o.value))
        await writer
        assert all(value in (0, 1 << region) for value in pulses), pulses
        assert sum(pulses) == count << region, (region, pulses)
    assert await env.read(region_reg(0, H["GSK_REGION_RELEASE"])) == 0
    assert await env.read(region_reg(0, H["GSK_REGION_OCCASION"])) == 0x33


# DISCARDED DESCRIPTOR READS

FETCH_PENDING = H["GSK_RING_STATUS_FETCH_PENDING_MASK"]
ENABLE = H["GSK_RING_CTRL_ENABLE_MASK"]


async def ring_status(env, ring):
    return await env.read(ring_reg(ring, H["GSK_RING_STATUS"]))


async def wait_fetch_pending(env, ring, cycles=2000):
    for _ in range(cycles // 10):
        if await ring_status(env, ring) & FETCH_PENDING:
            return
        await ClockCycles(env.dut.clk_i, 10)
    assert False, f"ring {ring}: FETCH_PENDING never read 1"


async def pass_beats(dut, count):
    """Let count read beats through, one a cycle, while hold_rd_i keeps the others waiting."""
    passed = 0
    while passed < count:
        await FallingEdge(dut.clk_i)
        if int(dut.m_axi_rvalid.value):
            assert not int(dut.m_axi_rlast.value), "last beat reached early"
            dut.hold_rd_i.value = 0
            await FallingEdge(dut.clk_i)
            dut.hold_rd_i.value = 1
            passed += 1


async def wait_last_beat(dut):
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.m_axi_rvalid.value):
            assert int(dut.m_axi_rlast.value), "beat waiting is not the last"
            return


async def write_taken_next_edge(dut):
    """Return at the falling edge before the rising edge that takes the pending AXI-Lite write."""
    while True:
        await FallingEdge(dut.clk_i)
        if (int(dut.s_axil_awvalid.value) and int(dut.s_axil_wvalid.value)
                and not int(dut.s_axil_bvalid.value)):
            return


def in_flight_field(count):
    return count << H["GSK_RING_STATUS_IN_FLIGHT_SHIFT"]


async def log_count(env):
    return get(await env.read(H["GSK_ERRLOG_STATUS"]), H["GSK_ERRLOG_STATUS_COUNT_MASK"])


async def check_quiet_ring(env, ring, cons, prod, next_seq):
    await ClockCycles(env.dut.clk_i, 200)
    assert await env.read(ring_reg(ring, H["GSK_RING_DESC_CONS"])) == cons
    assert await env.read(ring_reg(ring, H["GSK_RING_CPL_PROD"])) == prod
    assert await env.read(ring_reg(ring, H["GSK_RING_NEXT_SEQ"])) == next_seq
    assert not await ring_status(env, ring) & FETCH_PENDING


@cocotb.test()
async def discard_on_enable_toggle(dut):
    """ENABLE cleared and set again while a descriptor read waits: the read is discarded and
    fetch starts again at the DESC_CONS written meanwhile."""
    env = HostEnv(dut, seed=61)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(1, log2=3)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    reads, writes = [], []
    watcher = cocotb.start_soon(watch_bursts(dut, reads, writes))
    assert not await ring_status(env, 1) & FETCH_PENDING

    dut.hold_rd_i.value = 1
    await env.post(1, [decode_descriptor(tag=0xA0 + index, cands=[(0, 2)],
                                         result_addr=RESULT_BASE + 0x1000 * index)
                       for index in range(4)])
    await wait_fetch_pending(env, 1)
    await env.write(ring_reg(1, H["GSK_RING_CTRL"]), 0)
    status = await ring_status(env, 1)
    assert status & FETCH_PENDING and not status & H["GSK_RING_STATUS_BUSY_MASK"], f"{status:#x}"
    await env.write(ring_reg(1, H["GSK_RING_DESC_CONS"]), 2)
    assert await env.read(ring_reg(1, H["GSK_RING_DESC_CONS"])) == 2
    await env.write(ring_reg(1, H["GSK_RING_CTRL"]), ENABLE)
    assert await ring_status(env, 1) & FETCH_PENDING
    await ClockCycles(dut.clk_i, 20)
    assert reads == [DESC_BASE[1]], [hex(a) for a in reads]

    dut.hold_rd_i.value = 0
    records = await env.wait_records(1, 2)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0xA2, OK), (1, 0xA3, OK)], records
    await check_quiet_ring(env, 1, cons=4, prod=2, next_seq=2)
    assert [job["tag"] for job in env.sched.jobs] == [0xA2, 0xA3]
    assert [a for a in reads if a < TABLE_BASE] == [DESC_BASE[1], DESC_BASE[1] + 128,
                                                    DESC_BASE[1] + 192]
    assert await log_count(env) == 0
    watcher.cancel()


@cocotb.test()
async def enable_clear_at_last_beat(dut):
    """ENABLE = 0 written in the cycle before the last beat discards the descriptor, and in the
    cycle of the last beat lets it be accepted."""
    env = HostEnv(dut, seed=62)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    ctrl = ring_reg(1, H["GSK_RING_CTRL"])

    # written one cycle before the last beat
    dut.hold_rd_i.value = 1
    await env.post(1, [decode_descriptor(tag=0xB0, cands=[(0, 2)])])
    await wait_fetch_pending(env, 1)
    await pass_beats(dut, 3)
    write = cocotb.start_soon(env.write(ctrl, 0))
    await write_taken_next_edge(dut)
    await wait_last_beat(dut)
    dut.hold_rd_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.hold_rd_i.value = 1
    await write
    await check_quiet_ring(env, 1, cons=0, prod=0, next_seq=0)
    assert env.sched.jobs == []

    # written in the cycle of the last beat
    await env.write(ctrl, ENABLE)
    await wait_fetch_pending(env, 1)
    await pass_beats(dut, 3)
    write = cocotb.start_soon(env.write(ctrl, 0))
    await write_taken_next_edge(dut)
    assert int(dut.m_axi_rvalid.value) and int(dut.m_axi_rlast.value)
    dut.hold_rd_i.value = 0
    await FallingEdge(dut.clk_i)
    await write
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0xB0, OK)], records
    assert await env.read(ctrl) == 0
    await check_quiet_ring(env, 1, cons=1, prod=1, next_seq=1)


@cocotb.test()
async def discarded_read_error_logs_nothing(dut):
    """An error response on a discarded descriptor read writes no record and no log entry,
    whether ENABLE was cleared by software or by the end of an abort."""
    env = HostEnv(dut, seed=63)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    ctrl = ring_reg(1, H["GSK_RING_CTRL"])

    def job(index):
        return decode_descriptor(tag=0xC0 + index, cands=[(0, 2)],
                                 result_addr=RESULT_BASE + 0x1000 * index)

    # ENABLE cleared and set again with the read waiting
    dut.hold_rd_i.value = 1
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = DESC_BASE[1]
    await env.post(1, [job(0)])
    await wait_fetch_pending(env, 1)
    await ClockCycles(dut.clk_i, 10)
    dut.inject_rd_error_i.value = 0
    await env.write(ctrl, 0)
    await env.write(ctrl, ENABLE)
    dut.hold_rd_i.value = 0
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0xC0, OK)], records
    assert await log_count(env) == 0

    # ENABLE cleared and left clear
    dut.hold_rd_i.value = 1
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = DESC_BASE[1] + 64
    await env.post(1, [job(1)])
    await wait_fetch_pending(env, 1)
    await ClockCycles(dut.clk_i, 10)
    dut.inject_rd_error_i.value = 0
    await env.write(ctrl, 0)
    dut.hold_rd_i.value = 0
    await check_quiet_ring(env, 1, cons=1, prod=1, next_seq=1)
    assert await log_count(env) == 0
    await env.write(ctrl, ENABLE)
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(1, 0xC1, OK)], records

    # abort with the read waiting, which ends only after the last beat
    dut.hold_rd_i.value = 1
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = DESC_BASE[1] + 128
    await env.post(1, [job(2)])
    await wait_fetch_pending(env, 1)
    await ClockCycles(dut.clk_i, 10)
    dut.inject_rd_error_i.value = 0
    await env.write(ctrl, ENABLE | H["GSK_RING_CTRL_ABORT_MASK"])
    await ClockCycles(dut.clk_i, 50)
    assert await env.read(ctrl) & H["GSK_RING_CTRL_ABORT_MASK"]
    assert await ring_status(env, 1) & FETCH_PENDING
    dut.hold_rd_i.value = 0
    for _ in range(100):
        if await env.read(ctrl) == 0:
            break
    assert await env.read(ctrl) == 0
    status = await ring_status(env, 1)
    assert status == H["GSK_RING_STATUS_ABORTED_MASK"], f"RING_STATUS {status:#x}"
    await check_quiet_ring(env, 1, cons=2, prod=2, next_seq=2)
    assert await log_count(env) == 0
    await env.write(ctrl, ENABLE)
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(2, 0xC2, OK)], records
    assert await log_count(env) == 0


@cocotb.test()
async def discard_on_fatal_stop(dut):
    """A fatal stop clears ENABLE with a descriptor read waiting: the read is discarded and
    the log holds only JOB_WRITE_ERROR."""
    env = HostEnv(dut, seed=64)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    env.sched.auto_reply = False
    await env.post(0, [decode_descriptor(tag=0xD0, cands=[(0, 2)])])
    while not env.sched.held:
        await RisingEdge(dut.clk_i)

    dut.hold_rd_i.value = 1
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = DESC_BASE[0] + 64
    await env.post(0, [decode_descriptor(tag=0xD1, cands=[(0, 2)],
                                         result_addr=RESULT_BASE + 0x1000)])
    await wait_fetch_pending(env, 0)
    await ClockCycles(dut.clk_i, 10)
    dut.inject_rd_error_i.value = 0
    dut.inject_wr_error_i.value = 1
    dut.inject_wr_addr_i.value = CPL_BASE[0]
    env.sched.reply_job(env.sched.held.pop())
    for _ in range(200):
        if await ring_status(env, 0) & H["GSK_RING_STATUS_FATAL_MASK"]:
            break
    status = await ring_status(env, 0)
    assert status & H["GSK_RING_STATUS_FATAL_MASK"] and status & FETCH_PENDING, f"{status:#x}"
    dut.inject_wr_error_i.value = 0
    dut.hold_rd_i.value = 0
    for _ in range(100):
        if not await ring_status(env, 0) & H["GSK_RING_STATUS_BUSY_MASK"]:
            break
    await check_quiet_ring(env, 0, cons=1, prod=0, next_seq=1)
    assert await log_count(env) == 1
    code = await env.read(H["GSK_ERRLOG_CODE"])
    assert get(code, H["GSK_ERRLOG_CODE_CODE_MASK"]) == H["GSK_ERR_JOB_WRITE_ERROR"]
    assert await env.read(ring_reg(0, H["GSK_RING_CTRL"])) == 0

    env.sched.auto_reply = True
    await env.write(ring_reg(0, H["GSK_RING_CTRL"]), ENABLE)
    records = await env.wait_records(0, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(1, 0xD1, OK)], records


@cocotb.test()
async def fetch_pending_follows_read(dut):
    """FETCH_PENDING reads 1 from the issue of a descriptor read to its last beat, for its own
    ring only, and not during the candidate-table read."""
    env = HostEnv(dut, seed=65)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    assert not await ring_status(env, 0) & FETCH_PENDING
    assert not await ring_status(env, 1) & FETCH_PENDING

    dut.hold_rd_i.value = 1
    await env.post(0, [decode_descriptor(tag=0xE0, cands=[(0, 2)])])
    await wait_fetch_pending(env, 0)
    assert await ring_status(env, 0) == FETCH_PENDING
    assert await ring_status(env, 1) == 0
    await pass_beats(dut, 3)
    assert await ring_status(env, 0) == FETCH_PENDING
    await wait_last_beat(dut)
    dut.hold_rd_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.hold_rd_i.value = 1

    # the candidate-table read now waits, and the job is accepted
    for _ in range(50):
        await FallingEdge(dut.clk_i)
        if int(dut.m_axi_rvalid.value):
            break
    assert int(dut.m_axi_rvalid.value), "candidate-table read not seen"
    status = await ring_status(env, 0)
    assert status == H["GSK_RING_STATUS_BUSY_MASK"] | in_flight_field(1), f"RING_STATUS {status:#x}"
    dut.hold_rd_i.value = 0
    records = await env.wait_records(0, 1)
    assert [(r.seq, r.tag, r.status) for r in records] == [(0, 0xE0, OK)], records
    assert await ring_status(env, 0) == 0


# READ ERRORS IN THE ERROR LOG

async def read_log(env):
    """Pop every entry of the error log, oldest first."""
    entries = []
    for _ in range(await log_count(env)):
        code = await env.read(H["GSK_ERRLOG_CODE"])
        entries.append(dict(code=get(code, H["GSK_ERRLOG_CODE_CODE_MASK"]),
                            source=get(code, H["GSK_ERRLOG_CODE_SOURCE_MASK"]),
                            ring=get(code, H["GSK_ERRLOG_CODE_RING_MASK"]),
                            seq_valid=get(code, H["GSK_ERRLOG_CODE_SEQ_VALID_MASK"]),
                            seq=get(code, H["GSK_ERRLOG_CODE_SEQ_MASK"]),
                            info=await env.read(H["GSK_ERRLOG_INFO"])))
        await env.write(H["GSK_ERRLOG_POP"], 1)
    return entries


def host_entry(code, ring, seq, info):
    return dict(code=H[code], source=H["GSK_SOURCE_HOST"], ring=ring, seq_valid=1, seq=seq,
                info=info)


def inject_read(dut, addr, beat=None):
    dut.inject_rd_error_i.value = 1
    dut.inject_rd_addr_i.value = addr
    dut.inject_rd_one_i.value = 0 if beat is None else 1
    dut.inject_rd_beat_i.value = 0 if beat is None else beat


@cocotb.test()
async def read_error_log_entries(dut):
    """One error beat in a descriptor or a table read gives DESC_READ_ERROR or
    TABLE_READ_ERROR with the job's ring and sequence number and the read's address."""
    env = HostEnv(dut, seed=71)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    six = [(0, 2), (2, 2), (4, 2), (6, 2), (8, 4), (12, 4)]
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    env.ram.write(TABLE_BASE + 0x240, candidate_table(six))
    env.ram.write(TABLE_BASE + 0x480, candidate_table(six))

    # ring 1, descriptor entry 2 with its third beat in error
    inject_read(dut, DESC_BASE[1] + 128, beat=2)
    await env.post(1, [decode_descriptor(tag=0x10 + i, cands=[(0, 2)],
                                         result_addr=RESULT_BASE + 0x1000 * i) for i in range(4)])
    records = await env.wait_records(1, 4)
    assert [r.status for r in records] == [OK, OK, H["GSK_ERR_DESC_READ_ERROR"], OK], records
    assert await read_log(env) == [host_entry("GSK_ERR_DESC_READ_ERROR", 1, 2, DESC_BASE[1] + 128)]

    # ring 1, table read of two beats with the second one in error
    inject_read(dut, TABLE_BASE + 0x240, beat=1)
    await env.post(1, [decode_descriptor(tag=0x20, cands=six, table_addr=TABLE_BASE + 0x240)])
    records = await env.wait_records(1, 1)
    assert [(r.seq, r.status) for r in records] == [(4, H["GSK_ERR_TABLE_READ_ERROR"])], records
    assert await read_log(env) == [
        host_entry("GSK_ERR_TABLE_READ_ERROR", 1, 4, TABLE_BASE + 0x240)]

    # ring 0, table read with its first beat in error, behind a clean job
    inject_read(dut, TABLE_BASE + 0x480, beat=0)
    await env.post(0, [decode_descriptor(tag=0x30, cands=[(0, 2)]),
                       decode_descriptor(tag=0x31, cands=six, table_addr=TABLE_BASE + 0x480)])
    records = await env.wait_records(0, 2)
    assert [r.status for r in records] == [OK, H["GSK_ERR_TABLE_READ_ERROR"]], records
    assert await read_log(env) == [
        host_entry("GSK_ERR_TABLE_READ_ERROR", 0, 1, TABLE_BASE + 0x480)]
    dut.inject_rd_error_i.value = 0
    dut.inject_rd_one_i.value = 0

    # clean jobs log nothing
    await env.post(0, [decode_descriptor(tag=0x32, cands=six, table_addr=TABLE_BASE + 0x240)])
    await env.wait_records(0, 1)
    assert await log_count(env) == 0


@cocotb.test()
async def read_error_every_beat(dut):
    """A read with an error response on every beat gives one entry for its job."""
    env = HostEnv(dut, seed=72)
    await env.start()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    nine = [(0, 1), (1, 1), (2, 1), (3, 1), (4, 1), (5, 1), (6, 1), (7, 1), (8, 8)]
    env.ram.write(TABLE_BASE + 0x100, candidate_table(nine))
    inject_read(dut, DESC_BASE[0])
    await env.post(0, [decode_descriptor(tag=0x40, cands=nine, table_addr=TABLE_BASE + 0x100)])
    records = await env.wait_records(0, 1)
    assert records[0].status == H["GSK_ERR_DESC_READ_ERROR"], records
    inject_read(dut, TABLE_BASE + 0x100)
    await env.post(0, [decode_descriptor(tag=0x41, cands=nine, table_addr=TABLE_BASE + 0x100)])
    records = await env.wait_records(0, 1)
    assert records[0].status == H["GSK_ERR_TABLE_READ_ERROR"], records
    dut.inject_rd_error_i.value = 0
    await ClockCycles(dut.clk_i, 50)
    status = await env.read(H["GSK_ERRLOG_STATUS"])
    assert not status & H["GSK_ERRLOG_STATUS_OVERFLOW_MASK"]
    assert await read_log(env) == [
        host_entry("GSK_ERR_DESC_READ_ERROR", 0, 0, DESC_BASE[0]),
        host_entry("GSK_ERR_TABLE_READ_ERROR", 0, 1, TABLE_BASE + 0x100)]


class Timeline:
    """Cycle count at the ports. The last beat of the read from target waits until the cycle
    that arm() or release_at() sets, and the handshakes of interest are noted. With ingest
    set to an address, an ingest event is offered from the cycle after the first B response
    that follows an AW to that address, until the log takes it."""

    def __init__(self, dut, target, ingest=None):
        self.dut = dut
        self.target = target
        self.ingest = ingest
        self.ingest_armed = False
        self.cycle = 0
        self.release = None
        self.armed = None
        self.waiting = False
        self.r_last = []
        self.b = []
        self.aw = []
        self.lite_w = []
        self.ingest_at = None
        self.ingest_taken = False
        self.ingest_held = 0
        self.task = cocotb.start_soon(self._run())

    def arm(self, addr, delay):
        """Release the beat delay cycles after the AW handshake to addr."""
        self.armed = (addr, delay)

    def release_at(self, cycle):
        self.release = cycle

    async def _run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            last = (int(d.m_axi_rvalid.value) and int(d.m_axi_rlast.value)
                    and int(d.m_axi_araddr.value) == self.target)
            self.waiting = bool(last) and self.release is None
            hold = last and (self.release is None or self.cycle < self.release)
            d.hold_rd_i.value = 1 if hold else 0
            offering = (self.ingest_at is not None and self.cycle >= self.ingest_at
                        and not self.ingest_taken)
            d.log_valid_i.value = 1 if offering else 0
            d.log_code_i.value = H["GSK_LOG_STALE_CCE"]
            d.log_info_i.value = 0x5A5
            await ReadOnly()
            if int(d.m_axi_rvalid.value) and int(d.m_axi_rready.value) and int(d.m_axi_rlast.value):
                self.r_last.append((self.cycle, int(d.m_axi_araddr.value)))
            if int(d.m_axi_bvalid.value) and int(d.m_axi_bready.value):
                self.b.append(self.cycle)
                if self.ingest_armed and self.ingest_at is None:
                    self.ingest_at = self.cycle + 1
            if int(d.m_axi_awvalid.value) and int(d.m_axi_awready.value):
                addr = int(d.m_axi_awaddr.value)
                self.aw.append((self.cycle, addr))
                if self.armed and self.armed[0] == addr and self.release is None:
                    self.release = self.cycle + self.armed[1]
                if addr == self.ingest:
                    self.ingest_armed = True
            if int(d.s_axil_wvalid.value) and int(d.s_axil_wready.value):
                self.lite_w.append(self.cycle)
            if offering:
                if int(d.log_ready_o.value):
                    self.ingest_taken = True
                else:
                    self.ingest_held += 1

    def read_end(self):
        return next(cycle for cycle, addr in self.r_last if addr == self.target)

    def responded(self, addr):
        starts = [cycle for cycle, seen in self.aw if seen == addr]
        return bool(starts) and any(cycle > starts[0] for cycle in self.b)

    def response_after(self, addr):
        start = next(cycle for cycle, seen in self.aw if seen == addr)
        return next(cycle for cycle in self.b if cycle > start)

    async def stop(self):
        self.task.cancel()
        await FallingEdge(self.dut.clk_i)
        self.dut.hold_rd_i.value = 0
        self.dut.log_valid_i.value = 0


async def wait_for(predicate, dut, cycles=3000):
    for _ in range(cycles):
        if predicate():
            return
        await RisingEdge(dut.clk_i)
    assert False, "timed out"


async def record_error_trial(env, delay):
    """Ring 0 job record with an error response, and a descriptor read of ring 1 with an error
    response whose last beat is placed delay cycles after the AW handshake of the job's
    candidate record, which comes ahead of the job record.
    Returns the last beat's cycle minus the B response's cycle, and the log."""
    dut = env.dut
    await env.reset()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(0)
    await env.setup_ring(1)
    env.prod = [0, 0]
    env.cons = [0, 0]
    env.sched.auto_reply = False
    env.sched.held.clear()
    env.sched.replies.clear()
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    await env.post(0, [decode_descriptor(tag=0x50, cands=[(0, 2)])])
    await wait_for(lambda: env.sched.held, dut)

    timeline = Timeline(dut, DESC_BASE[1], ingest=CPL_BASE[0])
    inject_read(dut, DESC_BASE[1])
    dut.inject_wr_error_i.value = 1
    dut.inject_wr_addr_i.value = CPL_BASE[0]
    await env.post(1, [decode_descriptor(tag=0x51, cands=[(0, 2)])])
    await wait_for(lambda: timeline.waiting, dut)
    timeline.arm(RESULT_BASE, delay)
    env.sched.reply_job(env.sched.held.pop())
    await wait_for(lambda: timeline.ingest_taken and timeline.r_last, dut)
    await ClockCycles(dut.clk_i, 20)
    response = timeline.response_after(CPL_BASE[0])
    held = timeline.ingest_held
    offset = timeline.read_end() - response
    await timeline.stop()
    dut.inject_rd_error_i.value = 0
    dut.inject_wr_error_i.value = 0
    status = await env.read(H["GSK_ERRLOG_STATUS"])
    assert not status & H["GSK_ERRLOG_STATUS_OVERFLOW_MASK"]
    return offset, held, await read_log(env)


@cocotb.test()
async def read_and_record_errors_meet(dut):
    """A descriptor read error and a JOB_WRITE_ERROR swept over each other on m_axi, with an
    ingest event offered the cycle after the B response: every event is logged, the two host
    events in m_axi order outside the specification's window and JOB_WRITE_ERROR first when
    both responses reach the host in one cycle."""
    env = HostEnv(dut, seed=73)
    await env.start()
    record = host_entry("GSK_ERR_JOB_WRITE_ERROR", 0, 0, 0)
    read = host_entry("GSK_ERR_DESC_READ_ERROR", 1, 0, DESC_BASE[1])
    ingest = dict(code=H["GSK_LOG_STALE_CCE"], source=H["GSK_SOURCE_INGEST"], ring=0,
                  seq_valid=0, seq=0, info=0x5A5)
    orders = {}
    held_total = 0
    for delay in range(4, 26):
        offset, held, log = await record_error_trial(env, delay)
        held_total += held
        host = [entry for entry in log if entry["source"] == H["GSK_SOURCE_HOST"]]
        assert ingest in log and len(log) == 3, (offset, log)
        assert sorted(host, key=lambda e: e["code"]) == [read, record], (offset, log)
        first = "read" if host[0] == read else "record"
        orders[offset] = first
        if offset < -4:
            assert first == "read", (offset, log)
        if offset > 4 or offset == 0:
            assert first == "record", (offset, log)
    dut._log.info("read last beat minus B response, in cycles, and the first host entry: %s",
                  sorted(orders.items()))
    assert min(orders) < -4 and max(orders) > 4 and 0 in orders, sorted(orders)
    assert held_total > 0, "the ingest event never waited for the host's events"


async def withdrawal_trial(env, kind, delay):
    """A table read with an error response on every beat, its last beat placed delay cycles
    after a chosen start, against a ring abort, ENGINE_RESET.START or the fatal stop of a
    job-record write error. For the fatal stop the start is the AW handshake of the failing
    job's candidate record. Returns the last beat's cycle minus the cycle of the other
    request on its port (the AXI-Lite W handshake or the m_axi B response), and the log."""
    dut = env.dut
    ring = 0 if kind == "fatal" else 1
    table = TABLE_BASE + 0x240
    await env.reset()
    await env.setup_region(0, base=0, count=16)
    await env.setup_ring(ring)
    env.prod = [0, 0]
    env.cons = [0, 0]
    env.sched.auto_reply = kind != "fatal"
    env.sched.held.clear()
    env.sched.replies.clear()
    env.ram.write(TABLE_BASE, candidate_table([(0, 2)]))
    env.ram.write(table, candidate_table([(0, 2), (2, 2), (4, 2), (6, 2), (8, 4), (12, 4)]))
    job = decode_descriptor(tag=0x60, cands=[(0, 2), (2, 2), (4, 2), (6, 2), (8, 4), (12, 4)],
                            table_addr=table, result_addr=RESULT_BASE + 0x1000)
    if kind == "fatal":
        await env.post(0, [decode_descriptor(tag=0x5F, cands=[(0, 2)])])
        await wait_for(lambda: env.sched.held, dut)

    timeline = Timeline(dut, table)
    inject_read(dut, table)
    await env.post(ring, [job])
    await wait_for(lambda: timeline.waiting, dut)
    if kind == "fatal":
        dut.inject_wr_error_i.value = 1
        dut.inject_wr_addr_i.value = CPL_BASE[0]
        timeline.arm(RESULT_BASE, delay)
        env.sched.reply_job(env.sched.held.pop())
        await wait_for(lambda: timeline.r_last and timeline.responded(CPL_BASE[0]), dut)
        other = timeline.response_after(CPL_BASE[0])
    else:
        start = timeline.cycle
        timeline.release_at(start + delay)
        while timeline.cycle < start + 8:
            await RisingEdge(dut.clk_i)
        if kind == "abort":
            await env.write(ring_reg(ring, H["GSK_RING_CTRL"]),
                            ENABLE | H["GSK_RING_CTRL_ABORT_MASK"])
        else:
            await env.write(H["GSK_ENGINE_RESET"], H["GSK_ENGINE_RESET_START_MASK"])
        other = timeline.lite_w[-1]
        await wait_for(lambda: timeline.r_last, dut)
    await ClockCycles(dut.clk_i, 60)
    offset = timeline.read_end() - other
    await timeline.stop()
    dut.inject_rd_error_i.value = 0
    dut.inject_wr_error_i.value = 0
    log = await read_log(env)
    if kind != "fatal":
        records = await env.wait_records(ring, 1)
        withdrawn = H["GSK_ERR_JOB_ABORTED" if kind == "abort" else "GSK_ERR_ENGINE_RESET"]
        assert records[0].status in (withdrawn, H["GSK_ERR_TABLE_READ_ERROR"]), records
    return offset, log


@cocotb.test()
async def read_error_against_withdrawal(dut):
    """A table read error swept over a ring abort, a fatal stop and ENGINE_RESET.START: it is
    logged when its last beat comes well before them and not when it comes well after."""
    env = HostEnv(dut, seed=74)
    await env.start()
    for kind in ("abort", "reset", "fatal"):
        ring = 0 if kind == "fatal" else 1
        entry = host_entry("GSK_ERR_TABLE_READ_ERROR", ring, 1 if kind == "fatal" else 0,
                           TABLE_BASE + 0x240)
        outcomes = {}
        delays = range(4, 26) if kind == "fatal" else range(1, 19)
        for delay in delays:
            offset, log = await withdrawal_trial(env, kind, delay)
            reads = [e for e in log if e["code"] == H["GSK_ERR_TABLE_READ_ERROR"]]
            assert reads in ([], [entry]), (kind, offset, log)
            logged = bool(reads)
            outcomes[offset] = logged
            if offset < -4:
                assert logged, (kind, offset, log)
            if offset > 4:
                assert not logged, (kind, offset, log)
        dut._log.info("%s: read last beat minus the other request, in cycles, and logged: %s",
                      kind, sorted(outcomes.items()))
        assert min(outcomes) < -4 and max(outcomes) > 4, (kind, sorted(outcomes))
