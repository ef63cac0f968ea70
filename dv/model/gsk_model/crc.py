import numpy as np

# Generator polynomials without the x^L term
POLYS = {
    6: 0b100001,  # CRC6: x^6 + x^5 + 1
    11: 0b11000100001,  # CRC11: x^11 + x^10 + x^9 + x^5 + 1
    24: 0b101100101011000100010111,  # CRC24C
}


def crc_register(bits, length):
    """Return the CRC of a bit sequence as an integer, p_0 in the most significant bit."""
    poly = POLYS[length] | (1 << length)
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    register = 0
    for bit in bits:
        feedback = ((register & top) != 0) ^ (int(bit) & 1)
        register = (register << 1) & mask
        if feedback:
            register ^= poly & mask
    return register


def register_to_bits(register, length):
    return np.array([(register >> (length - 1 - j)) & 1 for j in range(length)], dtype=np.int8)


def crc_bits(bits, length):
    return register_to_bits(crc_register(bits, length), length)


def dci_crc(payload, rnti=0):
    """CRC24C of a DCI payload (24 leading ones), last 16 bits scrambled with the RNTI."""
    payload = np.asarray(payload, dtype=np.int8)
    register = crc_register(np.concatenate([np.ones(24, np.int8), payload]), 24)
    return register_to_bits(register ^ (rnti & 0xFFFF), 24)


def dci_attach(payload, rnti=0):
    payload = np.asarray(payload, dtype=np.int8)
    return np.concatenate([payload, dci_crc(payload, rnti)])


def uci_crc_length(a):
    """CRC length of an uplink control payload (TS 38.212 section 6.3.1.2.1)."""
    if a >= 20:
        return 11
    if a >= 12:
        return 6
    raise ValueError("payloads below 12 bits are not polar coded")


def uci_attach(payload):
    payload = np.asarray(payload, dtype=np.int8)
    length = uci_crc_length(len(payload))
    return np.concatenate([payload, crc_bits(payload, length)])


def _x_power_mod(exponent, length):
    poly = POLYS[length]
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    register = 1
    for _ in range(exponent):
        carry = register & top
        register = (register << 1) & mask
        if carry:
            register ^= poly
    return register


def dci_check_rows(a):
    """Check rows G_i and the initial state of the incremental DCI CRC.

    The CRC of the 24 ones and a_0..a_{A-1} equals crc_init XOR the rows of the payload
    bits that are one. Rows are integers with p_0 in bit 23.
    """
    rows = np.zeros(a, dtype=np.int64)
    register = _x_power_mod(24, 24)
    for i in range(a - 1, -1, -1):
        rows[i] = register
        register = _shift_once(register)
    crc_init = crc_register(np.concatenate([np.ones(24, np.int8), np.zeros(a, np.int8)]), 24)
    return rows, crc_init


def _shift_once(register):
    carry = register & (1 << 23)
    register = (register << 1) & 0xFFFFFF
    if carry:
        register ^= POLYS[24]
    return register
