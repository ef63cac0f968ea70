import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

from gsk_model import coding, stimulus


@pytest.mark.parametrize("a,e,n_max", [(12, 864, 9), (40, 864, 9), (57, 1728, 9),
                                       (140, 1728, 9), (100, 1728, 10)])
def test_dci_encode_against_py3gpp(a, e, n_max):
    rng = np.random.default_rng(a + e)
    for _ in range(3):
        payload = rng.integers(0, 2, a)
        rnti = int(rng.integers(0, 1 << 16))
        ours = coding.dci_encode(payload, rnti, e, n_max)
        theirs = stimulus.py3gpp_dci_encode(payload, rnti, e, n_max)
        assert list(ours) == list(theirs)


def test_py3gpp_chain_refuses_what_it_cannot_do():
    with pytest.raises(ValueError):
        stimulus.py3gpp_dci_encode(np.zeros(40, int), 0, 432)


@pytest.mark.parametrize("k,e,n_max,n_log2", [
    (64, 432, 9, 9), (64, 108, 9, 7), (64, 216, 9, 8), (64, 864, 9, 9), (64, 1728, 9, 9),
    (124, 1728, 10, 10), (36, 140, 9, 7), (36, 150, 9, 8), (28, 32, 9, 5), (18, 20, 10, 5),
    (1000, 8192, 10, 10)])
def test_code_length(k, e, n_max, n_log2):
    assert coding.select_n_log2(k, e, n_max) == n_log2


def test_modes():
    assert coding.rm_mode(64, 432, 512) == coding.PUNCTURE
    assert coding.rm_mode(64, 108, 128) == coding.SHORTEN
    assert coding.rm_mode(64, 864, 512) == coding.REPEAT
    assert coding.rm_mode(28, 64, 128) == coding.PUNCTURE  # K/E = 7/16 exactly
    assert coding.rm_mode(29, 64, 128) == coding.SHORTEN


def test_rate_recovery_repetition_against_py3gpp():
    rng = np.random.default_rng(1)
    code = coding.dci_code(40, 864)
    llrs = rng.integers(-15, 16, 864)
    ours = coding.rate_recover(llrs, code)
    theirs = nrRateRecoverPolar(llrs.astype(float), code.k, code.n, discardRepetition=False)
    assert list(ours) == list(theirs.astype(int))


def test_repetition_saturates_in_order():
    code = coding.dci_code(40, 1728)  # N = 512, positions 0..191 get four copies
    llrs = np.zeros(1728, dtype=np.int64)
    for copy, value in enumerate((31, 31, 31, -31)):
        llrs[copy * 512] = value
    y_index = coding.subblock_indices(512)[0]
    recovered = coding.rate_recover(llrs, code)
    assert recovered[y_index] == 32  # 62, then 63 saturated, then 32, not 62
    llrs[3 * 512] = 0
    assert coding.rate_recover(llrs, code)[y_index] == 63


def test_puncturing_and_shortening_fill():
    for a, e, mode in ((40, 432, coding.PUNCTURE), (40, 108, coding.SHORTEN)):
        code = coding.dci_code(a, e)
        assert code.mode == mode
        recovered = coding.rate_recover(np.full(e, 5), code)
        missing = coding.subblock_indices(code.n)[:code.n - e] if mode == coding.PUNCTURE \
            else coding.subblock_indices(code.n)[e:]
        fill = 0 if mode == coding.PUNCTURE else 63
        assert set(recovered[missing]) == {fill}
        assert (recovered == 5).sum() == e


def test_prefrozen_positions_are_frozen():
    for a, e in ((40, 432), (40, 216), (40, 108), (60, 216), (12, 108)):
        code = coding.dci_code(a, e)
        j = coding.subblock_indices(code.n)
        if code.mode == coding.PUNCTURE:
            lost = set(int(x) for x in j[:code.n - code.e])
            assert lost <= set(code.prefrozen)
            if 4 * e >= 3 * code.n:
                bound = -(-(3 * code.n - 2 * e) // 4)
            else:
                bound = -(-(9 * code.n - 4 * e) // 16)
            assert set(range(bound)) <= set(code.prefrozen)
        else:
            assert set(int(x) for x in j[e:]) == set(code.prefrozen)
        assert not set(code.info_positions) & set(code.prefrozen)
        assert len(code.info_positions) == a + 24


def test_target_code_positions():
    code = coding.dci_code(40, 432)
    assert code.n == 512 and code.mode == coding.PUNCTURE
    assert min(code.info_positions) == 247 and max(code.info_positions) == 511


def test_coded_bit_interleaver():
    assert list(coding.coded_bit_order(6)) == [0, 3, 5, 1, 4, 2]
    assert list(coding.coded_bit_order(5)) == [0, 3, 1, 4, 2]
    for e in (1, 7, 100, 1001):
        assert sorted(coding.coded_bit_order(e)) == list(range(e))


def _pc_bits(code, u):
    register = [0] * 5
    out = {}
    for n in range(code.n):
        register = register[1:] + register[:1]
        if n in code.pc_positions:
            out[n] = register[0]
        if n in code.info_positions or n in code.pc_positions:
            register[0] ^= int(u[n])
    return out


@pytest.mark.parametrize("a,e", [(12, 60), (19, 100), (15, 300), (20, 128), (200, 1000)])
def test_uplink_chain(a, e):
    rng = np.random.default_rng(a * e)
    payload = rng.integers(0, 2, a)
    code = coding.uci_code(a, e)
    bits = coding.uci_encode(payload, e, bit_interleave=False)
    interleaved = coding.uci_encode(payload, e)
    assert list(interleaved) == list(bits[coding.coded_bit_order(e)])
    y = np.zeros(code.n, dtype=np.int64)
    if code.mode == coding.REPEAT:
        y[:] = bits[:code.n]
    elif code.mode == coding.PUNCTURE:
        y[code.n - e:] = bits
    else:
        y[:e] = bits
    x = np.zeros(code.n, dtype=np.int64)
    x[coding.subblock_indices(code.n)] = y
    if code.mode == coding.REPEAT:
        u = coding.polar_transform(x)
        name = "6" if a < 20 else "11"
        c = nrCRCEncode(payload, name)[:, 0]
        assert list(u[list(code.info_positions)]) == list(c)
        frozen = code.frozen_mask()
        assert not u[frozen].any()
        for position, value in _pc_bits(code, u).items():
            assert u[position] == value
    assert len(code.pc_positions) == (3 if a < 20 else 0)


def test_uplink_parity_weight_bit():
    assert len(coding.uci_code(15, 300).pc_positions) == 3
    low = coding.uci_code(15, 100)
    high = coding.uci_code(15, 300)
    reliability = {int(q): rank for rank, q in enumerate(coding.reliability_order(high.n))}
    q_i = sorted(high.info_positions + high.pc_positions, key=reliability.get)
    most_reliable = q_i[len(q_i) - high.k:]

    # two PC bits on the least reliable, the third of least row weight among the K others
    weights = {q: bin(q).count("1") for q in most_reliable}
    lightest = [q for q in most_reliable if weights[q] == min(weights.values())]
    assert sorted(high.pc_positions) == sorted(q_i[:2] + lightest[-1:])
    assert low.pc_positions != high.pc_positions


def test_segmentation_refused():
    with pytest.raises(ValueError):
        coding.uci_code(400, 1200)
    with pytest.raises(ValueError):
        coding.uci_code(11, 100)
