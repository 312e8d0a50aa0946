"""CRCs of TS 38.212 clause 5.1"""
import numpy as np

POLYNOMIALS = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16": (16, 0x1021),
}


def _byte_table(length, poly):
    table = []
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    for byte in range(256):
        reg = byte << (length - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) & mask if reg & top else (reg << 1) & mask
        table.append(reg)
    return table


_TABLES = {name: _byte_table(*spec) for name, spec in POLYNOMIALS.items()}


def crc(bits, name):
    """CRC register of a bit sequence, with parity bit p0 in the most significant bit."""
    length, poly = POLYNOMIALS[name]
    bits = np.asarray(bits, dtype=np.uint8)
    mask = (1 << length) - 1
    whole = len(bits) - len(bits) % 8
    reg = 0
    table = _TABLES[name]
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & mask) ^ table[((reg >> (length - 8)) ^ byte) & 0xFF]
    for bit in bits[whole:].tolist():
        feedback = ((reg >> (length - 1)) & 1) ^ bit
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly & mask
    return reg


def crc_bits(bits, name):
    length = POLYNOMIALS[name][0]
    value = crc(bits, name)
    return np.array([(value >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


def attach(bits, name):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.concatenate([bits, crc_bits(bits, name)])


def check(bits, name):
    """True when a sequence with its CRC appended has a zero remainder."""
    return crc(bits, name) == 0
