#!/usr/bin/env python3
"""Frame error rate of the fixed-point decoder model"""
import argparse
import math
import os
import sys
import time
import zlib
from functools import lru_cache
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent / "model"))
from nrv_model import decoder, encode, graph, harq, params, ratematch  # noqa: E402

TARGET_FER = 1e-2
GAP_LIMIT_DB = 0.3
MAX_ITER = 8
ZC = 64
FILLER_FLOAT_LLR = 100.0

# Soft bits carry the channel LLR times this scale, rounded and saturated to 8 bits
DEMAPPER_SCALE = 8.0

# Lifting size 64 on both graphs, two code rates each, with the Es/N0 in dB where the sum-product decoder and the
# model cross FER 1e-2 (measured by this script on the evaluation seeds), which start the searches and set the
# tuning points
CODES = [
    {"name": "BG1 R=1/3", "bg": 1, "a": 1392, "e": 4224, "sum_product_db": -0.66, "model_db": -0.42},
    {"name": "BG1 R=2/3", "bg": 1, "a": 1392, "e": 2112, "sum_product_db": 3.76, "model_db": 3.87},
    {"name": "BG2 R=1/5", "bg": 2, "a": 552, "e": 2840, "sum_product_db": -3.07, "model_db": -2.78},
    {"name": "BG2 R=1/2", "bg": 2, "a": 552, "e": 1136, "sum_product_db": 1.91, "model_db": 2.04},
]

# Recommended LLR shift and job offset per code, used with the adjustment table of the code's graph. BG2 rate 1/2
# moved from shift 2 offset 1 to shift 1 offset 2 once the table was in place (--tune-table).
SETTINGS = {
    "BG1 R=1/3": {"shift": 1, "offset": 2},
    "BG1 R=2/3": {"shift": 1, "offset": 2},
    "BG2 R=1/5": {"shift": 1, "offset": 2},
    "BG2 R=1/2": {"shift": 1, "offset": 2},
}

# Offset adjustment per base-graph row, one table per graph for both of its codes. A layer runs at
# min(max(offset + adjustment, 0), 15). Both were chosen on the tuning seeds by --tune-table --tune-frames 8000
# --tune-offset-db 0.2. BG2 then took --tune-classes fine, and from that table one sweep of --tune-classes rows
# --tune-from-table.
ADJUST_MIN, ADJUST_MAX = -8, 7
LAYER_OFFSET_MAX = 15
OFFSET_ADJUST = {
    1: (1, 1, 1, 1, -2, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0,
        0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0),
    2: (1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, -1, 0,
        0, -1, 0, -1, 0, -1, 0, -1, 0, 0, 0, -1, 0, -1, 0, 0, 0, 0),
}


def recommended(code):
    """Recommended setting of a code: shift, job offset, its graph's table, the demapper scale and the min1
    correction, which is on as the core has it after reset."""
    return dict(SETTINGS[code["name"]], adjust=OFFSET_ADJUST[code["bg"]], scale=None, demapper=DEMAPPER_SCALE,
                correction=True)

# Recommended layer-skipping threshold per base graph, chosen on the tuning seeds by --tune-skip. The skipping
# case of the gap run repeats the model with it and limits the loss against skipping off at FER 1e-2.
SKIP_THR = {1: 4, 2: 4}
SKIP_LOSS_DB = 0.05
SKIP_CANDIDATES = (4, 6, 8, 10, 12, 14, 16, 20, 24, 31)

# Candidate settings for the high-rate code of each graph in --tune-table
TABLE_SHIFTS = (1, 2)
TABLE_OFFSETS = (0, 1, 2, 3, 4)


SEED_SETS = {"tune": 1, "eval": 2}
CHUNK = 500


def code_by_name(name):
    return next(code for code in CODES if code["name"] == name)


def code_params(code, rv=0):
    desc = {"opcode": 1, "bg2": int(code["bg"] == 2), "A": code["a"], "G": code["e"], "Qm": 2, "NL": 1,
            "rv": rv, "lbrm_en": 0, "tbs_lbrm": 0, "max_iter": MAX_ITER, "pool_en": 0, "iter_cap": 0,
            "harq_en": 0, "harq_addr": 0}
    tbp = params.derive(desc)
    assert not tbp["ERR"], tbp["error"]
    assert tbp["ZC"] == code.get("zc", ZC) and tbp["C"] == 1, code["name"]
    return tbp


def chunk_seed(code, seed_set, chunk):
    return zlib.crc32(f"{code['name']} {SEED_SETS[seed_set]} {chunk}".encode())


def channel_frames(code, snr_db, seed, frames):
    """Codewords and channel LLRs in codeword order for QPSK over AWGN at Es/N0 = snr_db.

    The bits and the unit noise depend on the seed only, so every SNR point and every decoder sees the same
    frames and the same noise shape, scaled to the SNR.
    """
    tbp = code_params(code)
    bg, zc, e = code["bg"], tbp["ZC"], code["e"]
    rng = np.random.default_rng(seed)
    length = graph.COLUMNS[bg] * zc
    order = ratematch.selection(e, tbp["K0"], tbp["NCB"], ratematch.filler_range(tbp)) + 2 * zc
    assert len(np.unique(order)) == e, "the FER codes carry no repetition"
    bits = np.zeros((frames, tbp["K"]), dtype=np.uint8)
    bits[:, :tbp["KPRIME"]] = rng.integers(0, 2, (frames, tbp["KPRIME"]))
    codewords = encode.encode(bits, bg, zc)
    noise = rng.standard_normal((frames, e))

    # Send each coded bit on one QPSK component of amplitude 1/sqrt(2)
    n0 = 10 ** (-snr_db / 10)
    received = (1 - 2 * codewords[:, order].astype(float)) / math.sqrt(2) + math.sqrt(n0 / 2) * noise
    llr = np.zeros((frames, length))
    llr[:, order] = 2 * math.sqrt(2) * received / n0
    filler = np.zeros(length, dtype=bool)
    filler[tbp["KPRIME"]:tbp["K"]] = True
    return tbp, codewords, llr, filler


def soft_bits(llr, filler, scale=DEMAPPER_SCALE):
    """8-bit soft bits as rate recovery hands them to a core, fillers at +127."""
    soft = np.clip(np.round(llr * scale), -127, 127).astype(np.int64)
    soft[:, filler] = 127
    return soft


def layer_offsets(bg, offset, adjust):
    """Offset of every base-graph row from the job's offset and the graph's adjustment table."""
    assert len(adjust) == graph.ROWS[bg], f"BG{bg} takes {graph.ROWS[bg]} adjustments"
    assert all(ADJUST_MIN <= value <= ADJUST_MAX for value in adjust), adjust
    return [min(max(offset + value, 0), LAYER_OFFSET_MAX) for value in adjust]


@lru_cache(maxsize=None)
def degree_one_positions(bg):
    """Position in its row, in column order, of the edge on a degree-one column, or -1 on rows without one."""
    degree = np.zeros(graph.COLUMNS[bg], dtype=np.int64)
    for _, col, _ in graph.edges(bg):
        degree[col] += 1
    positions = []
    for _, cols, _ in graph.row_edges(bg, ZC):
        single = np.nonzero(degree[cols] == 1)[0]
        assert len(single) <= 1
        positions.append(int(single[0]) if len(single) else -1)
    return positions


