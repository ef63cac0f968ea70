import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

from gsk_model import crc


@pytest.mark.parametrize("length,name", [(6, "6"), (11, "11"), (24, "24C")])
def test_crc_against_py3gpp(length, name):
    rng = np.random.default_rng(length)
    for size in (1, 12, 19, 40, 140):
        bits = rng.integers(0, 2, size)
        expected = nrCRCEncode(bits, name)[size:, 0]
        assert list(crc.crc_bits(bits, length)) == list(expected)


def test_dci_crc_with_ones_and_rnti():
    rng = np.random.default_rng(7)
    for a in (12, 40, 57, 140):
        payload = rng.integers(0, 2, a)
        rnti = int(rng.integers(0, 1 << 16))
        expected = nrCRCEncode(np.concatenate([np.ones(24, int), payload]), "24C", mask=rnti)
        assert list(crc.dci_attach(payload, rnti)) == list(expected[24:, 0])


def test_rnti_lands_on_last_16_bits():
    payload = np.zeros(20, np.int8)
    plain = crc.dci_crc(payload, 0)
    masked = crc.dci_crc(payload, 0x8001)
    assert list(plain[:8]) == list(masked[:8])
    assert masked[8] != plain[8] and masked[23] != plain[23]
    assert list(masked[9:23]) == list(plain[9:23])


def test_check_rows_are_linear():
    rng = np.random.default_rng(3)
    for a in (12, 40, 140):
        rows, init = crc.dci_check_rows(a)
        for _ in range(20):
            payload = rng.integers(0, 2, a)
            state = init
            for i in np.flatnonzero(payload):
                state ^= int(rows[i])
            assert state == crc.crc_register(np.concatenate([np.ones(24, np.int8), payload]), 24)
