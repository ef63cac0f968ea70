import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

BEAT_BYTES = 16
MEM_BASE = 0x10000
MEM_SIZE = 0x40000
SLVERR = 2
DECERR = 3


def sig(dut, name):
    return getattr(dut, name)


class AxiSubordinate:
    """Memory subordinate that interleaves read data across IDs and injects error responses."""

    def __init__(self, dut, rng, ready_prob=0.7, latency=(0, 12), interleave=True):
        self.dut = dut
        self.rng = rng
        self.mem = bytearray(MEM_SIZE)
        self.ready_prob = ready_prob
        self.latency = latency
        self.interleave = interleave
        self.error_ranges = []  # (start, end, resp)
        self.reads = []  # bursts in arrival order: dict id, addr, beats, sent, due
        self.writes = []  # accepted AW waiting for data
        self.pending_b = []  # (due, id, resp)
        self.r_current = None
        self.b_current = None
        self.cycle = 0
        self.max_outstanding = 0
        self.max_ids = 0
        self.ar_log = []
        self.aw_log = []
        self.interleaved_beats = 0
        self.last_r_id = None
        self.orphan_beats = 0
        self.hold_reads = False

    def resp_for(self, addr):
        for start, end, resp in self.error_ranges:
            if start <= addr < end:
                return resp
        return 0

    def check_burst(self, kind, addr, length, size, burst):
        beats = length + 1
        assert size == 4, f"{kind} size {size}"
        assert burst == 1, f"{kind} burst type {burst}"
        assert beats <= 16, f"{kind} of {beats} beats"
        assert addr % BEAT_BYTES == 0
        assert (addr & 0xFFF) + beats * BEAT_BYTES <= 0x1000, f"{kind} at {addr:#x} crosses 4 KiB"

    async def run(self):
        dut = self.dut
        dut.m_axi_arready.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_bvalid.value = 0
        while True:
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            self.drive()

    def sample(self):
        dut = self.dut
        if int(dut.rst_ni.value) == 0:
            # The subordinate is reset with the block, so nothing in flight survives.
            self.reads.clear()
            self.writes.clear()
            self.pending_b.clear()
            self.r_current = None
            self.b_current = None
            return
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            addr = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value)
            self.check_burst("AR", addr, length, int(dut.m_axi_arsize.value),
                             int(dut.m_axi_arburst.value))
            delay = self.rng.randint(*self.latency)
            burst = dict(id=int(dut.m_axi_arid.value), addr=addr, beats=length + 1, sent=0,
                         due=self.cycle + delay)
            self.reads.append(burst)
            self.ar_log.append(burst.copy())
            self.max_outstanding = max(self.max_outstanding, len(self.reads))
            self.max_ids = max(self.max_ids, len({b["id"] for b in self.reads}))
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            burst = self.r_current
            burst["sent"] += 1
            if self.last_r_id is not None and self.last_r_id != burst["id"]:
                self.interleaved_beats += 1
            self.last_r_id = burst["id"]
            if burst["sent"] == burst["beats"]:
                self.reads.remove(burst)
            self.r_current = None
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            addr = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value)
            self.check_burst("AW", addr, length, int(dut.m_axi_awsize.value),
                             int(dut.m_axi_awburst.value))
            burst = dict(id=int(dut.m_axi_awid.value), addr=addr, beats=length + 1, got=0, resp=0)
            self.writes.append(burst)
            self.aw_log.append(burst.copy())
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            assert self.writes, "W beat before its AW"
            burst = self.writes[0]
            addr = burst["addr"] + burst["got"] * BEAT_BYTES
            data = int(dut.m_axi_wdata.value).to_bytes(BEAT_BYTES, "little")
            strb = int(dut.m_axi_wstrb.value)
            resp = self.resp_for(addr)
            burst["resp"] = max(burst["resp"], resp)
            if resp == 0:
                offset = addr - MEM_BASE
                for lane in range(BEAT_BYTES):
                    if (strb >> lane) & 1:
                        self.mem[offset + lane] = data[lane]
            burst["got"] += 1
            last = int(dut.m_axi_wlast.value)
            assert last == (burst["got"] == burst["beats"]), "WLAST misplaced"
            if last:
                self.writes.pop(0)
                due = self.cycle + self.rng.randint(*self.latency)
                self.pending_b.append((due, burst["id"], burst["resp"]))
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            self.b_current = None

    def drive(self):
        dut = self.dut
        rng = self.rng
        if int(dut.rst_ni.value) == 0:
            dut.m_axi_rvalid.value = 0
            dut.m_axi_bvalid.value = 0
            return
        dut.m_axi_arready.value = int(rng.random() < self.ready_prob)
        dut.m_axi_awready.value = int(rng.random() < self.ready_prob)
        dut.m_axi_wready.value = int(rng.random() < self.ready_prob)
        if self.r_current is None and not self.hold_reads:
            heads = {}
            for burst in self.reads:
                if burst["id"] not in heads:
                    heads[burst["id"]] = burst
            ready = [b for b in heads.values() if b["due"] <= self.cycle]
            if ready and rng.random() < self.ready_prob:
                if not self.interleave:
                    ready = [heads[self.reads[0]["id"]]] if heads[self.reads[0]["id"]] in ready else []
                if ready:
                    self.r_current = rng.choice(ready)
        if self.r_current is not None:
            burst = self.r_current
            addr = burst["addr"] + burst["sent"] * BEAT_BYTES
            resp = self.resp_for(addr)
            offset = addr - MEM_BASE
            data = bytes(BEAT_BYTES) if resp else bytes(self.mem[offset:offset + BEAT_BYTES])
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = burst["id"]
            dut.m_axi_rdata.value = int.from_bytes(data, "little")
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(burst["sent"] + 1 == burst["beats"])
        else:
            dut.m_axi_rvalid.value = 0
        if self.b_current is None and self.pending_b and self.pending_b[0][0] <= self.cycle:
            self.b_current = self.pending_b.pop(0)
        if self.b_current is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.b_current[1]
            dut.m_axi_bresp.value = self.b_current[2]
        else:
            dut.m_axi_bvalid.value = 0


