import sys

import numpy as np

from .pkg import REPO

sys.path.insert(0, str(REPO / "dv" / "model"))

from gsk_model import blind, coding, coreset, decoder, planner, stimulus  # noqa: E402

FACTOR_MAX = decoder.FACTOR_MAX
Limit = decoder.Limit
METRIC_NONE = decoder.METRIC_NONE
REC_MAX = coding.REC_MAX
CHAN_MAX = coding.CHAN_MAX

PLAN_HEADER = 0
PLAN_NODE = 1
PLAN_INFO = 2


def dci_plan(a, e, n_max_log2=9):
    return planner.dci_plan(a, e, n_max_log2)


def plain_plan(n, k):
    """Plan without CRC over the K most reliable positions of a length-N code."""
    order = [int(q) for q in coding.reliability_order(n)]
    return planner.plain_plan(n, order[n - k:])


def plan_entries(plan, slot):
    """gsk_plan_wr_t fields of one plan slot: header, node list, information entries."""
    nodes = planner.node_words(plan)
    entries = [dict(slot=slot, sel=PLAN_HEADER, addr=0,
                    header=dict(n_log2=plan.n_log2, k=plan.k, a=plan.a, num_nodes=len(nodes),
                                crc_init=int(plan.crc_init)))]
    for index, node in enumerate(nodes):
        entries.append(dict(slot=slot, sel=PLAN_NODE, addr=index, node=node))
    for index, info in enumerate(planner.info_words(plan)):
        entries.append(dict(slot=slot, sel=PLAN_INFO, addr=index, info=info))
    return entries


def channel_rows(llrs, row_llrs):
    """Rows of a channel slot: row r holds y[r*2P .. r*2P+2P-1], zero past N."""
    llrs = [int(v) for v in llrs]
    if any(abs(v) > REC_MAX for v in llrs):
        raise ValueError("recovered LLR outside the 7-bit range")
    rows = []
    for start in range(0, len(llrs), row_llrs):
        chunk = llrs[start:start + row_llrs]
        rows.append(chunk + [0] * (row_llrs - len(chunk)))
    return rows


def llr_scale(plan, llrs):
    """LLR scale S that rate recovery forms for these recovered LLRs."""
    return coding.llr_scale(llrs, plan.code)


def expected(plan, llrs, list_size, rnti=(), rnti_valid=None, limit=None, scale=None,
             gate_factor=0):
    """Model result. limit: Limit or None (LIMIT_ENABLE clear). scale: S, from llrs when None."""
    return decoder.decode(plan, llrs, list_size, rnti, rnti_valid, limit, scale,
                          gate_factor=gate_factor)


class _CrcTrace(decoder.ListDecoder):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.events = []
        self.passes = []

    def _crc_check(self, j, llr):
        before = self.active.copy()
        metric = self.metric.copy()
        bits = super()._crc_check(j, llr)
        for path in np.flatnonzero(before):
            took_other = bool(bits[path] != decoder.hard(llr)[path])
            self.events.append(dict(j=j, path=int(path), magnitude=int(abs(llr[path])),
                                    mismatch=took_other or not self.active[path],
                                    metric=int(metric[path])))
        return bits

    def _normalize(self):
        alive = super()._normalize()
        if alive:
            self.passes.append(self.offset)
        return alive


def crc_trace(plan, llrs, list_size, rnti=(), **kwargs):
    """Model decode with every path's CRC checks and the offset after every pass.

    Returns the result, a list of CRC events (j, path, |lambda|, mismatch, metric before the
    check) in decoding order, and the offsets.
    """
    trace = _CrcTrace(plan, list_size, rnti, **kwargs)
    result = trace.run(llrs)
    return result, trace.events, trace.passes


def recover(channel_llrs, plan):
    return coding.rate_recover(channel_llrs, plan.code)


# STIMULUS
def qpsk_llrs(bits, es_n0_db, rng):
    """6-bit channel LLRs of QPSK over AWGN, as the candidate buffer holds them."""
    return stimulus.ingest(stimulus.quantize(stimulus.qpsk_awgn(bits, es_n0_db, rng)))


def noise_llrs(count, es_n0_db, rng):
    """6-bit channel LLRs of noise alone."""
    return stimulus.ingest(stimulus.quantize(stimulus.noise_llrs(count, es_n0_db, rng)))


def bler_setting(level=4):
    """Recommended word 3 of the BLER run (one setting for every level), and the Es/N0 of
    the level's crossing."""
    folder = str(REPO / "dv" / "bler")
    if folder not in sys.path:
        sys.path.insert(0, folder)
    try:
        import run_bler
        setting = run_bler.RECOMMENDED
        es_n0 = run_bler.CROSSING[level]
    except (ImportError, AttributeError, KeyError) as error:
        raise LookupError(f"the BLER run gives no setting for AL{level}: {error}") from error
    return dict(limit=Limit(int(setting.base_factor), int(setting.slope_factor)),
                gate_factor=int(setting.gate_factor), es_n0_db=float(es_n0))


def dci_codeword(payload, rnti, e, n_max_log2=9):
    return stimulus.dci_encode(payload, rnti, e, n_max_log2)


def plain_codeword(plan, bits):
    """Codeword of a CRC-less plan with N coded bits (no rate matching)."""
    u = np.zeros(plan.n, dtype=np.int8)
    positions = [bit.leaf for bit in plan.info]
    u[positions] = bits
    return coding.polar_transform(u)


def plain_recover(channel_llrs):
    """A CRC-less plan is sent unmatched: recovered LLRs are the channel LLRs, 7-bit."""
    return np.clip(np.asarray(channel_llrs, dtype=np.int64), -REC_MAX, REC_MAX)


__all__ = ["blind", "coding", "coreset", "decoder", "planner", "stimulus"]
