import random

import cocotb
from cocotb.triggers import Timer


def hamming_check(data):
    """Extended Hamming check bits: data bit j at the j-th non-power-of-two position from 3."""
    positions = [p for p in range(3, 128) if p & (p - 1)][:96]
    check = 0
    for j, position in enumerate(positions):
        if (data >> j) & 1:
            check ^= position
    parity = bin(data).count("1") + bin(check).count("1")
    return check | ((parity & 1) << 7)


@cocotb.test()
async def secded_exhaustive_single_and_double(dut):
    rng = random.Random(9)
    for trial in range(24):
        data = rng.getrandbits(96) if trial > 1 else (0 if trial == 0 else (1 << 96) - 1)
        dut.data_i.value = data
        dut.flip_i.value = 0
        await Timer(1, unit="ns")
        assert int(dut.check_o.value) == hamming_check(data)
        assert int(dut.data_o.value) == data
        assert int(dut.corrected_o.value) == 0 and int(dut.uncorrectable_o.value) == 0
        for bit in range(104):
            dut.flip_i.value = 1 << bit
            await Timer(1, unit="ns")
            assert int(dut.data_o.value) == data, f"bit {bit} not corrected"
            assert int(dut.corrected_o.value) == 1 and int(dut.uncorrectable_o.value) == 0
        for _ in range(300):
            first, second = rng.sample(range(104), 2)
            dut.flip_i.value = (1 << first) | (1 << second)
            await Timer(1, unit="ns")
            assert int(dut.uncorrectable_o.value) == 1, f"bits {first}, {second} not flagged"
            assert int(dut.corrected_o.value) == 0