def fast_min_sum(channel, bg, zc, max_iter, offset, et_en=True, correction=True, adjust=None, scale=None,
                 order=None, skip_thr=0, skip_counts=None):
    """Layered offset min-sum of decoder.decode_batch over frames in the last axis.

    With the defaults this is the model's decoder, checked bit-exact by the short FER test. offset is the job's
    offset, or a sequence indexed by base-graph row. adjust is the graph's adjustment table and scale its three
    check-node scale class codes, applied as the core does. correction switches the min1 correction, and order
    replaces the model's layer order. skip_thr is the layer-skipping threshold (0 for none), and skip_counts, when
    given, is an int64 array of shape (frames, 2) that receives the skipped layer processings and skipped edges of
    every frame.
    """
    if adjust is not None:
        offset = layer_offsets(bg, offset, adjust)
    scales = decoder.layer_scales(bg, scale)
    order = decoder.layer_order(bg) if order is None else order
    channel = np.asarray(channel, dtype=np.int16)
    frames = channel.shape[0]
    rows = graph.row_edges(bg, zc)
    index = graph.row_index(bg, zc)
    edge_count = sum(len(r[0]) for r in rows)
    mag_max, post_max = decoder.MAG_MAX, decoder.POST_MAX
    sign_shift = np.iinfo(np.int16).bits - 1
    lower_low, lower_high = decoder.LOWER_GAPS

    posterior_all = channel.T.copy()
    messages_all = np.zeros((edge_count, zc, frames), dtype=np.int16)
    iterations = np.zeros(frames, dtype=np.int64)
    converged = np.zeros(frames, dtype=bool)
    live = np.arange(frames)
    post = posterior_all
    msg = messages_all

    # Settled flags of the two most recent processings of every layer, and the clean flag of the last iteration
    single = degree_one_positions(bg)
    settled_last = np.zeros((graph.ROWS[bg], frames), dtype=bool)
    settled_before = np.zeros((graph.ROWS[bg], frames), dtype=bool)
    clean_before = np.zeros(frames, dtype=bool)
    if skip_counts is not None:
        assert skip_counts.shape == (frames, 2) and skip_counts.dtype == np.int64
        skip_counts[:] = 0
    for iteration in range(1, max_iter + 1):
        clean = np.ones(len(live), dtype=bool)
        skipped_any = np.zeros(len(live), dtype=bool)
        may_skip = skip_thr != 0 and iteration % 2 == 0 and iteration >= 4
        for layer in order:
            edges_of_row = slice(rows[layer][0][0], rows[layer][0][-1] + 1)
            variables = index[layer]

            # Leave the layer out of the frames whose last two processings of it were settled
            pick, post_index = slice(None), variables
            if may_skip:
                skip = settled_last[layer, live] & settled_before[layer, live]
                if skip.any():
                    skipped_any |= skip
                    if skip_counts is not None:
                        skip_counts[live[skip], 0] += 1
                        skip_counts[live[skip], 1] += len(rows[layer][0])
                    if skip.all():
                        continue
                    pick, post_index = np.nonzero(~skip)[0], variables[..., None]

            # Read phase
            read = post[post_index, pick]
            q = read - msg[edges_of_row, :, pick]
            np.clip(q, -post_max, post_max, out=q)
            magnitude = np.abs(q)
            np.clip(magnitude, 0, mag_max, out=magnitude)
            check_bad = (np.bitwise_xor.reduce(read, axis=0) < 0).any(axis=0)

            # Find min1 and min2, min1 held by the first of equal magnitudes in the core's read order
            reads = decoder.read_positions(bg, layer)
            min1 = magnitude[reads[0]].copy()
            min2 = np.full_like(min1, mag_max + 1)
            holder = np.full(min1.shape, reads[0], dtype=np.int16)
            for position in reads[1:]:
                np.minimum(min2, np.maximum(min1, magnitude[position]), out=min2)
                np.copyto(holder, position, where=magnitude[position] < min1)
                np.minimum(min1, magnitude[position], out=min1)
            is_min = np.arange(magnitude.shape[0], dtype=np.int16)[:, None, None] == holder

            # Settle the layer on the smallest magnitude off its degree-one edge and a zero parity in every lane
            if skip_thr:
                smallest = np.where(holder == single[layer], min2, min1) if single[layer] >= 0 else min1
                frames_read = live[pick]
                settled_before[layer, frames_read] = settled_last[layer, frames_read]
                settled_last[layer, frames_read] = (smallest >= skip_thr).all(axis=0) & ~check_bad

            # Raise or lower the offset of the min1 messages by the gap to min2
            layer_offset = int(offset[layer]) if np.ndim(offset) else offset
            if correction:
                gap = min2 - min1
                known = min2 < mag_max
                tied = known & (gap == decoder.RAISE_GAP)
                wide = known & (gap >= lower_low) & (gap <= lower_high)
                raised = min(layer_offset + 1, LAYER_OFFSET_MAX)
                lowered = max(layer_offset - 1, 0)
                min1_offset = np.where(tied, raised, np.where(wide, lowered, layer_offset)).astype(np.int16)
            else:
                min1_offset = layer_offset

            # Scale both minima and take their offsets off, the min2 message at the layer offset
            if scales[layer]:
                min1 = decoder.scale_magnitude(min1, scales[layer])
                min2 = decoder.scale_magnitude(min2, scales[layer])
            min1 = np.clip(min1 - min1_offset, 0, None)
            min2 = np.clip(min2 - layer_offset, 0, None)
            new_message = min1 + is_min * (min2 - min1)

            # Negate where the other signs are odd, as (x ^ -1) + 1
            odd = (q ^ np.bitwise_xor.reduce(q, axis=0)) >> sign_shift
            new_message ^= odd
            new_message -= odd

            # Write phase
            q += new_message
            np.clip(q, -post_max, post_max, out=q)
            msg[edges_of_row, :, pick] = new_message
            post[post_index, pick] = q

            # Convergence terms
            sign_flip = ((q ^ read) < 0).any(axis=(0, 1))
            clean[pick] &= ~(check_bad | sign_flip)

        # Require a clean previous iteration as well when a layer was left out
        done = clean & (~skipped_any | clean_before[live])
        clean_before[live] = clean
        iterations[live] = iteration
        converged[live] = done
        if et_en and done.any():
            posterior_all[:, live] = post
            messages_all[:, :, live] = msg
            keep = ~done
            live = live[keep]
            post = post[:, keep]
            msg = msg[:, :, keep]
            if not len(live):
                break
    posterior_all[:, live] = post
    return posterior_all.T, iterations, converged


def decode_model(code, llr, filler, shift, offset, demapper=DEMAPPER_SCALE, adjust=None, scale=None, correction=True,
                 order=None, floor=False, skip_thr=0, et_en=True, statistics=None):
    """Hard decisions of the fixed-point decoder on 8-bit soft bits, as a core loads them.

    demapper is the soft-bit scale of the channel LLRs. adjust is an offset adjustment table for the code's
    graph (none gives one offset in every layer) and scale its check-node scale class codes (none gives 1).
    correction, order, skip_thr and et_en are those of fast_min_sum. floor quantizes with the arithmetic shift
    that the core used before it rounded half away from zero. statistics, when given, is a dict that receives
    the iterations and skip counts of every frame.
    """
    if floor:
        channel = np.clip(soft_bits(llr, filler, demapper) >> shift, -decoder.CH_MAX, decoder.CH_MAX)
        channel[:, filler] = decoder.CH_MAX
    else:
        channel = decoder.quantize(soft_bits(llr, filler, demapper), filler[None, :], shift)
    skip_counts = np.zeros((len(channel), 2), dtype=np.int64)
    posterior, iterations, _ = fast_min_sum(channel, code["bg"], code.get("zc", ZC), MAX_ITER, offset, et_en=et_en,
                                            correction=correction, adjust=adjust, scale=scale, order=order,
                                            skip_thr=skip_thr, skip_counts=skip_counts)
    if statistics is not None:
        statistics.update(iterations=iterations, skipped_layers=skip_counts[:, 0], skipped_edges=skip_counts[:, 1])
    return (posterior < 0).astype(np.uint8)


def decode_sum_product(code, llr, filler, order=None):
    """Floating-point layered sum-product in the model's layer order (or the given one), stopped by the model's
    convergence rule."""
    bg, zc = code["bg"], ZC
    rows = graph.row_edges(bg, zc)
    index = graph.row_index(bg, zc)
    edge_count = sum(len(r[0]) for r in rows)
    posterior_all = llr.T.copy()
    posterior_all[filler] = FILLER_FLOAT_LLR
    post = posterior_all
    msg = np.zeros((edge_count, zc, len(llr)))
    live = np.arange(len(llr))
    for _ in range(MAX_ITER):
        clean = np.ones(len(live), dtype=bool)
        for layer in decoder.layer_order(bg) if order is None else order:
            edges_of_row = rows[layer][0]
            variables = index[layer]
            read = post[variables]
            q = read - msg[edges_of_row]

            # Combine the other edges in the log-tanh domain, in single precision for speed
            phi = -np.log(np.tanh(np.clip(np.abs(q), 1e-12, 30.0).astype(np.float32) / 2))
            others = np.clip(phi.sum(axis=0) - phi, 1e-12, 30.0)
            negative = q < 0
            odd = np.bitwise_xor.reduce(negative, axis=0) ^ negative
            new_message = -np.log(np.tanh(others / 2)) * (1.0 - 2.0 * odd)
            written = q + new_message
            msg[edges_of_row] = new_message
            post[variables] = written

            read_hard = read < 0
            check_bad = np.bitwise_xor.reduce(read_hard, axis=0).any(axis=0)
            sign_flip = ((written < 0) != read_hard).any(axis=(0, 1))
            clean &= ~(check_bad | sign_flip)
        if clean.any():
            posterior_all[:, live] = post
            keep = ~clean
            live = live[keep]
            post = post[:, keep]
            msg = msg[:, :, keep]
            if not len(live):
                break
    posterior_all[:, live] = post
    return (posterior_all.T < 0).astype(np.uint8)


def decode_py3gpp_fast(code, llr, filler):
    """py3gpp's default decoder (layered, plain min-sum, rows in natural order) over frames in the last axis.

    It repeats the floating-point operations of nrLDPCDecode in the same order, so the result is bit-exact
    with it, which the short FER test checks.
    """
    bg, zc = code["bg"], ZC
    rows = graph.row_edges(bg, zc)
    index = graph.row_index(bg, zc)
    edge_count = sum(len(r[0]) for r in rows)
    post = llr.T.copy()
    post[filler] = FILLER_FLOAT_LLR
    msg = np.zeros((edge_count, zc, len(llr)))

    # Drop the messages of edges with V = Zc + 1, because nrLDPCDecode rotates them back by -1, which its
    # shift helper takes as an empty circulant
    ils = graph.set_index(zc)
    dropped = np.array([values[ils] == zc + 1 for _, _, values in graph.edges(bg)])
    for _ in range(MAX_ITER):
        for layer in range(graph.ROWS[bg]):
            edges_of_row = rows[layer][0]
            variables = index[layer]
            q = post[variables] - msg[edges_of_row]
            magnitude = np.abs(q)
            position = np.argmin(magnitude, axis=0)[None]
            min1 = np.take_along_axis(magnitude, position, axis=0)
            masked = magnitude.copy()
            np.put_along_axis(masked, position, np.inf, axis=0)
            min2 = masked.min(axis=0, keepdims=True)
            new_message = np.repeat(min1, len(edges_of_row), axis=0)
            np.put_along_axis(new_message, position, min2, axis=0)
            negative = q < 0
            odd = np.bitwise_xor.reduce(negative, axis=0) ^ negative
            new_message *= 1.0 - 2.0 * odd
            new_message[dropped[edges_of_row]] = 0.0
            msg[edges_of_row] = new_message
            post[variables] = q + new_message
    return (post.T < 0).astype(np.uint8)


def decode_py3gpp(code, llr, filler):
    """py3gpp's nrLDPCDecode itself, one frame at a time."""
    from py3gpp.nrLDPCDecode import nrLDPCDecode
    values = llr.copy()
    values[:, filler] = FILLER_FLOAT_LLR
    hard, _ = nrLDPCDecode(values[:, 2 * ZC:].T.copy(), code["bg"], MAX_ITER)
    return hard.T.astype(np.uint8)


# Curves of the fixed-point decoder, which the peer cache never keeps
FIXED_POINT = ("model", "skipping")


