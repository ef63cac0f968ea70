import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CLOCK_PERIOD_NS = 2


class CycleCounter:
    """Counts rising edges of the clock from the start of the test."""

    def __init__(self, clock):
        self.value = 0
        self._task = cocotb.start_soon(self._run(clock))

    async def _run(self, clock):
        while True:
            await RisingEdge(clock)
            self.value += 1


def start_clock(dut, clock_name="clk_i"):
    """Clock starting low, so that the first rising edge follows the first input writes."""
    clock = getattr(dut, clock_name)
    cocotb.start_soon(Clock(clock, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
    return CycleCounter(clock)


async def reset(dut, cycles=5, reset_name="rst_ni", clock_name="clk_i"):
    """Active-low reset, asserted at a falling edge and released at a falling edge."""
    clock = getattr(dut, clock_name)
    rst = getattr(dut, reset_name)
    await FallingEdge(clock)
    rst.value = 0
    await ClockCycles(clock, cycles)
    await FallingEdge(clock)
    rst.value = 1
    await RisingEdge(clock)


async def power_on_reset(dut, reset_name="rst_ni", clock_name="clk_i"):
    """Clock low and reset high before the first evaluation, then a falling reset edge.

    Verilator starts the inputs from random values as well. A deposit would wait for the
    first evaluation, which could then take a clock edge from random state, so both inputs
    are written at once. Start this task from the build phase, which runs before that
    evaluation.
    """
    getattr(dut, clock_name).value = Immediate(0)
    rst = getattr(dut, reset_name)
    rst.value = Immediate(1)
    await Timer(100, unit="ps")
    rst.value = 0
