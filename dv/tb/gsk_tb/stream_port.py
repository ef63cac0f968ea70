from cocotb.triggers import RisingEdge

from .monitor import AxilMonitor, CycleMonitor

LLR_PER_BEAT = 16
BEATS_PER_CCE = 7
LAST_KEEP = 0x0FFF
FULL_KEEP = 0xFFFF


def stream_user(region, cce, tag):
    return region | cce << 2 | (tag & 0xF) << 10


def cce_beats(region, cce, tag, llrs, keep_fault=None, beats=BEATS_PER_CCE):
    """Beats of one CCE as dicts (data, keep, user, last, idle).

    keep_fault puts tkeep 0x7FFF on that beat (0-based). A beats count other than 7 cuts
    the CCE short or repeats its first beats, with tlast on the final one.
    """
    values = [int(v) & 0xFF for v in llrs]
    out = []
    for index in range(beats):
        chunk = values[(index % BEATS_PER_CCE) * LLR_PER_BEAT:][:LLR_PER_BEAT]
        data = sum(value << (8 * lane) for lane, value in enumerate(chunk))
        keep = LAST_KEEP if len(chunk) < LLR_PER_BEAT else FULL_KEEP
        if index == keep_fault:
            keep = 0x7FFF
        out.append(dict(data=data, keep=keep, user=stream_user(region, cce, tag),
                        last=int(index == beats - 1), idle=0))
    return out


# PORT TRACE
class PortTrace(CycleMonitor):
    """Cycle-by-cycle record of the LLR port, and timed register accesses."""

    def __init__(self, bench):
        self.ready = {}  # cycle -> tready
        self.valid = {}  # cycle -> tvalid
        self.reset_low = set()
        self.axil = AxilMonitor(bench)
        self.read = self.axil.read
        self.write = self.axil.write
        super().__init__(bench)

    def sample(self, cycle):
        dut = self.dut
        self.ready[cycle] = int(dut.s_axis_llr_tready.value)
        self.valid[cycle] = int(dut.s_axis_llr_tvalid.value)
        if not int(dut.rst_ni.value):
            self.reset_low.add(cycle)

    def ready_cycles(self, first, last):
        """tready of every cycle from first to last, both included."""
        return [self.ready.get(cycle) for cycle in range(first, last + 1)]

    def first_ready(self, after, value=1):
        """First cycle after the given one with tready at value, None if not seen yet."""
        return next((cycle for cycle in sorted(self.ready)
                     if cycle > after and self.ready[cycle] == value), None)


# CYCLE-EXACT BEATS
class BeatDriver:
    """Drives s_axis_llr beat by beat with a set number of idle cycles before each beat.

    The bench's AxiStreamSource stops driving the port once its queue is empty, so this
    driver may be used between its frames, never during them.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.busy = False
        self.stopped = False

    def _idle(self):
        self.dut.s_axis_llr_tvalid.value = 0
        self.dut.s_axis_llr_tlast.value = 0

    def _offer(self, beat):
        dut = self.dut
        dut.s_axis_llr_tdata.value = beat["data"]
        dut.s_axis_llr_tkeep.value = beat["keep"]
        dut.s_axis_llr_tuser.value = beat["user"]
        dut.s_axis_llr_tlast.value = beat["last"]
        dut.s_axis_llr_tvalid.value = 1

    def stop(self):
        """Withdraws the offered beat at once and ends the current send (a demapper reset)."""
        self.stopped = True
        self._idle()

    async def send(self, beats, limit=200_000):
        """Offers each beat after its idle cycles and holds it until it is taken. Returns the
        number of beats taken, which is short of the list when a beat waits longer than
        limit cycles (it is then left offered) or when stop() is called."""
        dut = self.dut
        if self.busy or not self.bench.llr.idle():
            raise RuntimeError("the LLR port is driven by another source")
        self.busy = True
        self.stopped = False
        taken = 0
        try:
            await RisingEdge(dut.clk_i)
            for beat in beats:
                if beat.get("idle", 0):
                    self._idle()
                    for _ in range(beat["idle"]):
                        await RisingEdge(dut.clk_i)
                        if self.stopped:
                            return taken
                if self.stopped:
                    return taken
                self._offer(beat)
                for _ in range(limit):
                    await RisingEdge(dut.clk_i)
                    if self.stopped:
                        return taken
                    if int(dut.s_axis_llr_tready.value) and int(dut.s_axis_llr_tvalid.value) \
                            and int(dut.rst_ni.value):
                        break
                    # The stream source writes tvalid low when it restarts after a reset,
                    # so the beat is written again every cycle.
                    self._offer(beat)
                else:
                    return taken
                taken += 1
            self._idle()
            return taken
        finally:
            self.busy = False
