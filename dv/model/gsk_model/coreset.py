from dataclasses import dataclass
from functools import lru_cache

import numpy as np

LLR_PER_REG = 18
REG_PER_CCE = 6
LLR_PER_CCE = LLR_PER_REG * REG_PER_CCE
LLR_PER_BEAT = 16
BEATS_PER_CCE = 7


@dataclass(frozen=True)
class Region:
    """One CORESET region as the region registers describe it."""

    cce_count: int
    duration: int = 1  # symbols, 1 to 3
    interleaved: bool = False
    bundle_size: int = 6  # REGs per bundle: 2, 3 or 6
    interleaver_size: int = 2  # R: 2, 3 or 6
    shift_index: int = 0
    base_slot: int = 0

    def __post_init__(self):
        if self.duration not in (1, 2, 3):
            raise ValueError("duration must be 1, 2 or 3")
        if self.interleaved:
            allowed = (3, 6) if self.duration == 3 else (2, 6)
            if self.bundle_size not in allowed:
                raise ValueError("bundle size not allowed for this duration")
            bundles = self.reg_count // self.bundle_size
            if bundles % self.interleaver_size:
                raise ValueError("bundle count not a multiple of the interleaver size")

    @property
    def reg_count(self):
        return self.cce_count * REG_PER_CCE

    @property
    def rb_count(self):
        return self.reg_count // self.duration

    @property
    def bundle(self):
        return self.bundle_size if self.interleaved else REG_PER_CCE

    def bundle_map(self, x):
        """f(x) of TS 38.211 section 7.3.2.2."""
        if not self.interleaved:
            return x
        bundles = self.reg_count // self.bundle_size
        columns = bundles // self.interleaver_size
        c, r = divmod(x, self.interleaver_size)
        return (r * columns + c + self.shift_index) % bundles


# REGs are numbered time first, so REG r sits in resource block r // duration and symbol
# r % duration of the CORESET.
@lru_cache(maxsize=None)
def cce_regs(region, cce):
    """REG numbers of one CCE in stream order: symbol, then bundle order, then resource block."""
    per_cce = REG_PER_CCE // region.bundle
    regs = []
    for i in range(per_cce):
        bundle = region.bundle_map(per_cce * cce + i)
        regs.extend(range(bundle * region.bundle, (bundle + 1) * region.bundle))
    ordered = []
    for symbol in range(region.duration):
        ordered.extend(r for r in regs if r % region.duration == symbol)
    return tuple(ordered)


@lru_cache(maxsize=None)
def candidate_gather(region, start_cce, aggregation):
    """Stream positions of the candidate's E LLRs in TS 38.211 section 7.3.2.5 order.

    Entry m is (CCE number, LLR index 0..107 within that CCE's stream).
    """
    located = []
    for cce in range(start_cce, start_cce + aggregation):
        if cce >= region.cce_count:
            raise ValueError("candidate runs past the region")
        for position, reg in enumerate(cce_regs(region, cce)):
            located.append((reg % region.duration, reg // region.duration, cce, position))
    located.sort()
    cces = np.empty(LLR_PER_CCE * aggregation, dtype=np.int64)
    offsets = np.empty_like(cces)
    for m, (_, _, cce, position) in enumerate(located):
        cces[m * LLR_PER_REG:(m + 1) * LLR_PER_REG] = cce
        first = position * LLR_PER_REG
        offsets[m * LLR_PER_REG:(m + 1) * LLR_PER_REG] = first + np.arange(LLR_PER_REG)
    return cces, offsets


def gather(region, start_cce, aggregation, cce_llrs):
    """Candidate LLRs from per-CCE streams (mapping CCE number to its 108 LLRs)."""
    cces, offsets = candidate_gather(region, start_cce, aggregation)
    return np.array([cce_llrs[c][o] for c, o in zip(cces, offsets)], dtype=np.int64)


def scatter(region, start_cce, aggregation, llrs, cce_llrs=None):
    """Inverse of gather: place a candidate's E LLRs into per-CCE stream arrays."""
    cces, offsets = candidate_gather(region, start_cce, aggregation)
    if cce_llrs is None:
        cce_llrs = {}
    for cce in range(start_cce, start_cce + aggregation):
        cce_llrs.setdefault(cce, np.zeros(LLR_PER_CCE, dtype=np.int64))
    for value, c, o in zip(llrs, cces, offsets):
        cce_llrs[c][o] = value
    return cce_llrs


def cce_beats(llrs):
    """Seven beats of one CCE: (list of 16 signed LLRs, tkeep, tlast)."""
    llrs = [int(v) for v in llrs]
    if len(llrs) != LLR_PER_CCE:
        raise ValueError("a CCE carries 108 LLRs")
    beats = []
    for beat in range(BEATS_PER_CCE):
        chunk = llrs[beat * LLR_PER_BEAT:(beat + 1) * LLR_PER_BEAT]
        keep = (1 << len(chunk)) - 1
        chunk = chunk + [0] * (LLR_PER_BEAT - len(chunk))
        beats.append((chunk, keep, beat == BEATS_PER_CCE - 1))
    return beats


def pack_beat(chunk):
    """tdata of one beat: LLR i in byte i."""
    word = 0
    for i, value in enumerate(chunk):
        word |= (int(value) & 0xFF) << (8 * i)
    return word


def cce_buffer_words(llrs):
    """Eight candidate-buffer words of a CCE slot (saturated 6-bit LLRs, word 7 zero)."""
    sat = np.clip(np.asarray(llrs, dtype=np.int64), -31, 31)
    words = []
    for beat in range(8):
        chunk = sat[beat * LLR_PER_BEAT:(beat + 1) * LLR_PER_BEAT]
        word = 0
        for i, value in enumerate(chunk):
            word |= (int(value) & 0x3F) << (6 * i)
        words.append(word)
    return words