def run_chunk(job):
    """Indices of the frames of one chunk that one decoder gets wrong."""
    code, decoder_name, setting, seed_set, snr_db, chunk, frames = job[:7]
    cache = job[7] if len(job) > 7 else None

    # Reuse a peer's errors from an earlier run, because they never depend on the setting
    if cache and decoder_name not in FIXED_POINT:
        name = f"{code['name']} {decoder_name} {seed_set} {snr_db:.2f} {chunk} {frames}"
        if decoder_name == "sum-product":
            order = setting.get("order") or decoder.layer_order(code["bg"])
            name += f" order {zlib.crc32(str(list(order)).encode()):08x}"
        path = Path(cache) / (name.replace("/", "_").replace(" ", "_").replace("=", "") + ".npy")
        if path.exists():
            return np.load(path)
        wrong = run_chunk(job[:7])
        path.parent.mkdir(parents=True, exist_ok=True)
        np.save(path, wrong)
        return wrong

    tbp, codewords, llr, filler = channel_frames(code, snr_db, chunk_seed(code, seed_set, chunk), frames)
    if decoder_name in FIXED_POINT:
        hard = decode_model(code, llr, filler, **setting)
    elif decoder_name == "sum-product":
        hard = decode_sum_product(code, llr, filler, setting.get("order"))
    else:
        hard = decode_py3gpp_fast(code, llr, filler)
    kprime = tbp["KPRIME"]
    wrong = np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1)
    return np.nonzero(wrong)[0] + chunk * frames


class Curve:
    """Per-frame errors of one decoder at a set of SNR points on one frame stream."""

    def __init__(self, pool, code, decoder_name, setting, seed_set, log, cache=None):
        self.pool, self.code, self.decoder_name = pool, code, decoder_name
        self.setting, self.seed_set, self.log, self.cache = setting, seed_set, log, cache
        self.points = {}

    def measure(self, snr_db, min_errors, max_frames):
        key = round(snr_db, 2)
        errors, frames = self.points.get(key, (np.zeros(0, dtype=np.int64), 0))
        added = False
        while len(errors) < min_errors and frames < max_frames:
            chunks = range(frames // CHUNK, frames // CHUNK + 2)
            errors = np.concatenate([errors] + self.chunk_errors(key, chunks))
            frames += CHUNK * len(chunks)
            added = True
        self.points[key] = (errors, frames)
        if added:
            self.log(f"  {self.decoder_name:11s} {self.code['name']}: Es/N0 {key:5.2f} dB  "
                     f"FER {len(errors)}/{frames} = {len(errors) / frames:.4f}")
        return len(errors) / frames

    def chunk_errors(self, snr_db, chunks):
        jobs = [(self.code, self.decoder_name, self.setting, self.seed_set, snr_db, chunk, CHUNK, self.cache)
                for chunk in chunks]
        return self.pool.map(run_chunk, jobs)

    def coarse(self, start, step, scout_errors, scout_frames):
        """Lower of two points step apart on either side of FER 1e-2."""
        snr_db = start
        above = self.measure(snr_db, scout_errors, scout_frames) > TARGET_FER
        for _ in range(20):
            following = snr_db + step if above else snr_db - step
            if (self.measure(following, scout_errors, scout_frames) > TARGET_FER) != above:
                return min(snr_db, following)
            snr_db = following
        raise RuntimeError(f"{self.decoder_name} {self.code['name']}: FER {TARGET_FER} not bracketed")

    def bracket(self, start, step, min_errors, max_frames, scout_errors, scout_frames):
        """Adjacent SNR points on either side of FER 1e-2, both measured to min_errors."""
        snr_db = self.coarse(start, 3 * step, scout_errors, 2 * CHUNK)
        for _ in range(40):
            upper = snr_db + step
            if self.measure(snr_db, scout_errors, scout_frames) <= TARGET_FER:
                snr_db -= step
                continue
            if self.measure(upper, scout_errors, scout_frames) > TARGET_FER:
                snr_db = upper
                continue
            if (self.measure(snr_db, min_errors, max_frames) > TARGET_FER
                    and self.measure(upper, min_errors, max_frames) <= TARGET_FER):
                return round(snr_db, 2), round(upper, 2)
        raise RuntimeError(f"{self.decoder_name} {self.code['name']}: FER {TARGET_FER} not bracketed")


def crossing(rates, low, high):
    """SNR of FER 1e-2 by linear interpolation of log FER between two points."""
    target = math.log10(TARGET_FER)
    log_low = np.log10(np.maximum(rates[0], 1e-9))
    log_high = np.log10(np.maximum(rates[1], 1e-9))
    slope = np.where(log_low > log_high, log_low - log_high, np.nan)
    return low + (high - low) * (log_low - target) / slope


def point_rates(curve, bracket, weights):
    """FER at both bracket points, under bootstrap weights over frames (one row per replicate)."""
    rates = []
    for snr_db in bracket:
        errors, frames = curve.points[snr_db]
        rates.append(weights[:, errors].sum(axis=1) / weights[:, :frames].sum(axis=1))
    return rates


def gap_interval(model, model_bracket, peer, peer_bracket, replicates=2000, seed=7):
    """Gap at FER 1e-2 and its 95 % interval by Poisson bootstrap over frames.

    Every decoder and SNR point uses the same frame stream, so one weight per frame index keeps the pairing.
    """
    frames = max(f for _, f in list(model.points.values()) + list(peer.points.values()))
    ones = np.ones((1, frames))
    gap = (crossing(point_rates(model, model_bracket, ones), *model_bracket)
           - crossing(point_rates(peer, peer_bracket, ones), *peer_bracket))[0]

    # Keep the weights in single precision, where their sums stay exact integers
    weights = np.random.default_rng(seed).poisson(1.0, (replicates, frames)).astype(np.float32)
    samples = (crossing(point_rates(model, model_bracket, weights), *model_bracket)
               - crossing(point_rates(peer, peer_bracket, weights), *peer_bracket))
    low, high = np.nanpercentile(samples, [2.5, 97.5])
    return gap, low, high


def describe(setting):
    table = "no table" if setting["adjust"] is None else "adjustment table"
    text = f"shift {setting['shift']}, offset {setting['offset']}, {table}, demapper scale {setting['demapper']:g}"
    if setting.get("scale") is not None:
        text += f", check-node scale codes {' '.join(str(code) for code in setting['scale'])}"
    if not setting.get("correction", True):
        text += ", no min1 correction"
    if setting.get("floor"):
        text += ", floor quantizer"
    if setting.get("order") is not None:
        text += f", layer order {','.join(str(row) for row in setting['order'])}"
    if setting.get("skip_thr"):
        text += f", skip_thr {setting['skip_thr']}"
    if not setting.get("et_en", True):
        text += ", early termination off"
    return text


def chosen_setting(code, args):
    """The recommended setting of a code with the overrides given on the command line."""
    setting = recommended(code)
    for name in ("shift", "offset", "demapper"):
        if getattr(args, name) is not None:
            setting[name] = getattr(args, name)
    if args.scale is not None:
        setting["scale"] = tuple(args.scale)
    if args.no_table:
        setting["adjust"] = None
    if args.no_correction:
        setting["correction"] = False
    if args.floor:
        setting["floor"] = True
    if args.order is not None:
        setting["order"] = [int(row) for row in args.order.split(",")]
        assert sorted(setting["order"]) == list(range(graph.ROWS[code["bg"]])), "not a layer order of the graph"
    return setting


def evaluate(args, log):
    rows = []
    with Pool(args.workers) as pool:
        for code in [code_by_name(name) for name in args.codes]:
            setting = chosen_setting(code, args)
            log(f"fer: {code['name']}, A={code['a']}, E={code['e']}, Zc={ZC}, {args.seeds} seeds, "
                f"BG{code['bg']} {describe(setting)}")
            curves = {}
            brackets = {}
            peers = ["sum-product"] + (["py3gpp"] if args.py3gpp else [])
            start = round(code["sum_product_db"], 1) - args.step
            skip_thr = skip_threshold(code, args)
            fixed = ["model", "skipping"] if args.skip and skip_thr else ["model"]
            for name in ["sum-product"] + fixed + peers[1:]:
                peer_setting = dict(setting, order=None) if args.peer_model_order else setting
                if name == "skipping":
                    log(f"fer: {code['name']}: skipping case at skip_thr {skip_thr}")
                    curves[name] = Curve(pool, code, name, dict(setting, skip_thr=skip_thr), args.seeds, log)
                else:
                    curves[name] = Curve(pool, code, name, setting if name == "model" else peer_setting, args.seeds,
                                         log, args.peer_cache)
                errors = args.errors if name != "py3gpp" else args.peer_errors
                brackets[name] = curves[name].bracket(start, args.step, errors, args.max_frames, args.scout_errors,
                                                      args.scout_frames)
                start = brackets[name][0]
            result = {"code": code["name"], "setting": setting, "skip_thr": skip_thr if args.skip else None}
            for name in peers:
                result[name] = gap_interval(curves["model"], brackets["model"], curves[name], brackets[name])
            if "skipping" in curves:
                result["skip loss"] = gap_interval(curves["skipping"], brackets["skipping"], curves["model"],
                                                   brackets["model"])
                result["skip gap"] = gap_interval(curves["skipping"], brackets["skipping"], curves["sum-product"],
                                                  brackets["sum-product"])
                loss, low, high = result["skip loss"]
                log(f"fer: {code['name']}: skip_thr {skip_thr} loss {loss:.3f} dB (95 % {low:.3f} to {high:.3f})")
            for name in curves:
                points = [curves[name].points[snr_db] for snr_db in brackets[name]]
                ones = np.ones((1, max(frames for _, frames in points)))
                result[f"{name} snr"] = crossing(point_rates(curves[name], brackets[name], ones), *brackets[name])[0]
                result[f"{name} errors"] = min(len(errors) for errors, _ in points)
            rows.append(result)
            for name in peers:
                gap, low, high = result[name]
                log(f"fer: {code['name']}: model {result['model snr']:.3f} dB, {name} {result[f'{name} snr']:.3f} dB, "
                    f"gap {gap:.3f} dB (95 % {low:.3f} to {high:.3f}), at least {result[f'{name} errors']} and "
                    f"{result['model errors']} errors per bracket point")
    return rows


def report(rows, log):
    """Print the figures and return whether every gap to sum-product and its whole interval meet the limit."""
    print()
    for bg in sorted({code_by_name(row["code"])["bg"] for row in rows}):
        print(f"BG{bg} offset adjustments by row: {' '.join(str(value) for value in OFFSET_ADJUST[bg])}")
    print("Es/N0 in dB at FER 1e-2, gaps of the model with 95 % bootstrap intervals")
    print(f"{'Code':10s} {'shift':>5s} {'off':>4s} {'model':>7s} {'sum-prod':>8s} {'gap':>6s} {'interval':>16s} "
          f"{'py3gpp':>7s} {'gap':>6s} {'interval':>16s}")
    passed = True
    for row in rows:
        gap, low, high = row["sum-product"]
        passed &= bool(gap <= GAP_LIMIT_DB and high <= GAP_LIMIT_DB)
        line = (f"{row['code']:10s} {row['setting']['shift']:5d} {row['setting']['offset']:4d} "
                f"{row['model snr']:7.3f} {row['sum-product snr']:8.3f} {gap:6.3f} {f'{low:.3f} to {high:.3f}':>16s}")
        if "py3gpp" in row:
            peer_gap, peer_low, peer_high = row["py3gpp"]
            line += f" {row['py3gpp snr']:7.3f} {peer_gap:6.3f} {f'{peer_low:.3f} to {peer_high:.3f}':>16s}"
        print(line)
    print()
    worst = max(row["sum-product"][2] for row in rows)
    log(f"fer: largest upper bound of a gap to sum-product {worst:.3f} dB, limit {GAP_LIMIT_DB} dB: "
        f"{'pass' if passed else 'FAIL'}")
    return passed


def skip_threshold(code, args):
    """skip_thr of the code's graph, from the command line or the recommended table."""
    return SKIP_THR[code["bg"]] if args.skip_thr is None else args.skip_thr


def skip_report(rows, log):
    """Print the skipping figures and return whether every code meets the loss limit and keeps its gap."""
    print()
    print("Es/N0 in dB at FER 1e-2 with layer skipping, loss against skipping off and gaps to sum-product with 95 % "
          "bootstrap intervals")
    print(f"{'Code':10s} {'thr':>3s} {'off':>7s} {'on':>7s} {'loss':>6s} {'interval':>16s} {'gap off':>7s} "
          f"{'interval':>16s} {'gap on':>6s} {'interval':>16s} {'errors':>6s}")
    passed = True
    for row in rows:
        gap, low, high = row["sum-product"]
        if not row["skip_thr"]:
            print(f"{row['code']:10s} {0:3d} {row['model snr']:7.3f} {'':7s} skipping off")
            continue
        loss, loss_low, loss_high = row["skip loss"]
        skip_gap, skip_low, skip_high = row["skip gap"]
        met = bool(loss <= SKIP_LOSS_DB and loss_high <= SKIP_LOSS_DB)
        if gap <= GAP_LIMIT_DB and high <= GAP_LIMIT_DB:
            met &= bool(skip_gap <= GAP_LIMIT_DB and skip_high <= GAP_LIMIT_DB)
        passed &= met
        print(f"{row['code']:10s} {row['skip_thr']:3d} {row['model snr']:7.3f} {row['skipping snr']:7.3f} "
              f"{loss:6.3f} {f'{loss_low:.3f} to {loss_high:.3f}':>16s} {gap:7.3f} {f'{low:.3f} to {high:.3f}':>16s} "
              f"{skip_gap:6.3f} {f'{skip_low:.3f} to {skip_high:.3f}':>16s} {row['skipping errors']:6d}"
              f"{'' if met else '  FAIL'}")
    print()
    log(f"fer: skipping loss within {SKIP_LOSS_DB} dB and gaps kept within {GAP_LIMIT_DB} dB: "
        f"{'pass' if passed else 'FAIL'}")
    return passed


def run_skip_chunk(job):
    """Frame errors, iterations and skipped edges of one chunk at every threshold, all on the same frames."""
    code, setting, thresholds, seed_set, snr_db, chunk, frames = job
    tbp, codewords, llr, filler = channel_frames(code, snr_db, chunk_seed(code, seed_set, chunk), frames)
    kprime = tbp["KPRIME"]
    result = {}
    for skip_thr in thresholds:
        statistics = {}
        hard = decode_model(code, llr, filler, **dict(setting, skip_thr=skip_thr), statistics=statistics)
        wrong = np.nonzero(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1))[0] + chunk * frames
        result[skip_thr] = (wrong, statistics["iterations"], statistics["skipped_edges"])
    return result


