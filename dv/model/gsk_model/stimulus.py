import numpy as np

from . import coding
from . import coreset

DEFAULT_SCALE = 4.0  # 8-bit LLR per unit of 2y/sigma^2


def py3gpp_dci_encode(payload, rnti, e, n_max_log2=9):
    """DCI chain built from py3gpp functions. Valid only where py3gpp's code is the real one:
    repetition (E >= N) with N = 2^n_max."""
    from py3gpp.nrCRCEncode import nrCRCEncode
    from py3gpp.nrPolarEncode import nrPolarEncode
    from py3gpp.nrRateMatchPolar import nrRateMatchPolar

    payload = np.asarray(payload, dtype=np.int64)
    a = len(payload)
    code = coding.dci_code(a, e, n_max_log2)
    if code.n != 1 << n_max_log2 or code.mode != coding.REPEAT:
        raise ValueError("py3gpp covers only repetition with N = 2^n_max")
    with_ones = np.concatenate([np.ones(24, dtype=np.int64), payload])
    c = nrCRCEncode(with_ones, "24C", mask=rnti & 0xFFFF)[24:, 0]
    codeword = nrPolarEncode(c, e, nmax=n_max_log2, iil=True)
    return nrRateMatchPolar(codeword, a + 24, e)


def dci_encode(payload, rnti, e, n_max_log2=9):
    """Rate-matched DCI codeword (E bits in transmission order)."""
    return coding.dci_encode(payload, rnti, e, n_max_log2)


def qpsk_awgn(bits, es_n0_db, rng):
    """QPSK (TS 38.211 section 5.1.3) over AWGN. Returns exact bit LLRs (positive means 0)."""
    bits = np.asarray(bits, dtype=np.float64)
    symbols_i = (1 - 2 * bits[0::2]) / np.sqrt(2)
    symbols_q = (1 - 2 * bits[1::2]) / np.sqrt(2)
    sigma2 = 10 ** (-es_n0_db / 10)
    noise = rng.normal(0, np.sqrt(sigma2 / 2), size=(2, len(symbols_i)))
    y = np.empty(len(bits))
    y[0::2] = symbols_i + noise[0]
    y[1::2] = symbols_q + noise[1]
    return 2 * np.sqrt(2) * y / sigma2


def noise_llrs(count, es_n0_db, rng):
    """LLRs of noise alone, at the total received power of signal plus noise at that Es/N0."""
    sigma2 = 10 ** (-es_n0_db / 10)
    y = rng.normal(0, np.sqrt((1 + sigma2) / 2), size=count)
    return 2 * np.sqrt(2) * y / sigma2


def quantize(llrs, scale=DEFAULT_SCALE):
    """8-bit stream LLRs: round half away from zero, clip to [-127, 127]."""
    scaled = np.asarray(llrs, dtype=np.float64) * scale
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -127, 127).astype(np.int64)


def ingest(llrs8):
    """Candidate-buffer value of a stream LLR: symmetric saturation to 6 bits."""
    return np.clip(np.asarray(llrs8, dtype=np.int64), -coding.CHAN_MAX, coding.CHAN_MAX)


def candidate_streams(region, start_cce, aggregation, llrs8, cce_llrs=None):
    """Per-CCE 108-LLR streams holding a candidate's E LLRs (given in transmission order)."""
    return coreset.scatter(region, start_cce, aggregation, llrs8, cce_llrs)


def region_beats(cce_llrs):
    """Stream beats of every CCE, in CCE order: (cce, [(16 LLRs, tkeep, tlast), ...])."""
    return [(cce, coreset.cce_beats(cce_llrs[cce])) for cce in sorted(cce_llrs)]