class Client:
    """One DMA client: command queues, a read-data sink and a write-data source."""

    def __init__(self, dut, index, rng, ready_prob=0.8):
        self.dut = dut
        self.prefix = f"c{index}_"
        self.rng = rng
        self.ready_prob = ready_prob
        self.rd_cmds = []
        self.wr_cmds = []
        self.wr_beats = []
        self.rd_data = {}  # tag -> list of (data, last, error)
        self.rd_log = []
        self.wr_rsps = []
        self.sink_enable = True
        self.rd_cmd_driving = False

    def s(self, name):
        return getattr(self.dut, self.prefix + name)

    def start(self):
        for name in ("rd_cmd_valid", "wr_cmd_valid", "wr_data_valid", "orphan"):
            self.s(name).value = 0
        self.s("rd_data_ready").value = 0
        self.s("wr_rsp_ready").value = 0
        cocotb.start_soon(self.run())

    def read(self, addr, beats, tag):
        self.rd_cmds.append((addr, beats, tag))

    def write(self, addr, payload, tag):
        beats = len(payload) // BEAT_BYTES
        self.wr_cmds.append((addr, beats, tag))
        for i in range(beats):
            chunk = payload[i * BEAT_BYTES:(i + 1) * BEAT_BYTES]
            self.wr_beats.append((int.from_bytes(chunk, "little"), int(i == beats - 1)))

    async def run(self):
        rng = self.rng
        while True:
            await ReadOnly()
            if int(self.dut.rst_ni.value):
                if int(self.s("rd_cmd_valid").value) and int(self.s("rd_cmd_ready").value):
                    self.rd_cmds.pop(0)
                    self.rd_cmd_driving = False
                if int(self.s("wr_cmd_valid").value) and int(self.s("wr_cmd_ready").value):
                    self.wr_cmds.pop(0)
                if int(self.s("wr_data_valid").value) and int(self.s("wr_data_ready").value):
                    self.wr_beats.pop(0)
                if int(self.s("rd_data_valid").value) and int(self.s("rd_data_ready").value):
                    tag = int(self.s("rd_data_tag").value)
                    beat = (int(self.s("rd_data_data").value), int(self.s("rd_data_last").value),
                            int(self.s("rd_data_error").value))
                    self.rd_data.setdefault(tag, []).append(beat)
                    self.rd_log.append((tag,) + beat)
                if int(self.s("wr_rsp_valid").value) and int(self.s("wr_rsp_ready").value):
                    self.wr_rsps.append((int(self.s("wr_rsp_tag").value),
                                         int(self.s("wr_rsp_error").value)))
            await RisingEdge(self.dut.clk_i)
            if not self.rd_cmds:
                self.rd_cmd_driving = False
            elif not self.rd_cmd_driving and rng.random() < 0.8:
                addr, beats, tag = self.rd_cmds[0]
                self.s("rd_cmd_addr").value = addr
                self.s("rd_cmd_beats").value = beats
                self.s("rd_cmd_tag").value = tag
                self.rd_cmd_driving = True
            self.s("rd_cmd_valid").value = int(self.rd_cmd_driving)
            if self.wr_cmds:
                addr, beats, tag = self.wr_cmds[0]
                self.s("wr_cmd_addr").value = addr
                self.s("wr_cmd_beats").value = beats
                self.s("wr_cmd_tag").value = tag
                self.s("wr_cmd_valid").value = 1
            else:
                self.s("wr_cmd_valid").value = 0
            if self.wr_beats and (rng.random() < 0.8 or int(self.s("wr_data_valid").value)):
                data, last = self.wr_beats[0]
                self.s("wr_data_data").value = data
                self.s("wr_data_strb").value = 0xFFFF
                self.s("wr_data_last").value = last
                self.s("wr_data_valid").value = 1
            else:
                self.s("wr_data_valid").value = 0
            self.s("rd_data_ready").value = int(self.sink_enable and rng.random() < self.ready_prob)
            self.s("wr_rsp_ready").value = int(rng.random() < self.ready_prob)