def tune_skip(args, log):
    """Loss of every candidate skip_thr on the tuning seeds at two points around each code's crossing, its skipped
    edges 1 dB higher with early termination off, and the recommended value per graph: the most skipped edges whose
    loss and interval stay within the margin on every code."""
    thresholds = [0] + list(args.skip_candidates)
    chunks = range(args.tune_frames // CHUNK)
    with Pool(args.workers) as pool:
        for bg in args.graphs:
            edges = sum(len(r[0]) for r in graph.row_edges(bg, ZC))
            codes = [code for code in CODES if code["bg"] == bg and code["name"] in args.codes]
            figures = {skip_thr: [] for skip_thr in thresholds[1:]}
            for code in codes:
                setting = chosen_setting(code, args)
                points = (round(code["model_db"] - args.step / 2, 2), round(code["model_db"] + args.step / 2, 2))
                log(f"tune-skip: {code['name']} at {points[0]:.2f} and {points[1]:.2f} dB, {len(chunks) * CHUNK} "
                    f"tuning frames per point, {describe(setting)}")
                curves = {skip_thr: Curve(pool, code, f"skip_thr {skip_thr}", setting, "tune", log)
                          for skip_thr in thresholds}
                processed = {skip_thr: 0 for skip_thr in thresholds}
                skipped = {skip_thr: 0 for skip_thr in thresholds}
                for snr_db in points:
                    jobs = [(code, setting, thresholds, "tune", snr_db, chunk, CHUNK) for chunk in chunks]
                    results = pool.map(run_skip_chunk, jobs)
                    for skip_thr in thresholds:
                        wrong = np.concatenate([result[skip_thr][0] for result in results])
                        iterations = sum(int(result[skip_thr][1].sum()) for result in results)
                        skipped_edges = sum(int(result[skip_thr][2].sum()) for result in results)
                        curves[skip_thr].points[snr_db] = (wrong, len(chunks) * CHUNK)
                        processed[skip_thr] += iterations * edges - skipped_edges
                        skipped[skip_thr] += skipped_edges
                    counts = [f"{skip_thr}: {len(curves[skip_thr].points[snr_db][0])}" for skip_thr in thresholds]
                    log(f"  {code['name']} at {snr_db:.2f} dB: frame errors " + ", ".join(counts))

                # Count the skipped edges with early termination off 1 dB above the crossing, as at the core's budget
                high_db = round(code["model_db"] + BUDGET_ABOVE_DB, 2)
                jobs = [(code, dict(setting, et_en=False), thresholds, "tune", high_db, chunk, CHUNK)
                        for chunk in range(max(1, len(chunks) // 5))]
                results = pool.map(run_skip_chunk, jobs)
                saved = {}
                for skip_thr in thresholds:
                    iterations = np.concatenate([result[skip_thr][1] for result in results])
                    fraction = np.concatenate([result[skip_thr][2] for result in results]) / (iterations * edges)
                    saved[skip_thr] = fraction.mean()
                log(f"  {code['name']} at {high_db:.2f} dB, {len(jobs) * CHUNK} frames, early termination off: skipped "
                    "edges per code block " + ", ".join(f"{skip_thr}: {100 * saved[skip_thr]:.1f} %"
                                                        for skip_thr in thresholds[1:]))

                for skip_thr in thresholds[1:]:
                    loss = gap_interval(curves[skip_thr], points, curves[0], points)
                    change = processed[skip_thr] / processed[0] - 1
                    share = skipped[skip_thr] / (processed[skip_thr] + skipped[skip_thr])
                    figures[skip_thr].append((code["name"], loss, saved[skip_thr]))
                    log(f"  {code['name']} skip_thr {skip_thr:2d}: loss {loss[0]:6.3f} dB (95 % {loss[1]:6.3f} to "
                        f"{loss[2]:6.3f}), at the crossing {100 * share:.1f} % of the edges of the iterations run "
                        f"skipped and edges processed {100 * change:+.1f} % against skipping off")

            # Keep the value that saves the most edges with every code's loss and interval inside the margin
            passing = []
            for skip_thr, rows in figures.items():
                inside = all(loss[0] <= args.skip_margin and loss[2] <= args.skip_margin for _, loss, _ in rows)
                mean_saving = sum(saving for _, _, saving in rows) / len(rows)
                log(f"tune-skip: BG{bg} skip_thr {skip_thr:2d}: mean skipped edges {100 * mean_saving:.1f} % with "
                    f"early termination off, worst upper end of the loss {max(loss[2] for _, loss, _ in rows):.3f} dB"
                    f"{'' if inside else f', outside {args.skip_margin} dB'}")
                if inside:
                    passing.append((mean_saving, skip_thr))
            chosen = max(passing)[1] if passing else 0
            log(f"tune-skip: BG{bg} recommended skip_thr {chosen}")
    log(f"tune-skip: took {processor_seconds():.0f} s of processor time")


# The core's budget point of layer skipping: one rate-1/3 and one rate-1/5 code block at Zc 384 with K' = K and
# E = Ncb = N, decoded with the settings of the Zc 64 code of the same graph and rate. BG2 takes CRC16, so A = 3824.
BUDGET_CODES = [
    {"name": "BG1 R=1/3 Zc 384", "bg": 1, "a": 8424, "e": 25344, "zc": 384, "like": "BG1 R=1/3", "start_db": -1.0},
    {"name": "BG2 R=1/5 Zc 384", "bg": 2, "a": 3824, "e": 19200, "zc": 384, "like": "BG2 R=1/5", "start_db": -3.4},
]
BUDGET_ABOVE_DB = 1.0
BUDGET_CHUNK = 100


def run_budget_chunk(job):
    """Frame errors, iterations and skipped edges of one chunk with skipping off and on, early termination off and
    on, all on the same frames, and the skipped edges up to iterations 4 and 6 with early termination off."""
    code, setting, skip_thr, seed_set, snr_db, chunk, frames = job
    tbp, codewords, llr, filler = channel_frames(code, snr_db, chunk_seed(code, seed_set, chunk), frames)
    kprime = tbp["KPRIME"]
    result = {}
    for et_en in (False, True):
        for thr in (0, skip_thr):
            statistics = {}
            hard = decode_model(code, llr, filler, **dict(setting, skip_thr=thr, et_en=et_en), statistics=statistics)
            errors = int(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1).sum())
            result[et_en, thr] = (errors, statistics["iterations"], statistics["skipped_edges"])

    # Decode again with 4 and 6 iterations, which repeats the first iterations exactly, to split the skips
    channel = decoder.quantize(soft_bits(llr, filler, setting["demapper"]), filler[None, :], setting["shift"])
    for limit in (4, 6):
        counts = np.zeros((frames, 2), dtype=np.int64)
        fast_min_sum(channel, code["bg"], code["zc"], limit, setting["offset"], et_en=False, adjust=setting["adjust"],
                     skip_thr=skip_thr, skip_counts=counts)
        result["up to", limit] = counts[:, 1]
    return result


def skip_budget(args, log):
    """Skipped-edge fraction of the model at Zc 384, 1 dB above the Es/N0 where the model without skipping crosses
    FER 1e-2 with early termination off, with early termination off and on."""
    with Pool(args.workers) as pool:
        for code in [code for code in BUDGET_CODES if code["like"] in args.codes]:
            setting = dict(recommended(code_by_name(code["like"])), et_en=False)
            skip_thr = skip_threshold(code, args)
            edges = sum(len(r[0]) for r in graph.row_edges(code["bg"], code["zc"]))
            log(f"skip-budget: {code['name']}, A={code['a']}, E={code['e']}, {args.seeds} seeds, {describe(setting)}")
            curve = Curve(pool, code, "model", setting, args.seeds, log)
            bracket = curve.bracket(code["start_db"], args.step, args.budget_errors, args.max_frames, args.scout_errors,
                                    args.scout_frames)
            ones = np.ones((1, max(curve.points[snr_db][1] for snr_db in bracket)))
            crossing_db = crossing(point_rates(curve, bracket, ones), *bracket)[0]
            snr_db = round(crossing_db + BUDGET_ABOVE_DB, 2)
            errors = [len(curve.points[point][0]) for point in bracket]
            log(f"skip-budget: {code['name']} crosses FER 1e-2 at {crossing_db:.3f} dB ({errors[0]} and {errors[1]} "
                f"errors at {bracket[0]:.2f} and {bracket[1]:.2f} dB), budget point {snr_db:.2f} dB, "
                f"skip_thr {skip_thr}")

            # Take chunks beyond those of the crossing search, so the budget frames are new ones
            chunks = range(10000, 10000 + args.budget_frames // BUDGET_CHUNK)
            jobs = [(code, setting, skip_thr, args.seeds, snr_db, chunk, BUDGET_CHUNK) for chunk in chunks]
            results = pool.map(run_budget_chunk, jobs)
            frames = len(chunks) * BUDGET_CHUNK
            for et_en in (False, True):
                figures = {}
                for thr in (0, skip_thr):
                    iterations = np.concatenate([result[et_en, thr][1] for result in results])
                    skipped = np.concatenate([result[et_en, thr][2] for result in results])
                    fraction = skipped / (iterations * edges)
                    figures[thr] = (iterations.mean(), (iterations * edges - skipped).mean(), fraction)
                    log(f"skip-budget: {code['name']} early termination {'on' if et_en else 'off'}, skip_thr {thr}: "
                        f"{frames} frames, {sum(result[et_en, thr][0] for result in results)} frame errors, mean "
                        f"iterations {iterations.mean():.3f}, mean edges processed {figures[thr][1]:.1f}, skipped "
                        f"edges per code block {100 * fraction.mean():.2f} % of those of its iterations (least "
                        f"{100 * fraction.min():.2f} %, most {100 * fraction.max():.2f} %)")
                if skip_thr:
                    log(f"skip-budget: {code['name']} early termination {'on' if et_en else 'off'}: edges processed "
                        f"{100 * (figures[skip_thr][1] / figures[0][1] - 1):+.2f} % with skipping")

            # Split the skipped edges by iteration with early termination off
            skipped = {limit: np.concatenate([result["up to", limit] for result in results]).mean() for limit in (4, 6)}
            skipped[8] = np.concatenate([result[False, skip_thr][2] for result in results]).mean()
            log(f"skip-budget: {code['name']} early termination off, skip_thr {skip_thr}: edges skipped in iterations "
                f"4, 6 and 8 {100 * skipped[4] / edges:.1f} %, {100 * (skipped[6] - skipped[4]) / edges:.1f} % and "
                f"{100 * (skipped[8] - skipped[6]) / edges:.1f} % of the edges of one iteration")
    log(f"skip-budget: took {processor_seconds():.0f} s of processor time")


def tune(args, log):
    """FER of every combination of the candidate shifts, offsets, scales and demapper scales at one SNR per code on
    the tuning seeds, best first, each with the rest of the setting as the command line gives it."""
    with Pool(args.workers) as pool:
        for code in [code_by_name(name) for name in args.codes]:
            snr_db = code["sum_product_db"] + args.tune_offset_db
            chunks = args.tune_frames // CHUNK
            base = chosen_setting(code, args)
            log(f"tune: {code['name']} at {snr_db:.2f} dB, {chunks * CHUNK} frames, from {describe(base)}")
            scales = [tuple(int(value) for value in text.split(",")) for text in args.tune_scales or []]
            results = []
            for shift in args.tune_shifts or [base["shift"]]:
                for offset in args.tune_offsets or [base["offset"]]:
                    for scale in scales or [base["scale"]]:
                        for demapper in args.tune_demappers or [base["demapper"]]:
                            setting = dict(base, shift=shift, offset=offset, scale=scale, demapper=demapper)
                            jobs = [(code, "model", setting, "tune", round(snr_db, 2), chunk, CHUNK)
                                    for chunk in range(chunks)]
                            errors = sum(len(e) for e in pool.map(run_chunk, jobs))
                            results.append((errors, describe(setting)))
                            log(f"  tune {code['name']}: {describe(setting)}: FER {errors}/{chunks * CHUNK}")
            results.sort()
            log(f"tune: {code['name']} best " + "; ".join(f"{text}: {errors}" for errors, text in results[:5]))


def reached_rows(code):
    """Rows whose degree-1 parity column carries at least one coded bit, so their offset matters."""
    tbp = code_params(code)
    order = ratematch.selection(code["e"], tbp["K0"], tbp["NCB"], ratematch.filler_range(tbp)) + 2 * ZC
    bg = code["bg"]
    last_row = int(order.max()) // ZC - graph.COLUMNS[bg] + graph.ROWS[bg]
    return list(range(max(last_row + 1, 4)))


def row_classes(code, other, grouping):
    """Rows of the low-rate code that --tune-table moves together.

    degree: core rows 0 to 3, then the other rows by degree, 7 and up as one. fine: every core row alone, and
    each degree split by whether the high-rate code reaches the row. rows: every row alone.
    """
    bg = code["bg"]
    degrees = [len(edges) for edges, _, _ in graph.row_edges(bg, ZC)]
    shared = set(reached_rows(other))
    classes = {}
    for row in reached_rows(code):
        if grouping == "rows" or (grouping == "fine" and row < 4):
            name = f"row {row}"
        elif row < 4:
            name = "core"
        else:
            name = "degree 7 and up" if degrees[row] >= 7 else f"degree {degrees[row]}"
            if grouping == "fine":
                name += " early" if row in shared else " late"
        classes.setdefault(name, []).append(row)
    return classes


def class_table(bg, classes, values, start):
    adjust = list(start)
    for name, rows in classes.items():
        for row in rows:
            adjust[row] = values[name]
    return tuple(adjust)


def screen(pool, code, setting, snr_db, frames, cache):
    """Frame errors of one setting at one SNR on the tuning seeds."""
    key = (code["name"], round(snr_db, 2), frames, tuple(sorted((k, str(v)) for k, v in setting.items())))
    if key not in cache:
        jobs = [(code, "model", setting, "tune", round(snr_db, 2), chunk, CHUNK) for chunk in range(frames // CHUNK)]
        cache[key] = sum(len(e) for e in pool.map(run_chunk, jobs))
    return cache[key]


def tune_table(args, log):
    """Adjustment table per graph by coordinate descent over row classes on the low-rate code, then shift and
    offset of the other code with that table, all at one SNR per code on the tuning seeds."""
    frames = args.tune_frames
    cache = {}
    with Pool(args.workers) as pool:
        for bg in args.graphs:
            codes = [code for code in CODES if code["bg"] == bg]
            low_rate, high_rate = sorted(codes, key=lambda code: code["e"], reverse=True)
            snr_db = low_rate["sum_product_db"] + args.tune_offset_db
            classes = row_classes(low_rate, high_rate, args.tune_classes)
            log(f"tune-table: BG{bg} classes " + "; ".join(f"{name}: rows {rows}" for name, rows in classes.items()))

            # Descend one coordinate at a time, the job offset included
            start = OFFSET_ADJUST[bg] if args.tune_from_table else (0,) * graph.ROWS[bg]
            values = {name: start[rows[0]] for name, rows in classes.items()}
            values["offset"] = chosen_setting(low_rate, args)["offset"]
            shift = chosen_setting(low_rate, args)["shift"]
            if args.tune_start:
                shift, values["offset"] = args.tune_start

            def errors_of(point):
                table = class_table(bg, classes, point, start)
                setting = dict(chosen_setting(low_rate, args), shift=shift, offset=point["offset"], adjust=table)
                return screen(pool, low_rate, setting, snr_db, frames, cache)

            best = errors_of(values)
            log(f"  {low_rate['name']} at {snr_db:.2f} dB, shift {shift}, one offset {values['offset']}: "
                f"FER {best}/{frames}")
            for sweep in range(args.tune_sweeps):
                moved = False
                for name in list(values):
                    for step in (-1, 1):
                        while True:
                            trial = dict(values, **{name: values[name] + step})
                            if name != "offset" and not ADJUST_MIN <= trial[name] <= ADJUST_MAX:
                                break
                            if name == "offset" and not 0 <= trial[name] <= LAYER_OFFSET_MAX:
                                break
                            errors = errors_of(trial)
                            log(f"  sweep {sweep + 1} {name} {trial[name]:+d}: FER {errors}/{frames}"
                                f"{' (kept)' if errors < best else ''}")
                            if errors >= best:
                                break
                            values, best, moved = trial, errors, True
                if not moved:
                    break
            table = class_table(bg, classes, values, start)
            log(f"tune-table: BG{bg} {low_rate['name']} shift {shift} offset {values['offset']}, "
                + ", ".join(f"{name} {values[name]:+d}" for name in classes) + f": FER {best}/{frames}")
            log(f"tune-table: BG{bg} table {list(table)}")

            # Rank shift and offset of the other code with the table
            snr_db = high_rate["sum_product_db"] + args.tune_offset_db
            setting = dict(chosen_setting(high_rate, args), adjust=None)
            errors = screen(pool, high_rate, setting, snr_db, frames, cache)
            log(f"  {high_rate['name']} at {snr_db:.2f} dB, shift {setting['shift']}, one offset "
                f"{setting['offset']}: FER {errors}/{frames}")
            results = []
            for shift in TABLE_SHIFTS:
                for offset in TABLE_OFFSETS:
                    setting = dict(chosen_setting(high_rate, args), shift=shift, offset=offset, adjust=table)
                    errors = screen(pool, high_rate, setting, snr_db, frames, cache)
                    log(f"  {high_rate['name']} with the table, shift {shift} offset {offset}: FER {errors}/{frames}")
                    results.append((errors, shift, offset))
            results.sort()
            log(f"tune-table: {high_rate['name']} with the table, best "
                + ", ".join(f"shift {s} offset {o}: {e}" for e, s, o in results[:4]) + f" of {frames}")


# HARQ combining over three transmissions, every format on the same frames and noise
HARQ_CODES = ("BG1 R=2/3", "BG2 R=1/2")
HARQ_RVS = (0, 2, 3)
HARQ_DECODED = (2, 3)
HARQ_FORMATS = (harq.FMT_8, harq.FMT_5, harq.FMT_4)
HARQ_BUDGET_DB = {harq.FMT_5: 0.1, harq.FMT_4: 0.3}
FORMAT_NAMES = {harq.FMT_8: "8-bit", harq.FMT_5: "5-bit", harq.FMT_4: "4-bit"}

# Es/N0 in dB where the model with 8-bit buffers crosses FER 1e-2 after the second and the third transmission
# (measured by this script on the tuning seeds), which starts the searches and sets the tuning point
HARQ_START_DB = {
    "BG1 R=2/3": {2: -0.4, 3: -2.1},
    "BG2 R=1/2": {2: -1.8, 3: -3.5},
}


def harq_frames(code, snr_db, seed, frames, demapper=DEMAPPER_SCALE):
    """Codewords and the 8-bit soft bits of every transmission at its circular-buffer positions.

    Each transmission draws its own unit noise from the frame seed after the bits, so every format and every SNR
    point sees the same frames and the same noise shape.
    """
    tbp = code_params(code)
    bg, zc, e = code["bg"], tbp["ZC"], code["e"]
    rng = np.random.default_rng(seed)
    bits = np.zeros((frames, tbp["K"]), dtype=np.uint8)
    bits[:, :tbp["KPRIME"]] = rng.integers(0, 2, (frames, tbp["KPRIME"]))
    codewords = encode.encode(bits, bg, zc)
    n0 = 10 ** (-snr_db / 10)
    sent = []
    for rv in HARQ_RVS:
        rv_tbp = code_params(code, rv)
        positions = ratematch.selection(e, rv_tbp["K0"], rv_tbp["NCB"], ratematch.filler_range(rv_tbp))
        assert len(np.unique(positions)) == e, "a HARQ transmission carries no repetition"
        noise = rng.standard_normal((frames, e))
        received = (1 - 2 * codewords[:, positions + 2 * zc].astype(float)) / math.sqrt(2) + math.sqrt(n0 / 2) * noise
        llr = 2 * math.sqrt(2) * received / n0
        soft = np.clip(np.round(llr * demapper), -harq.LLR_MAX, harq.LLR_MAX).astype(np.int64)
        sent.append((positions, soft))
    return tbp, codewords, sent


def harq_transmissions(code, setting, tbp, sent, fmt, levels=None, decoded=HARQ_DECODED):
    """Combined buffer and hard decisions after every transmission in one format, as (combined, hard) pairs.

    The buffer holds compress(sat8(expand(H) + S)) between transmissions, and the core decodes the 8-bit sum.
    hard is None for a transmission that is not in decoded.
    """
    bg, ncb = code["bg"], tbp["NCB"]
    frames = len(sent[0][1])
    length = graph.COLUMNS[bg] * ZC
    start, stop = ratematch.filler_range(tbp)
    filler = np.zeros(length, dtype=bool)
    filler[tbp["KPRIME"]:tbp["K"]] = True
    held = np.zeros((frames, ncb), dtype=np.int64)
    steps = []
    for number, (positions, soft) in enumerate(sent, 1):
        sums = np.zeros((frames, ncb), dtype=np.int64)
        sums[:, positions] = soft
        combined = np.clip(held + sums, -harq.LLR_MAX, harq.LLR_MAX)
        combined[:, start:stop] = harq.LLR_MAX
        hard = None
        if number in decoded:
            llr = np.zeros((frames, length), dtype=np.int64)
            llr[:, 2 * ZC:2 * ZC + ncb] = combined
            channel = decoder.quantize(llr, filler[None, :], setting["shift"])
            posterior, _, _ = fast_min_sum(channel, bg, ZC, MAX_ITER, setting["offset"],
                                           correction=setting.get("correction", True), adjust=setting["adjust"],
                                           scale=setting.get("scale"), order=setting.get("order"))
            hard = (posterior < 0).astype(np.uint8)
        steps.append((combined, hard))
        held = harq.quantize(combined, fmt, levels)
    return steps


def run_harq_chunk(job):
    """Indices of the frames of one chunk that each format gets wrong after one transmission."""
    code, setting, formats, seed_set, snr_db, number, chunk, frames = job
    tbp, codewords, sent = harq_frames(code, snr_db, chunk_seed(code, seed_set, chunk), frames, setting["demapper"])
    kprime = tbp["KPRIME"]
    wrong = {}
    for name, (fmt, levels) in formats.items():
        steps = harq_transmissions(code, setting, tbp, sent[:number], fmt, levels, decoded=(number,))
        hard = steps[-1][1]
        wrong[name] = np.nonzero(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1))[0] + chunk * frames
    return wrong


class HarqRun:
    """Frame errors of several formats on one frame stream, kept per SNR point, transmission and chunk."""

    def __init__(self, pool, code, setting, formats, seed_set):
        self.pool, self.code, self.setting, self.formats, self.seed_set = pool, code, setting, formats, seed_set
        self.results = {}

    def errors(self, snr_db, number, chunks, names=None):
        """Errors of every format of names (all when None) in each chunk, decoding only what is missing."""
        names = list(self.formats) if names is None else names
        missing = sorted({chunk for chunk in chunks for name in names
                          if (snr_db, number, chunk, name) not in self.results})
        if missing:
            formats = {name: self.formats[name] for name in names
                       if any((snr_db, number, chunk, name) not in self.results for chunk in missing)}
            jobs = [(self.code, self.setting, formats, self.seed_set, snr_db, number, chunk, CHUNK)
                    for chunk in missing]
            for chunk, wrong in zip(missing, self.pool.map(run_harq_chunk, jobs)):
                for name, indices in wrong.items():
                    self.results.setdefault((snr_db, number, chunk, name), indices)
        return {name: [self.results[snr_db, number, chunk, name] for chunk in chunks] for name in names}


class HarqCurve(Curve):
    """One format after one transmission, measured through a shared HarqRun."""

    def __init__(self, run, name, number, log):
        super().__init__(run.pool, run.code, f"{name} tx {number}", run.setting, run.seed_set, log)
        self.run, self.name, self.number = run, name, number

    def chunk_errors(self, snr_db, chunks):
        return self.run.errors(snr_db, self.number, chunks)[self.name]


def strictly_rising(levels):
    return levels[0] == 0 and levels[-1] == harq.LLR_MAX and all(b > a for a, b in zip(levels, levels[1:]))


def power_levels(count, power):
    """round(127 (i / (count - 1))^power), pushed up where needed to rise strictly."""
    levels = [0]
    for i in range(1, count):
        levels.append(max(round(harq.LLR_MAX * (i / (count - 1)) ** power), levels[-1] + 1))
    return tuple(levels)


def linear_levels(count, step, knee, upper):
    """Steps of step up to level knee, steps of upper above it, and 127 on top."""
    levels = [step * i for i in range(knee + 1)]
    while len(levels) < count - 1:
        levels.append(levels[-1] + upper)
    return tuple(levels + [harq.LLR_MAX])


def odd_levels(count, knee, top):
    """Odd levels 1, 3, ... up to the knee, then odd levels rising by a constant ratio to top.

    At shift 1 the channel quantizer maps 2c - 1 and 2c to c, and a tie goes to the lower level, so steps of 2
    between odd levels keep every channel value below the knee.
    """
    levels = [0] + [2 * i - 1 for i in range(1, knee + 1)]
    above = count - 2 - knee
    ratio = (top / levels[-1]) ** (1 / above)
    for i in range(1, above + 1):
        levels.append(max(round(levels[knee] * ratio ** i) | 1, levels[-1] + 2))
    return tuple(levels + [harq.LLR_MAX])


def fitted_levels(count, histogram, equal_mass=False):
    """Levels fitted to a magnitude histogram with 0 and 127 fixed.

    Lloyd iterations give the least squared error under nearest-level compression. equal_mass instead puts the
    same share of the magnitudes above zero into every inner cell.
    """
    magnitude = np.arange(len(histogram))
    weight = np.asarray(histogram, dtype=float)
    if equal_mass:
        share = np.cumsum(weight[1:]) / weight[1:].sum()
        inner = [1 + int(np.searchsorted(share, (i - 0.5) / (count - 1))) for i in range(1, count - 1)]
        levels = [0] + inner + [harq.LLR_MAX]
    else:
        levels = list(power_levels(count, 2.0))
        for _ in range(200):
            index = harq.level_index(magnitude, levels)
            moved = list(levels)
            for i in range(1, count - 1):
                cell = index == i
                if weight[cell].sum():
                    moved[i] = int(round((weight[cell] * magnitude[cell]).sum() / weight[cell].sum()))
            if moved == levels:
                break
            levels = moved
    for i in range(1, count):
        levels[i] = max(levels[i], levels[i - 1] + 1)
    for i in range(count - 2, 0, -1):
        levels[i] = min(levels[i], levels[i + 1] - 1)
    return tuple(levels)


def combined_histogram(code, setting, snr_db, frames):
    """Magnitudes of the combined 8-bit values after two transmissions at received, non-filler positions."""
    tbp, _, sent = harq_frames(code, snr_db, chunk_seed(code, "tune", 0), frames, setting["demapper"])
    combined = harq_transmissions(code, setting, tbp, sent[:2], harq.FMT_8, decoded=())[-1][0]
    received = np.zeros(tbp["NCB"], dtype=bool)
    for positions, _ in sent[:2]:
        received[positions] = True
    return np.bincount(np.abs(combined[:, received]).ravel(), minlength=harq.LLR_MAX + 1)


def candidate_tables(count, histograms, families=None):
    """Candidate level tables of one format by family, of the named families only when families is given."""
    candidates = {}
    for power in (1.25, 1.5, 1.75, 2.0, 2.5):
        candidates[f"power {power:g}"] = power_levels(count, power)
    knees = {16: ((2, 5, 4), (2, 7, 4), (2, 7, 6), (2, 9, 5), (3, 6, 5), (3, 8, 6), (4, 13, 8)),
             8: ((4, 3, 8), (5, 3, 10), (6, 2, 12), (6, 4, 14), (8, 4, 16), (8, 5, 16))}
    for step, knee, upper in knees[count]:
        candidates[f"linear {step} to {step * knee}, then {upper}"] = linear_levels(count, step, knee, upper)
    odd = {16: ((9, 33), (9, 45), (11, 33), (11, 41), (11, 51), (12, 31), (12, 41), (13, 33)),
           8: ((2, 21), (2, 27), (2, 35), (3, 21), (3, 27), (3, 35), (4, 25), (4, 33))}
    for knee, top in odd[count]:
        candidates[f"odd to {2 * knee - 1}, top {top}"] = odd_levels(count, knee, top)
    for name, histogram in histograms.items():
        candidates[f"fit {name}"] = fitted_levels(count, histogram)
        candidates[f"equal mass {name}"] = fitted_levels(count, histogram, equal_mass=True)
    candidates["specification"] = tuple(harq.LEVELS[harq.FMT_5 if count == 16 else harq.FMT_4])
    if families:
        candidates = {name: levels for name, levels in candidates.items()
                      if any(name.startswith(family) for family in families)}
    unique = {}
    for name, levels in candidates.items():
        assert len(levels) == count and strictly_rising(levels), (name, levels)
        if levels not in unique.values():
            unique[name] = levels
    return unique


def tune_levels(args, log):
    """Rank candidate level tables by frame errors near the 8-bit crossings on the tuning seeds, then refine the
    best table of each format one level at a time."""
    frames = args.tune_frames
    settings = {name: chosen_setting(code_by_name(name), args) for name in HARQ_CODES}
    points = [(name, number) for name in HARQ_CODES for number in HARQ_DECODED]
    snrs = {(name, number): round(HARQ_START_DB[name][number] + args.tune_offset_db, 2) for name, number in points}
    cache = {}

    with Pool(args.workers) as pool:
        runs = {name: HarqRun(pool, code_by_name(name), settings[name], {}, "tune") for name in HARQ_CODES}

        def errors_of(tables):
            """Frame errors per point of each table in tables, which maps a name to (fmt, levels)."""
            result = {}
            for name, number in points:
                run = runs[name]
                for label, table in tables.items():
                    run.formats[label] = table
                chunks = range(frames // CHUNK)
                counts = run.errors(snrs[name, number], number, chunks, list(tables))
                for label in tables:
                    result.setdefault(label, []).append(sum(len(e) for e in counts[label]))
            return result

        reference = errors_of({"8-bit": (harq.FMT_8, None)})["8-bit"]
        log("tune-levels: 8-bit errors in " + ", ".join(f"{name} tx {number} at {snrs[name, number]:.2f} dB: "
                                                         f"{errors}/{frames}"
                                                         for (name, number), errors in zip(points, reference)))

        # Take histograms of the combined values after two transmissions at the tuning points
        histograms = {}
        for name in HARQ_CODES:
            histograms[name.replace(" ", "")] = combined_histogram(code_by_name(name), settings[name],
                                                                   snrs[name, 2], CHUNK)
        histograms["both"] = sum(histograms.values())

        chosen = {}
        for fmt in [{5: harq.FMT_5, 4: harq.FMT_4}[bits] for bits in args.tune_formats]:
            count = len(harq.LEVELS[fmt])
            candidates = candidate_tables(count, histograms, args.tune_families)
            tables = {f"{FORMAT_NAMES[fmt]} {label}": (fmt, levels) for label, levels in candidates.items()}
            counts = errors_of(tables)
            ranked = sorted(tables, key=lambda label: (sum(counts[label]), label))
            for label in ranked:
                log(f"  {label}: {' '.join(str(v) for v in tables[label][1])}: errors "
                    f"{' '.join(str(e) for e in counts[label])}, total {sum(counts[label])} "
                    f"(8-bit {sum(reference)})")

            # Refine the best table one inner level at a time
            best_label = ranked[0]
            levels, best = list(tables[best_label][1]), sum(counts[best_label])
            first = 1
            if args.tune_above_knee:
                while levels[first] == 2 * first - 1:
                    first += 1
            log(f"tune-levels: {FORMAT_NAMES[fmt]} refining {best_label} from level {first}")
            for sweep in range(args.tune_sweeps):
                moved = False
                for i in range(first, count - 1):
                    for direction in (-1, 1):
                        while True:
                            # Move the larger levels in larger steps, about a tenth of their value
                            trial = list(levels)
                            trial[i] += direction * max(1, levels[i] // 10)
                            if not strictly_rising(trial):
                                break
                            key = (fmt, tuple(trial))
                            if key not in cache:
                                label = f"{FORMAT_NAMES[fmt]} {' '.join(str(v) for v in trial)}"
                                cache[key] = sum(errors_of({label: (fmt, tuple(trial))})[label])
                            log(f"  sweep {sweep + 1} level {i} {trial[i]}: errors {cache[key]}"
                                f"{' (kept)' if cache[key] < best else ''}")
                            if cache[key] >= best:
                                break
                            levels, best, moved = trial, cache[key], True
                if not moved:
                    break
            chosen[fmt] = tuple(levels)
            log(f"tune-levels: {FORMAT_NAMES[fmt]} chosen {' '.join(str(v) for v in levels)}: errors {best} "
                f"(8-bit {sum(reference)})")
    return chosen


def harq_levels(args):
    levels = {fmt: tuple(harq.LEVELS[fmt]) for fmt in (harq.FMT_5, harq.FMT_4)}
    for fmt, text in ((harq.FMT_5, args.levels_5), (harq.FMT_4, args.levels_4)):
        if text:
            levels[fmt] = tuple(int(value) for value in text.split(","))
            assert len(levels[fmt]) == len(harq.LEVELS[fmt]) and strictly_rising(levels[fmt]), text
    return levels


def harq_evaluate(args, log):
    """Loss of each compressed format against 8-bit buffers at FER 1e-2 after the second and third transmission."""
    levels = harq_levels(args)
    formats = {FORMAT_NAMES[fmt]: (fmt, levels.get(fmt)) for fmt in HARQ_FORMATS}
    for fmt in (harq.FMT_5, harq.FMT_4):
        log(f"harq: {FORMAT_NAMES[fmt]} levels {' '.join(str(v) for v in levels[fmt])}")
    rows = []
    with Pool(args.workers) as pool:
        for name in HARQ_CODES:
            code = code_by_name(name)
            setting = chosen_setting(code, args)
            log(f"harq: {name}, A={code['a']}, E={code['e']} per transmission, redundancy versions "
                f"{', '.join(str(rv) for rv in HARQ_RVS)}, Zc={ZC}, {args.seeds} seeds, {describe(setting)}")
            run = HarqRun(pool, code, setting, formats, args.seeds)
            for number in HARQ_DECODED:
                curves, brackets = {}, {}
                start = HARQ_START_DB[name][number] - args.step
                for label in formats:
                    curves[label] = HarqCurve(run, label, number, log)
                    brackets[label] = curves[label].bracket(start, args.step, args.errors, args.max_frames,
                                                            args.scout_errors, args.scout_frames)
                    start = brackets["8-bit"][0]
                for label in formats:
                    points = [curves[label].points[snr_db] for snr_db in brackets[label]]
                    ones = np.ones((1, max(frames for _, frames in points)))
                    crossing_db = crossing(point_rates(curves[label], brackets[label], ones), *brackets[label])[0]
                    row = {"code": name, "number": number, "format": label, "snr": crossing_db,
                           "frames": [frames for _, frames in points],
                           "errors": [len(errors) for errors, _ in points]}
                    if label != "8-bit":
                        row["loss"] = gap_interval(curves[label], brackets[label], curves["8-bit"],
                                                   brackets["8-bit"])
                        row["budget"] = HARQ_BUDGET_DB[formats[label][0]]
                        loss, low, high = row["loss"]
                        log(f"harq: {name} after transmission {number}: {label} {crossing_db:.3f} dB, loss "
                            f"{loss:.3f} dB (95 % {low:.3f} to {high:.3f}), budget {row['budget']} dB")
                    rows.append(row)
    return rows


def harq_report(rows, log):
    """Print the HARQ figures and return whether every loss and the upper end of its interval meet the budget."""
    print()
    print("Es/N0 in dB at FER 1e-2 after each transmission, loss against 8-bit buffers with 95 % bootstrap intervals")
    print(f"{'Code':10s} {'tx':>2s} {'format':>6s} {'8-bit':>7s} {'format':>7s} {'loss':>6s} {'interval':>16s} "
          f"{'budget':>6s} {'frames at both points':>21s} {'errors':>9s}")
    passed = True
    reference = {(row["code"], row["number"]): row["snr"] for row in rows if row["format"] == "8-bit"}
    for row in rows:
        line = (f"{row['code']:10s} {row['number']:2d} {row['format']:>6s} "
                f"{reference[row['code'], row['number']]:7.3f} {row['snr']:7.3f}")
        if "loss" in row:
            loss, low, high = row["loss"]
            met = bool(loss <= row["budget"] and high <= row["budget"])
            passed &= met
            line += f" {loss:6.3f} {f'{low:.3f} to {high:.3f}':>16s} {row['budget']:6.1f}"
        else:
            line += f" {'':6s} {'':>16s} {'':6s}"
            passed &= bool(np.isfinite(row["snr"]))
        frames = " and ".join(str(count) for count in row["frames"])
        errors = " and ".join(str(count) for count in row["errors"])
        print(line + f" {frames:>21s} {errors:>9s}")
    print()
    log(f"harq: loss at FER 1e-2 against 8-bit buffers within budget: {'pass' if passed else 'FAIL'}")
    return passed


def processor_seconds():
    """User and system time of this process and of its finished workers."""
    times = os.times()
    return times.user + times.system + times.children_user + times.children_system


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--errors", type=int, default=100, help="frame errors at each bracket point")
    parser.add_argument("--peer-errors", type=int, default=100, help="frame errors for py3gpp's decoder")
    parser.add_argument("--scout-errors", type=int, default=30, help="frame errors while searching")
    parser.add_argument("--scout-frames", type=int, default=3000, help="frames per point while searching")
    parser.add_argument("--max-frames", type=int, default=60000)
    parser.add_argument("--codes", nargs="+", default=[code["name"] for code in CODES], metavar="NAME",
                        help="codes to run, by name (\"BG1 R=1/3\")")
    parser.add_argument("--tune", action="store_true", help="rank candidate settings on the tuning seeds")
    parser.add_argument("--tune-table", action="store_true", help="choose the offset adjustment table per graph")
    parser.add_argument("--tune-scale", action="store_true", help="--tune over every combination of class codes")
    parser.add_argument("--graphs", type=int, nargs="+", default=[1, 2], help="graphs for --tune-table")
    parser.add_argument("--tune-sweeps", type=int, default=3)
    parser.add_argument("--tune-classes", choices=("degree", "fine", "rows"), default="degree",
                        help="rows that --tune-table moves together")
    parser.add_argument("--tune-from-table", action="store_true",
                        help="start --tune-table from the recommended table instead of zeros")
    parser.add_argument("--tune-start", type=int, nargs=2, metavar=("SHIFT", "OFFSET"),
                        help="shift and first job offset of the low-rate code for --tune-table")
    parser.add_argument("--seeds", choices=tuple(SEED_SETS), default="eval",
                        help="frame seeds of the gap run (the tuning modes always use the tuning seeds)")
    parser.add_argument("--shift", type=int, help="LLR shift in place of the recommended one")
    parser.add_argument("--offset", type=int, help="job offset in place of the recommended one")
    parser.add_argument("--scale", type=int, nargs=3, metavar="CODE",
                        help="check-node scale codes of the three row classes in place of the graph's")
    parser.add_argument("--no-table", action="store_true", help="one offset in every layer")
    parser.add_argument("--no-correction", action="store_true", help="switch the min1 correction off")
    parser.add_argument("--order", help="layer order as comma-separated rows in place of the model's")
    parser.add_argument("--floor", action="store_true", help="quantize with an arithmetic shift, as before")
    parser.add_argument("--peer-model-order", action="store_true",
                        help="keep the model's layer order in sum-product when --order changes it")
    parser.add_argument("--demapper", type=float, help="soft-bit scale of the channel LLRs")
    parser.add_argument("--no-py3gpp", dest="py3gpp", action="store_false", help="skip py3gpp's decoder")
    parser.add_argument("--peer-cache", help="folder that keeps the peers' frame errors between runs")
    parser.add_argument("--tune-shifts", type=int, nargs="+", help="shifts that --tune ranks")
    parser.add_argument("--tune-offsets", type=int, nargs="+", help="job offsets that --tune ranks")
    parser.add_argument("--tune-scales", nargs="+", metavar="C,C,C", help="class scale codes that --tune ranks")
    parser.add_argument("--tune-demappers", type=float, nargs="+", help="demapper scales that --tune ranks")
    parser.add_argument("--harq-only", action="store_true", help="run the HARQ buffer case alone")
    parser.add_argument("--no-harq", dest="harq", action="store_false", help="skip the HARQ buffer case")
    parser.add_argument("--tune-levels", action="store_true",
                        help="choose the level tables of the compressed HARQ formats on the tuning seeds")
    parser.add_argument("--tune-formats", type=int, nargs="+", choices=(5, 4), default=[5, 4],
                        help="compressed formats that --tune-levels chooses, by bits per entry")
    parser.add_argument("--tune-families", nargs="+", metavar="NAME",
                        help="candidate families of --tune-levels (\"power\", \"linear\", \"odd\", \"fit\", "
                             "\"equal mass\", \"specification\"), all when not given")
    parser.add_argument("--tune-above-knee", action="store_true",
                        help="refine only the levels above the run of odd levels 1, 3, 5, ...")
    parser.add_argument("--levels-5", metavar="L,...", help="5-bit levels in place of the specification's")
    parser.add_argument("--levels-4", metavar="L,...", help="4-bit levels in place of the specification's")
    parser.add_argument("--skip-only", action="store_true",
                        help="run the layer-skipping case alone, without py3gpp's decoder and the HARQ case")
    parser.add_argument("--no-skip", dest="skip", action="store_false", help="skip the layer-skipping case")
    parser.add_argument("--skip-thr", type=int, help="skip_thr of every graph in place of the recommended one")
    parser.add_argument("--tune-skip", action="store_true",
                        help="screen skip_thr values per graph on the tuning seeds")
    parser.add_argument("--skip-candidates", type=int, nargs="+", default=list(SKIP_CANDIDATES),
                        help="skip_thr values that --tune-skip screens")
    parser.add_argument("--skip-margin", type=float, default=SKIP_LOSS_DB / 2,
                        help="largest loss and upper end that --tune-skip accepts, in dB")
    parser.add_argument("--skip-budget", action="store_true",
                        help="skipped-edge fraction of the model at the core's budget point at Zc 384")
    parser.add_argument("--budget-errors", type=int, default=50,
                        help="frame errors at each bracket point of the Zc 384 crossing")
    parser.add_argument("--budget-frames", type=int, default=600, help="frames at the Zc 384 budget point")
    parser.add_argument("--tune-frames", type=int, default=3000)
    parser.add_argument("--tune-offset-db", type=float, default=0.25)
    args = parser.parse_args()

    started = time.time()

    def log(text):
        print(f"[{time.time() - started:7.1f} s] {text}", flush=True)

    if args.tune_scale:
        args.tune_scales = [f"{core},{low},{other}" for core in range(4) for low in range(4) for other in range(4)]
    if args.tune or args.tune_scale:
        tune(args, log)
        return 0
    if args.tune_table:
        tune_table(args, log)
        return 0
    if args.tune_levels:
        tune_levels(args, log)
        return 0
    if args.tune_skip:
        tune_skip(args, log)
        return 0
    if args.skip_budget:
        skip_budget(args, log)
        return 0
    if args.skip_only:
        args.py3gpp, args.harq, args.skip = False, False, True
    log(f"fer: {MAX_ITER} iterations, {args.errors} errors per bracket point, {args.step} dB steps, "
        f"{args.workers} workers")
    passed = True
    if not args.harq_only:
        rows = evaluate(args, log)
        if not args.skip_only:
            passed &= report(rows, log)
        if args.skip:
            passed &= skip_report(rows, log)
        log(f"fer: gaps to the peers took {processor_seconds():.0f} s of processor time")
    if args.harq or args.harq_only:
        before = processor_seconds()
        passed &= harq_report(harq_evaluate(args, log), log)
        log(f"fer: HARQ case took {processor_seconds() - before:.0f} s of processor time")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
