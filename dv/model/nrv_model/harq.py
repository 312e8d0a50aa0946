"""HARQ buffer formats: compression, expansion and the packed layout"""
import numpy as np

LLR_MAX = 127

# harq_fmt values and their bits per entry
FMT_8, FMT_5, FMT_4 = 0, 1, 2
FORMAT_BITS = {FMT_8: 8, FMT_5: 5, FMT_4: 4}

# Magnitude levels of the compressed formats, indexed by the entry's level index
LEVELS = {
    FMT_5: (0, 1, 3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 27, 30, 37, 127),
    FMT_4: (0, 3, 8, 11, 16, 19, 27, 127),
}


def entry_bits(fmt):
    return FORMAT_BITS[fmt]


def buffer_bytes(ncb, fmt):
    """Bytes that a write-back covers: ceil(Ncb b / 8)."""
    return -(-ncb * entry_bits(fmt) // 8)


def buffer_beats(ncb, fmt):
    """512-bit beats of a fetch or a write-back: ceil(Ncb b / 512)."""
    return -(-ncb * entry_bits(fmt) // 512)


def stride(ncb, fmt):
    """Bytes between the buffers of consecutive code blocks."""
    return buffer_beats(ncb, fmt) * 64


def level_index(magnitude, levels):
    """Nearest level index of each magnitude, a tie going to the lower level."""
    magnitude = np.asarray(magnitude, dtype=np.int64)
    bounds = np.array([levels[i - 1] + levels[i] for i in range(1, len(levels))], dtype=np.int64)
    return np.sum(2 * magnitude[..., None] > bounds, axis=-1)


def compress(values, fmt, levels=None):
    """Entries of one buffer from combined values in -127..127, as unsigned b-bit integers."""
    values = np.asarray(values, dtype=np.int64)
    if fmt == FMT_8:
        return values & 0xFF
    levels = LEVELS[fmt] if levels is None else levels
    bits = entry_bits(fmt)
    index = level_index(np.abs(values), levels)
    sign = (values < 0) & (index != 0)
    return (sign.astype(np.int64) << (bits - 1)) | index


def expand(entries, fmt, levels=None):
    """Values in -127..127 from b-bit entries. A sign-set index 0 reads as 0, and an 8-bit -128 as -127."""
    entries = np.asarray(entries, dtype=np.int64)
    if fmt == FMT_8:
        values = np.where(entries > 127, entries - 256, entries)
        return np.maximum(values, -LLR_MAX)
    levels = np.asarray(LEVELS[fmt] if levels is None else levels, dtype=np.int64)
    bits = entry_bits(fmt)
    magnitude = levels[entries & ((1 << (bits - 1)) - 1)]
    return np.where(entries >> (bits - 1) & 1, -magnitude, magnitude)


def quantize(values, fmt, levels=None):
    """expand(compress(values)): what a stored buffer reads back as."""
    return expand(compress(values, fmt, levels), fmt, levels)


def pack(entries, fmt):
    """ceil(Ncb b / 8) bytes holding the entries as one little-endian bit string, zero after the last entry."""
    entries = np.asarray(entries, dtype=np.int64)
    bits = entry_bits(fmt)
    if bits == 8:
        return (entries & 0xFF).astype(np.uint8).tobytes()
    weights = (entries[:, None] >> np.arange(bits)) & 1
    stream = weights.astype(np.uint8).reshape(-1)
    stream = np.concatenate([stream, np.zeros(-len(stream) % 8, dtype=np.uint8)])
    return np.packbits(stream, bitorder="little").tobytes()


def unpack(data, ncb, fmt):
    """Ncb b-bit entries from the bytes of a buffer."""
    bits = entry_bits(fmt)
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    if bits == 8:
        return raw[:ncb].astype(np.int64)
    stream = np.unpackbits(raw, bitorder="little")[:ncb * bits].astype(np.int64)
    return (stream.reshape(ncb, bits) << np.arange(bits)).sum(axis=1)


def store(values, fmt):
    """Packed bytes of a combined buffer: pack(compress(values))."""
    return pack(compress(values, fmt), fmt)


def load(data, ncb, fmt):
    """Values that a fetch of a stored buffer gives: expand(unpack(data))."""
    return expand(unpack(data, ncb, fmt), fmt)
