import numpy as np

from . import coding

UPLINK = 0
LOOPBACK = 1


def encode_code(mode, a, e):
    """PolarCode of an encode job (raises ValueError where the descriptor is illegal)."""
    if mode == LOOPBACK:
        if not 12 <= a <= 140:
            raise ValueError("loopback payload out of range")
        return coding.dci_code(a, e, 9)
    if not 12 <= a <= 1012:
        raise ValueError("uplink payload out of range")
    return coding.uci_code(a, e, 10)


def encode(mode, payload, e, rnti=0, bit_interleave=True):
    """E output bits of an encode job, in stream order."""
    payload = np.asarray(payload, dtype=np.int8)
    if mode == LOOPBACK:
        if bit_interleave:
            raise ValueError("coded-bit interleaving is not allowed in loopback")
        encode_code(mode, len(payload), e)
        return coding.dci_encode(payload, rnti, e, 9)
    encode_code(mode, len(payload), e)
    return coding.uci_encode(payload, e, 10, bit_interleave)


def codeword_beats(bits, tag=0):
    """Beats of the codeword stream: (tdata, tkeep, tlast, tuser), bit j of beat b is bit 64b+j."""
    bits = np.asarray(bits, dtype=np.int64)
    beats = []
    count = (len(bits) + 63) // 64
    for b in range(count):
        chunk = bits[64 * b:64 * b + 64]
        data = 0
        for j, bit in enumerate(chunk):
            data |= int(bit) << j
        keep = 0xFF if len(chunk) == 64 else (1 << ((len(chunk) + 7) // 8)) - 1
        beats.append((data, keep, b == count - 1, tag & 0xFFFF))
    return beats


def payload_bytes(payload):
    """Payload in memory: a_i at byte i/8, bit i mod 8."""
    out = bytearray((len(payload) + 7) // 8)
    for i, bit in enumerate(payload):
        if bit:
            out[i // 8] |= 1 << (i % 8)
    return bytes(out)
