"""Rate recovery and HARQ combining"""
import numpy as np

from . import params
from .graph import COLUMNS
from .ratematch import deinterleave, filler_range, selection

LLR_MAX = 127
SUM_BITS = 12


def soft_bits(raw):
    """Signed soft bits from raw bytes, with -128 read as -127."""
    if isinstance(raw, (bytes, bytearray)):
        raw = np.frombuffer(raw, dtype=np.uint8)
    values = np.asarray(raw).astype(np.int64)
    values = np.where(values > 127, values - 256, values)
    return np.maximum(values, -LLR_MAX)


def recover(soft, tbp):
    """Exact repetition sums S over the Ncb circular-buffer positions of one code block."""
    soft = soft_bits(soft)
    e = len(soft)
    order = selection(e, tbp["K0"], tbp["NCB"], filler_range(tbp))
    sums = np.zeros(tbp["NCB"], dtype=np.int64)
    np.add.at(sums, order, deinterleave(soft, tbp["QM"]))
    limit = 1 << (SUM_BITS - 1)
    assert np.all((sums >= -limit) & (sums < limit)), "repetition sum overflows 12 bits"
    return sums


def combine(sums, tbp, harq=None):
    """Combined buffer sat8(H + S) with fillers at +127, where H is zero when harq is None."""
    held = np.zeros(tbp["NCB"], dtype=np.int64) if harq is None else soft_bits(harq)
    combined = np.clip(held + sums, -LLR_MAX, LLR_MAX)
    start, stop = filler_range(tbp)
    combined[start:stop] = LLR_MAX
    return combined


def load_stream(combined, tbp):
    """Codeword-order LLRs and filler flags as loaded into a decoder core."""
    zc = tbp["ZC"]
    length = COLUMNS[2 if tbp["BG2"] else 1] * zc
    llr = np.zeros(length, dtype=np.int64)
    llr[2 * zc:2 * zc + tbp["NCB"]] = combined
    filler = np.zeros(length, dtype=bool)
    filler[tbp["KPRIME"]:tbp["K"]] = True
    return llr, filler


def split_tb(soft, tbp):
    """Soft bits of each code block from the G soft bits of a TB."""
    out, start = [], 0
    for r in range(tbp["C"]):
        e = params.code_block_e(tbp["G"], tbp["QM"], tbp["NL"], tbp["C"], r)
        out.append(np.asarray(soft)[start:start + e])
        start += e
    return out


def load_beats(llr, filler):
    """Load beats of 64 LLR bytes and a 64-bit filler mask, as integers."""
    beats = []
    for start in range(0, len(llr), 64):
        chunk = (np.asarray(llr[start:start + 64]) & 0xFF).astype(np.uint8)
        flags = np.zeros(64, dtype=bool)
        flags[:len(chunk)] = filler[start:start + 64]
        data = int.from_bytes(chunk.tobytes(), "little")
        mask = int.from_bytes(np.packbits(flags[::-1]).tobytes(), "big")
        beats.append((data, mask))
    return beats
