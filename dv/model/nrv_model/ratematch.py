"""Rate matching"""
import numpy as np

from . import params


def filler_range(tbp):
    """Circular-buffer positions of the filler bits, as a half-open range."""
    return tbp["KPRIME"] - 2 * tbp["ZC"], tbp["K"] - 2 * tbp["ZC"]


def selection(e, k0, ncb, fillers):
    """Circular-buffer position of every selected bit, in selection order."""
    start, stop = fillers
    walk = (k0 + np.arange(ncb)) % ncb
    walk = walk[(walk < start) | (walk >= stop)]
    repeats = -(-e // len(walk))
    return np.tile(walk, repeats)[:e]


def interleave(bits, qm):
    return np.asarray(bits).reshape(qm, -1).T.reshape(-1)


def deinterleave(values, qm):
    return np.asarray(values).reshape(-1, qm).T.reshape(-1)


def rate_match(codeword, e, tbp):
    """E transmitted bits of one code block from its full codeword."""
    zc = tbp["ZC"]
    d = np.asarray(codeword)[2 * zc:]
    order = selection(e, tbp["K0"], tbp["NCB"], filler_range(tbp))
    return interleave(d[order], tbp["QM"])


def rate_match_tb(codewords, tbp):
    """The G coded bits of a TB."""
    return np.concatenate([rate_match(cw, params.code_block_e(tbp["G"], tbp["QM"], tbp["NL"], tbp["C"], r), tbp)
                           for r, cw in enumerate(codewords)]).astype(np.uint8)
