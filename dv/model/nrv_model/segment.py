"""Segmentation and desegmentation"""
import numpy as np

from . import crc


def tb_crc_name(a):
    return "24A" if a > 3824 else "16"


def segment(tb_bits, tbp):
    """Code blocks of K bits and the filler mask of TS 38.212 clause 5.2.2."""
    a = len(tb_bits)
    with_crc = crc.attach(tb_bits, tb_crc_name(a))
    c, k, kprime = tbp["C"], tbp["K"], tbp["KPRIME"]
    payload = kprime - (24 if c > 1 else 0)
    blocks = np.zeros((c, k), dtype=np.uint8)
    for r in range(c):
        part = with_crc[r * payload:(r + 1) * payload]
        if c > 1:
            part = crc.attach(part, "24B")
        blocks[r, :kprime] = part
    filler = np.zeros(k, dtype=bool)
    filler[kprime:] = True
    return blocks, filler


def desegment(hard, tbp):
    """TB payload, TB CRC result and per-block CRC results from the K' hard decisions of every block."""
    c, kprime, a = tbp["C"], tbp["KPRIME"], tbp["A"]
    hard = [np.asarray(h, dtype=np.uint8)[:kprime] for h in hard]
    if c > 1:
        block_ok = [crc.check(h, "24B") for h in hard]
        joined = np.concatenate([h[:kprime - 24] for h in hard])
    else:
        block_ok = None
        joined = hard[0]
    tb_ok = crc.check(joined[:tbp["b"]], tb_crc_name(a))
    if block_ok is None:
        block_ok = [tb_ok]
    return joined[:a], tb_ok, block_ok
