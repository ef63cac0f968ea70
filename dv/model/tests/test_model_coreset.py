import numpy as np
import pytest

from gsk_model import coreset
from gsk_model.coreset import Region


def _positions(region, start, al):
    cces, offsets = coreset.candidate_gather(region, start, al)
    return [(int(c), int(o) // 18) for c, o in zip(cces[::18], offsets[::18])]


def test_one_symbol_non_interleaved_concatenates():
    region = Region(cce_count=8)
    assert _positions(region, 2, 2) == [(2, p) for p in range(6)] + [(3, p) for p in range(6)]
    cces, offsets = coreset.candidate_gather(region, 2, 2)
    assert list(offsets[:18]) == list(range(18))


def test_two_symbols_non_interleaved():
    # CCE j covers RBs 3j..3j+2 in both symbols; stream order is symbol 0 then symbol 1
    region = Region(cce_count=4, duration=2)
    assert coreset.cce_regs(region, 1) == (6, 8, 10, 7, 9, 11)
    expected = [(0, 0), (0, 1), (0, 2), (1, 0), (1, 1), (1, 2),
                (0, 3), (0, 4), (0, 5), (1, 3), (1, 4), (1, 5)]
    assert _positions(region, 0, 2) == expected


def test_one_symbol_interleaved():
    # 24 REGs, B = 2, R = 2: f(x) = 6 (x mod 2) + x div 2
    region = Region(cce_count=4, interleaved=True, bundle_size=2, interleaver_size=2)
    assert [region.bundle_map(x) for x in range(6)] == [0, 6, 1, 7, 2, 8]
    assert coreset.cce_regs(region, 0) == (0, 1, 12, 13, 2, 3)
    assert _positions(region, 0, 1) == [(0, 0), (0, 1), (0, 4), (0, 5), (0, 2), (0, 3)]


def test_three_symbols_interleaved():
    # 12 REGs over 4 RBs, B = 3, R = 2: CCE 0 holds RBs 0 and 2, CCE 1 holds RBs 1 and 3
    region = Region(cce_count=2, duration=3, interleaved=True, bundle_size=3,
                    interleaver_size=2)
    assert coreset.cce_regs(region, 0) == (0, 6, 1, 7, 2, 8)
    expected = []
    for symbol in range(3):
        expected += [(0, 2 * symbol), (1, 2 * symbol), (0, 2 * symbol + 1), (1, 2 * symbol + 1)]
    assert _positions(region, 0, 2) == expected


def test_shift_index():
    region = Region(cce_count=4, interleaved=True, bundle_size=6, interleaver_size=2,
                    shift_index=3)
    assert [region.bundle_map(x) for x in range(4)] == [3, 1, 0, 2]


@pytest.mark.parametrize("region", [
    Region(cce_count=16), Region(cce_count=16, duration=2), Region(cce_count=16, duration=3),
    Region(cce_count=16, duration=2, interleaved=True, bundle_size=2, interleaver_size=3,
           shift_index=5),
    Region(cce_count=18, duration=3, interleaved=True, bundle_size=3, interleaver_size=6,
           shift_index=100),
    Region(cce_count=16, interleaved=True, bundle_size=6, interleaver_size=2, shift_index=7)])
def test_gather_scatter_inverse(region):
    rng = np.random.default_rng(region.cce_count + region.duration)
    for al in (1, 2, 4, 8, 16):
        for start in range(0, region.cce_count - al + 1, al):
            llrs = rng.integers(-127, 128, 108 * al)
            streams = coreset.scatter(region, start, al, llrs)
            assert list(coreset.gather(region, start, al, streams)) == list(llrs)
            cces, offsets = coreset.candidate_gather(region, start, al)
            assert len(set(zip(cces.tolist(), offsets.tolist()))) == 108 * al


def test_illegal_regions():
    with pytest.raises(ValueError):
        Region(cce_count=4, duration=3, interleaved=True, bundle_size=2)
    Region(cce_count=4, interleaved=True, bundle_size=2, interleaver_size=6)
    with pytest.raises(ValueError):
        Region(cce_count=1, interleaved=True, bundle_size=6, interleaver_size=2)


def test_beats():
    llrs = list(range(-54, 54))
    beats = coreset.cce_beats(llrs)
    assert len(beats) == 7
    assert [keep for _, keep, _ in beats] == [0xFFFF] * 6 + [0x0FFF]
    assert [last for _, _, last in beats] == [False] * 6 + [True]
    assert beats[6][0][:12] == llrs[96:]
    word = coreset.pack_beat(beats[0][0])
    assert word & 0xFF == (-54) & 0xFF and (word >> 8) & 0xFF == (-53) & 0xFF
    words = coreset.cce_buffer_words([40] + [-40] + [0] * 106)
    assert words[0] & 0x3F == 31 and (words[0] >> 6) & 0x3F == (-31) & 0x3F
    assert words[7] == 0