async def setup(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    clients = [Client(dut, c, random.Random(seed * 10 + c)) for c in range(2)]
    for client in clients:
        client.start()
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    return rng, clients


def beats_of(mem_bytes, addr, beats):
    offset = addr - MEM_BASE
    return [int.from_bytes(mem_bytes[offset + i * 16:offset + (i + 1) * 16], "little")
            for i in range(beats)]


async def wait_for(dut, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"timeout waiting for {what}")


def random_request(rng, tail_bias=True):
    beats = rng.choice([1, 2, 15, 16, 17, 31, 33, 64, 100, 255, 256]) if rng.random() < 0.5 \
        else rng.randint(1, 256)
    if tail_bias and rng.random() < 0.6:
        page = rng.randrange(MEM_BASE // 0x1000, (MEM_BASE + MEM_SIZE) // 0x1000 - 5)
        addr = page * 0x1000 + 0x1000 - BEAT_BYTES * rng.randint(1, 20)
    else:
        addr = MEM_BASE + BEAT_BYTES * rng.randrange(0, (MEM_SIZE - 0x1000 * 5) // BEAT_BYTES)
    return addr, beats


def check_read(client, tag, expected, error=0):
    got = client.rd_data.get(tag, [])
    assert len(got) == len(expected), f"tag {tag}: {len(got)} beats for {len(expected)}"
    for i, (data, last, err) in enumerate(got):
        assert data == expected[i], f"tag {tag} beat {i}: data mismatch"
        assert last == int(i == len(expected) - 1), f"tag {tag} beat {i}: last {last}"
    if error:
        assert got[-1][2] == 1, f"tag {tag}: no error on the last beat"
    else:
        assert all(err == 0 for _, _, err in got), f"tag {tag}: unexpected error"


@cocotb.test()
async def axi_ram_boundary_split(dut):
    """Writes then reads through cocotbext-axi AxiRam, with pauses, across 4 KiB pages."""
    rng, clients = await setup(dut, 101)
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni, reset_active_level=False,
                 size=MEM_BASE + MEM_SIZE)

    def pause(p):
        while True:
            yield rng.random() < p

    ram.write_if.aw_channel.set_pause_generator(pause(0.3))
    ram.write_if.w_channel.set_pause_generator(pause(0.3))
    ram.write_if.b_channel.set_pause_generator(pause(0.3))
    ram.read_if.ar_channel.set_pause_generator(pause(0.3))
    ram.read_if.r_channel.set_pause_generator(pause(0.3))
    ar_bursts = []
    aw_bursts = []

    async def monitor():
        while True:
            await ReadOnly()
            for kind, log in (("ar", ar_bursts), ("aw", aw_bursts)):
                if int(getattr(dut, f"m_axi_{kind}valid").value) and \
                        int(getattr(dut, f"m_axi_{kind}ready").value):
                    log.append((int(getattr(dut, f"m_axi_{kind}addr").value),
                                int(getattr(dut, f"m_axi_{kind}len").value)))
            await RisingEdge(dut.clk_i)

    cocotb.start_soon(monitor())
    shadow = bytearray(MEM_SIZE)
    requests = []
    used = set()
    for tag in range(12):
        client = clients[tag % 2]
        while True:
            addr, beats = random_request(rng)
            span = set(range((addr - MEM_BASE) // 16, (addr - MEM_BASE) // 16 + beats))
            if not span & used:
                used |= span
                break
        payload = bytes(rng.getrandbits(8) for _ in range(beats * 16))
        shadow[addr - MEM_BASE:addr - MEM_BASE + len(payload)] = payload
        client.write(addr, payload, tag)
        requests.append((client, addr, beats, tag))
    await wait_for(dut, lambda: all(len(c.wr_rsps) == 6 for c in clients), 40000, "write responses")
    for client in clients:
        assert sorted(client.wr_rsps) == sorted((t, 0) for c, _, _, t in requests if c is client)
    for client, addr, beats, tag in requests:
        assert ram.read(addr, beats * 16) == shadow[addr - MEM_BASE:addr - MEM_BASE + beats * 16]
        client.read(addr, beats, tag)
    await wait_for(dut, lambda: all(
        sum(len(v) for v in c.rd_data.values()) == sum(b for cc, _, b, _ in requests if cc is c)
        for c in clients), 60000, "read data")
    for client, addr, beats, tag in requests:
        check_read(client, tag, beats_of(shadow, addr, beats))
    crossing = sum(1 for a, b in [(r[1], r[2]) for r in requests]
                   if (a & 0xFFF) + b * 16 > 0x1000)
    assert crossing >= 4, "too few requests crossed a 4 KiB boundary"
    for addr, length in ar_bursts + aw_bursts:
        assert length < 16 and (addr & 0xFFF) + (length + 1) * 16 <= 0x1000
    total_beats = sum(r[2] for r in requests)
    assert sum(l + 1 for _, l in ar_bursts) == total_beats
    assert sum(l + 1 for _, l in aw_bursts) == total_beats


@cocotb.test()
async def eight_outstanding_interleaved(dut):
    """Eight reads in flight on distinct IDs, beats interleaved and reordered across IDs."""
    rng, clients = await setup(dut, 202)
    sub = AxiSubordinate(dut, rng, ready_prob=0.9, latency=(40, 80), interleave=True)
    sub.mem[:] = bytes(rng.getrandbits(8) for _ in range(MEM_SIZE))
    cocotb.start_soon(sub.run())
    expected = []
    for tag in range(16):
        client = clients[tag % 2]
        if tag < 8:
            # Single-burst requests first, so all eight IDs can be in flight at once.
            addr = MEM_BASE + 0x1000 * tag
            beats = rng.choice([1, 3, 16])
        else:
            addr, beats = random_request(rng)
            beats = rng.choice([1, 3, 16, 20, 40])
        client.read(addr, beats, tag)
        expected.append((client, addr, beats, tag))
    await wait_for(dut, lambda: all(
        sum(len(v) for v in c.rd_data.values()) == sum(b for cc, _, b, _ in expected if cc is c)
        for c in clients), 60000, "read data")
    for client, addr, beats, tag in expected:
        check_read(client, tag, beats_of(sub.mem, addr, beats))
    assert sub.max_ids == 8, f"at most {sub.max_ids} IDs in flight"
    assert sub.max_outstanding == 8, f"at most {sub.max_outstanding} bursts in flight"
    assert sub.interleaved_beats > 20, "read data was hardly interleaved"
    for client in clients:
        tags_seen = [t for t, *_ in client.rd_log]
        switches = sum(1 for a, b in zip(tags_seen, tags_seen[1:]) if a != b)
        assert switches > len({t for t in tags_seen}), "client saw no interleaving"


@cocotb.test()
async def error_responses(dut):
    """SLVERR and DECERR on one burst of a multi-burst request mark only that request."""
    rng, clients = await setup(dut, 303)
    sub = AxiSubordinate(dut, rng, ready_prob=0.6, latency=(0, 10))
    sub.mem[:] = bytes(rng.getrandbits(8) for _ in range(MEM_SIZE))
    bad_write = MEM_BASE + 0x3000 + 0x100
    bad_read = MEM_BASE + 0x8000 + 0x200
    sub.error_ranges = [(bad_write, bad_write + 16, SLVERR), (bad_read, bad_read + 16, DECERR)]
    cocotb.start_soon(sub.run())
    writes = [
        (clients[0], MEM_BASE + 0x3000, 64, 1, 1),
        (clients[0], MEM_BASE + 0x5000, 40, 2, 0),
        (clients[1], MEM_BASE + 0x3000 + 0x100, 1, 3, 1),
        (clients[1], MEM_BASE + 0x6000, 17, 4, 0),
    ]
    for client, addr, beats, tag, _ in writes:
        client.write(addr, bytes(rng.getrandbits(8) for _ in range(beats * 16)), tag)
    await wait_for(dut, lambda: len(clients[0].wr_rsps) == 2 and len(clients[1].wr_rsps) == 2,
                   20000, "write responses")
    for client, addr, beats, tag, error in writes:
        assert (tag, error) in client.wr_rsps, f"write tag {tag}: {client.wr_rsps}"
    assert clients[0].wr_rsps == [(1, 1), (2, 0)]
    reads = [
        (clients[0], MEM_BASE + 0x8000, 48, 5, 1),
        (clients[0], MEM_BASE + 0x9000, 48, 6, 0),
        (clients[1], MEM_BASE + 0x8000 + 0x1F0, 2, 7, 1),
        (clients[1], MEM_BASE + 0xA000, 5, 8, 0),
    ]
    for client, addr, beats, tag, _ in reads:
        client.read(addr, beats, tag)
    await wait_for(dut, lambda: sum(len(v) for c in clients for v in c.rd_data.values()) == 103,
                   20000, "read data")
    for client, addr, beats, tag, error in reads:
        got = client.rd_data[tag]
        assert len(got) == beats
        assert got[-1][1] == 1 and got[-1][2] == error, f"read tag {tag}: last {got[-1][1:]}"
        bad_beat = (bad_read - addr) // 16
        for i, (data, last, err) in enumerate(got):
            if error and i >= bad_beat:
                assert err == 1, f"read tag {tag} beat {i}: error not sticky"
            elif not error:
                assert err == 0
                assert data == beats_of(sub.mem, addr, beats)[i]


@cocotb.test()
async def orphaned_reads(dut):
    """Orphaned reads drain from AXI and never reach the client's next request."""
    rng, clients = await setup(dut, 404)
    sub = AxiSubordinate(dut, rng, ready_prob=0.8, latency=(30, 60))
    sub.mem[:] = bytes(rng.getrandbits(8) for _ in range(MEM_SIZE))
    cocotb.start_soon(sub.run())
    victim, other = clients
    for round_index in range(4):
        victim.rd_data.clear()
        other.rd_data.clear()
        victim.rd_log.clear()
        old = [(MEM_BASE + 0x1000 * (2 * k + round_index % 2) + 0x40, 100, 3) for k in range(3)]
        for addr, beats, tag in old:
            victim.read(addr, beats, tag)
        other.read(MEM_BASE + 0x20000, 64, 9)
        # Orphan once some of the victim's beats have been delivered and more are in flight.
        await wait_for(dut, lambda: len(victim.rd_log) >= 5 + 20 * round_index and not victim.rd_cmds,
                       20000, "first beats")
        victim.sink_enable = bool(round_index % 2)
        await RisingEdge(dut.clk_i)
        victim.s("orphan").value = 1
        victim.rd_cmds.clear()
        victim.rd_cmd_driving = False
        await ClockCycles(dut.clk_i, 1 + round_index)
        assert dut.m_axi_rvalid.value == 1 or sub.reads, "nothing left in flight to orphan"
        victim.s("orphan").value = 0
        victim.sink_enable = True
        delivered_before = len(victim.rd_log)
        victim.rd_data.clear()
        new_addr = MEM_BASE + 0x30000 + 0x800 * round_index
        victim.read(new_addr, 30, 3)
        await wait_for(dut, lambda: len(victim.rd_data.get(3, [])) >= 30 and len(other.rd_data.get(9, [])) == 64,
                       40000, "new request and the other client's data")
        await ClockCycles(dut.clk_i, 200)
        check_read(victim, 3, beats_of(sub.mem, new_addr, 30))
        check_read(other, 9, beats_of(sub.mem, MEM_BASE + 0x20000, 64))
        assert not sub.reads, "orphaned bursts were not drained"
        assert delivered_before < 300
    # Bursts not yet issued when the orphan arrives are never issued.
    issued = sum(b["beats"] for b in sub.ar_log)
    requested = 4 * (300 + 64 + 30)
    assert issued < requested, f"{issued} beats issued for {requested} requested"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and writes in flight, then a command waiting as reset ends."""
    rng, clients = await setup(dut, 505)
    sub = AxiSubordinate(dut, rng, ready_prob=0.7, latency=(5, 20))
    sub.mem[:] = bytes(rng.getrandbits(8) for _ in range(MEM_SIZE))
    cocotb.start_soon(sub.run())
    for tag in range(4):
        clients[0].read(MEM_BASE + 0x1000 * tag, 64, tag)
        clients[1].write(MEM_BASE + 0x8000 + 0x1000 * tag,
                         bytes(rng.getrandbits(8) for _ in range(64 * 16)), tag)
    await wait_for(dut, lambda: len(clients[0].rd_log) > 20 and sub.writes, 5000, "traffic")
    dut.rst_ni.value = 0
    for client in clients:
        client.rd_cmds.clear()
        client.wr_cmds.clear()
        client.wr_beats.clear()
        client.rd_cmd_driving = False
    readies = ["c0_rd_cmd_ready", "c1_rd_cmd_ready", "c0_wr_cmd_ready", "c1_wr_cmd_ready",
               "c0_wr_data_ready", "c1_wr_data_ready", "m_axi_rready", "m_axi_bready",
               "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "c0_rd_data_valid",
               "c1_wr_rsp_valid"]
    for _ in range(4):
        await ReadOnly()
        for name in readies:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk_i)
    # A read and a write are already valid in the cycle reset ends.
    dut.c0_rd_cmd_addr.value = MEM_BASE + 0x2FF0
    dut.c0_rd_cmd_beats.value = 3
    dut.c0_rd_cmd_tag.value = 7
    dut.c0_rd_cmd_valid.value = 1
    for client in clients:
        client.rd_data.clear()
        client.rd_log.clear()
        client.wr_rsps.clear()
    clients[0].rd_cmds.append((MEM_BASE + 0x2FF0, 3, 7))
    clients[0].rd_cmd_driving = True
    payload = bytes(rng.getrandbits(8) for _ in range(20 * 16))
    clients[1].write(MEM_BASE + 0x9FC0, payload, 9)
    dut.rst_ni.value = 1
    await ReadOnly()
    assert int(dut.c0_rd_cmd_ready.value) == 0, "command taken in the cycle reset ends"
    await wait_for(dut, lambda: len(clients[0].rd_data.get(7, [])) == 3 and clients[1].wr_rsps,
                   5000, "traffic after reset")
    await ClockCycles(dut.clk_i, 50)
    check_read(clients[0], 7, beats_of(sub.mem, MEM_BASE + 0x2FF0, 3))
    assert clients[1].wr_rsps == [(9, 0)]
    offset = 0x9FC0
    assert bytes(sub.mem[offset:offset + len(payload)]) == payload
    assert sum(len(v) for v in clients[0].rd_data.values()) == 3
