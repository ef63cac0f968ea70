import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

OFFSET_MASK = 0xFFC  # register offset of an s_axil address


def handshake(dut, channel):
    """Valid and ready both high on the channel (s_axil_aw, m_axi_r, s_axis_llr_t)."""
    return bool(int(getattr(dut, f"{channel}valid").value)
                and int(getattr(dut, f"{channel}ready").value))


class CycleMonitor:
    """Samples the ports once a cycle, stamped with TopBench.cycle.

    sample(cycle) runs in the read-only phase after falling edge cycle, so a handshake seen
    there completes at rising edge cycle.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            self.sample(self.bench.cycle)

    def sample(self, cycle):
        raise NotImplementedError


class AxilMonitor(CycleMonitor):
    """Register reads, writes and write responses on s_axil.

    A write is stamped with the later of its AW and W handshakes, which pair in order. An AW
    or W left without its partner when rst_ni is asserted is dropped, as the host interface
    drops it.
    """

    def __init__(self, bench):
        self.reads = []  # (cycle, address) of AR handshakes
        self.writes = []  # (cycle, address, data) of writes with both handshakes done
        self.responses = []  # cycles of B handshakes
        self._addresses = []
        self._data = []
        super().__init__(bench)

    def sample(self, cycle):
        dut = self.dut
        if not int(dut.rst_ni.value):
            self._addresses.clear()
            self._data.clear()
        if handshake(dut, "s_axil_ar"):
            self.reads.append((cycle, int(dut.s_axil_araddr.value)))
        if handshake(dut, "s_axil_aw"):
            self._addresses.append((cycle, int(dut.s_axil_awaddr.value)))
        if handshake(dut, "s_axil_w"):
            self._data.append((cycle, int(dut.s_axil_wdata.value)))
        while self._addresses and self._data:
            taken, address = self._addresses.pop(0)
            written, data = self._data.pop(0)
            self.writes.append((max(taken, written), address, data))
        if handshake(dut, "s_axil_b"):
            self.responses.append(cycle)

    # LOOKUPS
    def last_write(self):
        """Cycle of the latest write."""
        return self.writes[-1][0]

    def write_at(self, offset, since=0):
        """Cycle of the first write to the register offset in or after cycle since."""
        return next((cycle for cycle, address, _ in self.writes
                     if cycle >= since and address & OFFSET_MASK == offset), None)

    # TIMED ACCESSES
    async def read(self, name, **where):
        """Register read; returns (cycle of its AR handshake, value)."""
        bench = self.bench
        offset = bench.map.offset(name, **where)
        start = len(self.reads)
        value = await bench.regs.read(name, **where)
        cycle = next(c for c, a in self.reads[start:] if a & OFFSET_MASK == offset)
        return cycle, value

    async def write(self, name, value, **where):
        """Register write; returns (cycle in which its AW and W handshakes are both done,
        cycle of its B handshake). The write is taken at an edge between the two."""
        bench = self.bench
        offset = bench.map.offset(name, **where)
        start, start_response = len(self.writes), len(self.responses)
        await bench.regs.write(name, value, **where)
        cycle = next(c for c, a, _ in self.writes[start:] if a & OFFSET_MASK == offset)
        return cycle, self.responses[start_response]
