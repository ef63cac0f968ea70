import numpy as np
import pytest
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

from gsk_model import coding, tables


def test_reliability_sequence():
    assert list(tables.RELIABILITY) == list(frozen_pos_table)
    assert sorted(tables.RELIABILITY) == list(range(1024))
    assert tables.RELIABILITY[:16] == (0, 1, 2, 4, 8, 16, 32, 3, 5, 64, 9, 6, 17, 10, 18, 128)
    assert tables.RELIABILITY[-4:] == (1019, 1021, 1022, 1023)


@pytest.mark.parametrize("n", [32, 64, 128, 256, 512, 1024])
def test_information_sets_without_prefreezing(n):
    for k in range(1, n, max(1, n // 37)):
        _, info = generate_5g_ranking(k, n)
        ours = sorted(int(q) for q in coding.reliability_order(n)[n - k:])
        assert ours == list(info)


@pytest.mark.parametrize("a,e,n_max", [(40, 864, 9), (100, 1728, 9), (140, 1728, 10)])
def test_dci_code_repetition_matches_py3gpp(a, e, n_max):
    code = coding.dci_code(a, e, n_max)
    assert code.mode == coding.REPEAT and code.n == 1 << n_max
    _, info = generate_5g_ranking(a + 24, code.n)
    assert list(code.info_positions) == list(info)


def test_input_interleaver():
    assert len(tables.INPUT_INTERLEAVER) == 164
    for k in range(1, 165):
        assert list(coding.input_interleaver(k)) == list(polar_precode_interleave(k))


def test_subblock_pattern():
    assert tables.SUBBLOCK_PATTERN == (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                                       12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29,
                                       30, 31)
    for n in (32, 64, 128, 256, 512, 1024):
        assert list(coding.subblock_indices(n)) == list(subblock_interleaving(np.arange(n)))
