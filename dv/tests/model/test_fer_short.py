"""Short frame-error-rate checks of the decoder model"""
import logging
import sys
from pathlib import Path

import numpy as np
import pytest
from py3gpp.nrLDPCDecode import nrLDPCDecode

from nrv_model import decoder, graph

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import fer  # noqa: E402

log = logging.getLogger("test_fer_short")

# Frames per code for the comparison with the model, and for the FER bound
EXACT_FRAMES = 60
BOUND_FRAMES = 600

# Errors allowed in BOUND_FRAMES frames at the specification's gap above the sum-product crossing. At FER 1e-2,
# 18 or more errors in 600 frames has a probability below 1e-4.
BOUND_ERRORS = 17


def frames_of(code, snr_db, frames, seed_set="tune"):
    return fer.channel_frames(code, snr_db, fer.chunk_seed(code, seed_set, 99), frames)


def frame_errors(tbp, codewords, hard):
    kprime = tbp["KPRIME"]
    return int(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1).sum())


@pytest.mark.parametrize("code", fer.CODES, ids=lambda code: code["name"])
@pytest.mark.parametrize("correction", (True, False), ids=("correction", "no correction"))
def test_fast_decoder_matches_model(code, correction):
    """The vectorized copy in fer.py is bit-exact with the model's decoder, with the min1 correction on and off,
    with and without a scale and a table, and in the model's layer order and the natural one."""
    tbp, _, llr, filler = frames_of(code, code["sum_product_db"] + 0.2, EXACT_FRAMES)
    bg = code["bg"]
    setting = fer.SETTINGS[code["name"]]
    table = fer.OFFSET_ADJUST[bg]
    natural = list(range(graph.ROWS[bg]))

    # Offsets 0 and 15 with a table drive the corrected offset against both limits
    runs = ((setting["shift"], setting["offset"], True, EXACT_FRAMES, table, None, None),
            (0, 5, False, EXACT_FRAMES // 2, None, None, None),
            (1, 2, True, EXACT_FRAMES, table, (3, 1, 2), None),
            (2, 0, False, EXACT_FRAMES // 2, None, (1, 1, 1), None),
            (3, 1, True, EXACT_FRAMES // 2, table, (0, 3, 2), None),
            (1, 0, True, EXACT_FRAMES // 2, table, None, natural),
            (0, 15, True, EXACT_FRAMES // 2, table, None, None))
    for shift, offset, et_en, frames, adjust, scale, order in runs:
        channel = decoder.quantize(fer.soft_bits(llr[:frames], filler), filler[None, :], shift)
        expected = decoder.decode_batch(channel, bg, fer.ZC, fer.MAX_ITER, offset, et_en=et_en, order=order,
                                        adjust=adjust, scale=scale, correction=correction)
        seen = fer.fast_min_sum(channel, bg, fer.ZC, fer.MAX_ITER, offset, et_en=et_en, correction=correction,
                                adjust=adjust, scale=scale, order=order)
        log.info("%s correction %s shift %d offset %d et_en %d table %s scale %s order %s: %d frames, "
                 "mean iterations %.2f, %d converged", code["name"], "on" if correction else "off", shift, offset,
                 et_en, "on" if adjust else "off", scale, "natural" if order else "model", frames,
                 expected[1].mean(), expected[2].sum())
        for name, want, got in zip(("posteriors", "iterations", "converged"), expected, seen):
            assert np.array_equal(want, got), (f"{code['name']} correction {correction} shift {shift} "
                                               f"offset {offset} scale {scale}: {name} differ")


# Layer-skipping thresholds of the comparison with the model: the smallest, a middle value and the largest
SKIP_VALUES = (1, 16, 31)
SKIP_FRAMES = 24


@pytest.mark.parametrize("code", fer.CODES, ids=lambda code: code["name"])
def test_fast_decoder_skips_as_model(code):
    """With layer skipping on, the vectorized copy gives the model's posteriors, iterations, flags and skip counts,
    with early termination on and off, on frames at the model's crossing and 1 dB above it."""
    bg = code["bg"]
    setting = fer.SETTINGS[code["name"]]
    table = fer.OFFSET_ADJUST[bg]
    halves = [frames_of(code, code["model_db"] + above, SKIP_FRAMES // 2) for above in (0.0, 1.0)]
    llr = np.concatenate([half[2] for half in halves])
    filler = halves[0][3]
    channel = decoder.quantize(fer.soft_bits(llr, filler), filler[None, :], setting["shift"])

    for skip_thr in SKIP_VALUES:
        for et_en in (True, False):
            expected_counts = np.zeros((len(channel), 2), dtype=np.int64)
            seen_counts = np.zeros((len(channel), 2), dtype=np.int64)
            expected = decoder.decode_batch(channel, bg, fer.ZC, fer.MAX_ITER, setting["offset"], et_en=et_en,
                                            adjust=table, skip_thr=skip_thr, skip_counts=expected_counts)
            seen = fer.fast_min_sum(channel, bg, fer.ZC, fer.MAX_ITER, setting["offset"], et_en=et_en,
                                    adjust=table, skip_thr=skip_thr, skip_counts=seen_counts)
            log.info("%s skip_thr %d et_en %d: %d frames, mean iterations %.2f, %d converged, %d skipped layers, "
                     "%d skipped edges", code["name"], skip_thr, et_en, len(channel), expected[1].mean(),
                     expected[2].sum(), expected_counts[:, 0].sum(), expected_counts[:, 1].sum())
            for name, want, got in zip(("posteriors", "iterations", "converged"), expected, seen):
                assert np.array_equal(want, got), f"{code['name']} skip_thr {skip_thr} et_en {et_en}: {name} differ"
            assert np.array_equal(expected_counts, seen_counts), \
                f"{code['name']} skip_thr {skip_thr} et_en {et_en}: skip counts differ"

            # Make sure the frames leave layers out, so the comparison exercises the rule
            if not et_en:
                assert expected_counts[:, 1].any(), f"{code['name']} skip_thr {skip_thr}: no layer skipped"


def test_default_is_the_core():
    """The FER run decodes as the core does after reset, in the model's layer order with the min1 correction."""
    for code in fer.CODES:
        setting = fer.recommended(code)
        assert setting["correction"] is True and setting.get("order") is None, code["name"]
        assert setting["scale"] is None and not setting.get("floor"), code["name"]
    log.info("recommended settings: correction on, model layer order, no scale, rounding quantizer")


def corrected(offset, min1, min2):
    """Offset of the messages that carry min1 under the min1 correction, in one lane."""
    if min2 >= decoder.MAG_MAX:
        return offset
    if min2 == min1:
        return min(offset + 1, 15)
    if 4 <= min2 - min1 <= 11:
        return max(offset - 1, 0)
    return offset


def layer_reference(channel, bg, zc, max_iter, offset, adjust, correction):
    """Layered offset min-sum one frame and one layer at a time, each layer at sat(offset + adj[row], 0, 15), with
    the offset of the min1 messages corrected lane by lane. The first of equal magnitudes in the core's read order
    holds min1, and its own message (min2) keeps the layer offset."""
    rows = graph.row_edges(bg, zc)
    index = graph.row_index(bg, zc)
    results = []
    for frame in np.asarray(channel, dtype=np.int64):
        posterior = frame.copy()
        messages = {row: np.zeros(index[row].shape, dtype=np.int64) for row in range(graph.ROWS[bg])}
        for iteration in range(1, max_iter + 1):
            clean = True
            for row in decoder.layer_order(bg):
                layer_offset = min(max(offset + adjust[row], 0), 15)
                variables = index[row]
                read = posterior[variables]
                q = np.clip(read - messages[row], -decoder.POST_MAX, decoder.POST_MAX)
                magnitude = np.minimum(np.abs(q), decoder.MAG_MAX)
                ranked = np.sort(magnitude, axis=0)
                reads = decoder.read_positions(bg, row)
                holder = np.array([next(p for p in reads if magnitude[p, lane] == ranked[0, lane])
                                   for lane in range(zc)])
                min1_offsets = np.full(zc, layer_offset)
                if correction:
                    min1_offsets = np.array([corrected(layer_offset, ranked[0, lane], ranked[1, lane])
                                             for lane in range(zc)])
                new_message = np.zeros_like(q)
                for edge in range(len(variables)):
                    others = np.delete(magnitude, edge, axis=0).min(axis=0)
                    odd = (np.delete(q, edge, axis=0) < 0).sum(axis=0) % 2
                    edge_offset = np.where(holder == edge, layer_offset, min1_offsets)
                    value = np.maximum(others - edge_offset, 0)
                    new_message[edge] = np.where(odd, -value, value)
                written = np.clip(q + new_message, -decoder.POST_MAX, decoder.POST_MAX)
                messages[row] = new_message
                posterior[variables] = written
                parity_bad = (np.sum(read < 0, axis=0) % 2).any()
                clean &= not parity_bad and not ((written < 0) != (read < 0)).any()
            if clean:
                break
        results.append((posterior, iteration, clean))
    return [np.array(values) for values in zip(*results)]


@pytest.mark.parametrize("code", [fer.CODES[0], fer.CODES[2]], ids=lambda code: code["name"])
@pytest.mark.parametrize("correction", (True, False), ids=("correction", "no correction"))
def test_layer_offsets_follow_rule(code, correction):
    """With an adjustment table the vectorized decoder applies sat(offset + adj[row], 0, 15) in every layer, and the
    min1 correction within 0..15."""
    bg = code["bg"]
    tbp, _, llr, filler = frames_of(code, code["sum_product_db"] + 0.2, 6)
    rng = np.random.default_rng(5)
    tables = [tuple(int(v) for v in rng.integers(fer.ADJUST_MIN, fer.ADJUST_MAX + 1, graph.ROWS[bg])),
              fer.OFFSET_ADJUST[bg]]
    cases = [(1, 2, tables[0]), (1, 9, tables[0]), (fer.SETTINGS[code["name"]]["shift"],
                                                    fer.SETTINGS[code["name"]]["offset"], tables[1])]

    # Make sure the random table drives both ends of the saturation
    assert 2 + min(tables[0]) < 0 and 9 + max(tables[0]) > 15
    for shift, offset, adjust in cases:
        offsets = [min(max(offset + value, 0), 15) for value in adjust]
        channel = decoder.quantize(fer.soft_bits(llr, filler), filler[None, :], shift)
        expected = layer_reference(channel, bg, fer.ZC, fer.MAX_ITER, offset, adjust, correction)
        seen = fer.fast_min_sum(channel, bg, fer.ZC, fer.MAX_ITER, offset, correction=correction, adjust=adjust)
        log.info("%s correction %s shift %d offset %d, layer offsets %d to %d: mean iterations %.2f, %d of %d "
                 "converged", code["name"], "on" if correction else "off", shift, offset, min(offsets), max(offsets),
                 expected[1].mean(), expected[2].sum(), len(llr))
        for name, want, got in zip(("posteriors", "iterations", "converged"), expected, seen):
            assert np.array_equal(want, got), f"{code['name']} shift {shift} offset {offset}: {name} differ"


@pytest.mark.parametrize("code", fer.CODES, ids=lambda code: code["name"])
def test_py3gpp_copy_matches_py3gpp(code):
    """The vectorized copy of py3gpp's decoder gives nrLDPCDecode's hard decisions."""
    tbp, _, llr, filler = frames_of(code, code["sum_product_db"] - 0.5, 3)
    expected = fer.decode_py3gpp(code, llr, filler)
    seen = fer.decode_py3gpp_fast(code, llr, filler)
    log.info("%s: %d frames against nrLDPCDecode", code["name"], len(llr))
    assert np.array_equal(expected, seen[:, :expected.shape[1]]), code["name"]


@pytest.mark.parametrize("code", fer.CODES, ids=lambda code: code["name"])
def test_fer_at_gap_limit(code):
    """With its recommended setting and table the model stays near FER 1e-2 at the gap limit above sum-product."""
    snr_db = code["sum_product_db"] + fer.GAP_LIMIT_DB
    tbp, codewords, llr, filler = frames_of(code, snr_db, BOUND_FRAMES)
    setting = dict(fer.SETTINGS[code["name"]], adjust=fer.OFFSET_ADJUST[code["bg"]])
    errors = frame_errors(tbp, codewords, fer.decode_model(code, llr, filler, **setting))
    log.info("%s at %.2f dB: %d frame errors in %d", code["name"], snr_db, errors, BOUND_FRAMES)
    assert errors <= BOUND_ERRORS, code["name"]


def test_fer_falls_with_snr():
    code = fer.code_by_name("BG2 R=1/2")
    setting = dict(fer.SETTINGS[code["name"]], adjust=fer.OFFSET_ADJUST[code["bg"]])
    rates = []
    for snr_db in (code["sum_product_db"] - 1.0, code["sum_product_db"] - 0.5, code["sum_product_db"] + 1.0):
        tbp, codewords, llr, filler = frames_of(code, snr_db, 200)
        rates.append(frame_errors(tbp, codewords, fer.decode_model(code, llr, filler, **setting)) / 200)
        log.info("%s at %.1f dB: FER %.3f", code["name"], snr_db, rates[-1])
    assert rates[0] > 0.1 and rates[0] > rates[1] > rates[2] and rates[2] == 0.0, rates
