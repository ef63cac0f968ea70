import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))

from gsk_tb import model  # noqa: E402


def reachable_lengths(n_max_log2):
    lengths = set()
    for a in range(12, 141):
        for level in (1, 2, 4, 8, 16):
            e = 108 * level
            if a + 24 > e:
                continue
            lengths.add(1 << model.coding.select_n_log2(a + 24, e, n_max_log2))
    return lengths


def test_decode_never_reaches_n32():
    assert min(reachable_lengths(9)) == 128
    assert min(reachable_lengths(10)) == 128
    assert max(reachable_lengths(9)) == 512
    assert max(reachable_lengths(10)) == 1024
