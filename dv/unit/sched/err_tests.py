import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from gsk_tb.clock import reset
from sched_env import value

WATCHDOG_CODE = 0x32
PARITY_CODE = 0x43


def unpack_log(word):
    """gsk_log_event_t of the host package: code, seq_valid, ring, seq, info (MSB first)."""
    return {"code": (word >> 50) & 0xFF, "seq_valid": (word >> 49) & 1, "ring": (word >> 48) & 1,
            "seq": (word >> 32) & 0xFFFF, "info": word & 0xFFFFFFFF}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.logs = []
        self.watchdogs = []
        self.injects = []
        self.dones = []
        self.flushes = []
        self.log_ready = lambda cycle: True
        for name in ("watchdog_enable_i", "watchdog_limit_i", "parity_arm_i", "parity_mask_i",
                     "abort_i", "isolate_i", "job_active_i", "job_tasks_i", "parity_valid_i",
                     "parity_core_i", "parity_job_i"):
            getattr(dut, name).value = 0
        dut.job_seq_i.value = sum((0x100 + j) << (16 * j) for j in range(4))
        dut.log_ready_i.value = 1

    async def run(self, cycles, stimulus=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            if stimulus:
                stimulus(self.cycle)
            ready = self.log_ready(self.cycle)
            self.dut.log_ready_i.value = int(ready)
            await ReadOnly()
            if value(self.dut.log_valid_o) and ready:
                self.logs.append((self.cycle, unpack_log(value(self.dut.log_o))))
            if value(self.dut.watchdog_o):
                self.watchdogs.append((self.cycle, value(self.dut.watchdog_o)))
            if value(self.dut.parity_inject_o):
                self.injects.append((self.cycle, value(self.dut.parity_inject_o)))
            if value(self.dut.parity_inject_done_o):
                self.dones.append(self.cycle)
            self.flushes.append(value(self.dut.flush_o))
            self.cycle += 1
        # Leave the read-only phase so the caller can drive inputs.
        await Timer(1, "ps")


async def setup(dut):
    assert len(dut.log_o) == 58, "log event layout changed"
    bench = Bench(dut)
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    await Timer(1, "ns")
    await reset(dut)
    return bench


@cocotb.test()
async def watchdog_counts_task_cycles(dut):
    """The watchdog fires once per job after LIMIT cycles with tasks held, and is logged."""
    bench = await setup(dut)
    limit = 40
    dut.watchdog_enable_i.value = 1
    dut.watchdog_limit_i.value = limit
    dut.job_active_i.value = 0b0110
    start = {}

    def stimulus(cycle):
        # Slot 1 holds tasks every cycle, slot 2 every other cycle.
        tasks = 0b0010 | (0b0100 if cycle % 2 == 0 else 0)
        dut.job_tasks_i.value = tasks
        start.setdefault("cycle", cycle)

    await bench.run(3 * limit, stimulus)
    fired = {slot: [c for c, mask in bench.watchdogs if (mask >> slot) & 1] for slot in range(4)}
    first = start["cycle"]
    assert len(fired[1]) == 1 and limit <= fired[1][0] - first <= limit + 3, fired
    assert len(fired[2]) == 1 and 2 * limit - 2 <= fired[2][0] - first <= 2 * limit + 3, fired
    assert not fired[0] and not fired[3], fired
    codes = [(e["code"], e["ring"], e["seq"], e["seq_valid"]) for _, e in bench.logs]
    assert codes == [(WATCHDOG_CODE, 0, 0x101, 1), (WATCHDOG_CODE, 1, 0x102, 1)], codes

    # A new job in the slot starts a fresh count, and the enable gates counting.
    dut.job_active_i.value = 0
    await bench.run(2)
    dut.watchdog_enable_i.value = 0
    dut.job_active_i.value = 0b0010
    dut.job_tasks_i.value = 0b0010
    count = len(bench.watchdogs)
    await bench.run(2 * limit)
    assert len(bench.watchdogs) == count, "watchdog counted while disabled"


@cocotb.test()
async def isolation_stops_watchdog(dut):
    """While the engine is isolated its jobs are gone, so nothing is counted or logged."""
    bench = await setup(dut)
    dut.watchdog_enable_i.value = 1
    dut.watchdog_limit_i.value = 10
    dut.job_active_i.value = 0b1111
    dut.job_tasks_i.value = 0b1111
    dut.isolate_i.value = 1
    dut.parity_valid_i.value = 1
    await bench.run(40)
    assert not bench.watchdogs and not bench.logs, (bench.watchdogs, bench.logs)


@cocotb.test()
async def parity_events_logged(dut):
    """Parity events are logged with the core in INFO, held while the log is not ready."""
    bench = await setup(dut)
    bench.log_ready = lambda cycle: cycle % 5 == 4

    def stimulus(cycle):
        dut.parity_valid_i.value = int(cycle in (3, 4))
        dut.parity_core_i.value = 1 if cycle == 3 else 0
        dut.parity_job_i.value = 3 if cycle == 3 else 0

    await bench.run(40, stimulus)
    events = sorted((e["info"], e["ring"], e["seq"]) for _, e in bench.logs)
    assert all(e["code"] == PARITY_CODE for _, e in bench.logs), bench.logs
    assert events == [(0, 0, 0x100), (1, 1, 0x103)], events


@cocotb.test()
async def parity_injection_once(dut):
    """ARM gives one injection pulse on the masked cores and one done pulse."""
    bench = await setup(dut)

    def stimulus(cycle):
        dut.parity_arm_i.value = int(5 <= cycle < 9)
        dut.parity_mask_i.value = 0b10

    await bench.run(20, stimulus)
    assert [mask for _, mask in bench.injects] == [0b10], bench.injects
    assert len(bench.dones) == 1, bench.dones


@cocotb.test()
async def flush_follows_abort(dut):
    """The flush to the scheduler follows the ring's abort one cycle later."""
    bench = await setup(dut)

    def stimulus(cycle):
        dut.abort_i.value = 0b10 if 4 <= cycle < 10 else 0

    await bench.run(16, stimulus)
    assert [i for i, f in enumerate(bench.flushes) if f] == list(range(5, 11)), bench.flushes
    assert all(f in (0, 0b10) for f in bench.flushes)


@cocotb.test()
async def watchdog_fires_at_limit(dut):
    """A job that has held tasks for exactly LIMIT cycles has reached the limit and fires."""
    bench = await setup(dut)
    limit = 16
    dut.watchdog_enable_i.value = 1
    dut.watchdog_limit_i.value = limit
    dut.job_active_i.value = 0b0011

    def stimulus(cycle):
        # Slot 0 holds tasks for LIMIT cycles, slot 1 for one cycle fewer, and both jobs stay.
        dut.job_tasks_i.value = int(cycle < limit) | (int(cycle < limit - 1) << 1)

    await bench.run(4 * limit, stimulus)
    fired = {slot: [c for c, mask in bench.watchdogs if (mask >> slot) & 1] for slot in range(4)}
    assert len(fired[0]) == 1, fired
    assert not fired[1] and not fired[2] and not fired[3], fired
    codes = [(e["code"], e["ring"], e["seq"], e["seq_valid"]) for _, e in bench.logs]
    assert codes == [(WATCHDOG_CODE, 0, 0x100, 1)], codes
