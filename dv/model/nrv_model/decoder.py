"""Layered offset min-sum decoder"""
import importlib.util
from functools import lru_cache
from pathlib import Path

import numpy as np

from .graph import COLUMNS, ROWS, edges, row_edges, row_index

CH_MAX = 31
POST_MAX = 255
MAG_MAX = 31
OFFSET_MAX = 15
ADJ_MIN, ADJ_MAX = -8, 7
ADJ_BITS = 4
ADJ_WORDS = 6
SCALE_CLASSES = 3
SCALE_BITS = 2
CORE_ROWS = 4
LOW_DEGREE_MAX = 4
# Min1 correction by min2 - min1: raise the offset at a gap of 0, lower it at a gap of 4 to 11
RAISE_GAP = 0
LOWER_GAPS = (4, 11)
LAYER_ORDER_FILE = Path(__file__).resolve().parents[1] / "nrv_layer_order.py"
# Layer skipping: a layer may be skipped from this iteration on, in even iterations only
SKIP_FIRST_ITERATION = 4
SKIP_THR_MAX = 31


def _load_orders():
    spec = importlib.util.spec_from_file_location("nrv_layer_order", LAYER_ORDER_FILE)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    order = {int(bg): list(rows) for bg, rows in module.LAYER_ORDER.items()}
    for bg, rows in order.items():
        assert sorted(rows) == list(range(ROWS[bg])), f"layer order of BG{bg} is not a permutation"
    reads = {}
    for bg, rows in module.READ_ORDER.items():
        table = _table_columns(int(bg))
        reads[int(bg)] = {}
        for row, cols in rows.items():
            assert sorted(cols) == table[row], f"read order of BG{bg} row {row} is not a permutation of its columns"
            reads[int(bg)][int(row)] = np.array([table[row].index(c) for c in cols])
    return order, reads


def _table_columns(bg):
    """Columns of every row in column order."""
    rows = [[] for _ in range(ROWS[bg])]
    for row, col, _ in edges(bg):
        rows[row].append(col)
    return rows


LAYER_ORDER, READ_POSITIONS = _load_orders()


def layer_order(bg):
    return LAYER_ORDER[bg]


def read_positions(bg, row):
    """Positions in column order of the row's edges, in the order the core reads them."""
    return READ_POSITIONS[bg][row]


@lru_cache(maxsize=None)
def degree_one_slots(bg):
    """Position in column order of every row's edge on a degree-one column, or -1 on the core rows."""
    degree = np.zeros(COLUMNS[bg], dtype=np.int64)
    for _, col, _ in edges(bg):
        degree[col] += 1
    slots = []
    for row, columns in enumerate(_table_columns(bg)):
        single = [slot for slot, col in enumerate(columns) if degree[col] == 1]
        assert len(single) == (0 if row < CORE_ROWS else 1), f"BG{bg} row {row} has {len(single)} degree-one edges"
        slots.append(single[0] if single else -1)
    return tuple(slots)


def layer_offsets(bg, offset, adjust=None):
    """Offset of every base-graph row: the job's offset plus the row's entry, saturated to 0..15."""
    if adjust is None:
        adjust = [0] * ROWS[bg]
    assert len(adjust) == ROWS[bg], f"BG{bg} table has {len(adjust)} entries, not {ROWS[bg]}"
    assert all(ADJ_MIN <= a <= ADJ_MAX for a in adjust), "table entry outside -8..7"
    return [min(max(offset + a, 0), OFFSET_MAX) for a in adjust]


def table_words(bg, adjust):
    """The six register words of a table, entry r in word r / 8 at bits 4 (r mod 8) + 3 to 4 (r mod 8)."""
    assert len(adjust) == ROWS[bg], f"BG{bg} table has {len(adjust)} entries, not {ROWS[bg]}"
    words = [0] * ADJ_WORDS
    for row, value in enumerate(adjust):
        words[row // 8] |= (value & 0xF) << (ADJ_BITS * (row % 8))
    return words


def table_from_words(bg, words):
    """Signed entries of a table from its register words, ignoring the bits past the last row."""
    entries = []
    for row in range(ROWS[bg]):
        field = (words[row // 8] >> (ADJ_BITS * (row % 8))) & 0xF
        entries.append(field - 16 if field & 8 else field)
    return entries


def readable_words(bg, words):
    """Register words as they read back, with the bits past the last row at zero."""
    return table_words(bg, table_from_words(bg, words))


def table_port(adjust):
    """Core input port value of a table, entry r at bits 4r + 3 to 4r."""
    value = 0
    for row, entry in enumerate(adjust):
        value |= (entry & 0xF) << (ADJ_BITS * row)
    return value


def row_class(bg, row):
    """Scale class of a base-graph row: 0 core rows, 1 extension rows of degree 4 or less, 2 the rest."""
    if row < CORE_ROWS:
        return 0
    degree = sum(1 for edge in edges(bg) if edge[0] == row)
    return 1 if degree <= LOW_DEGREE_MAX else 2


def layer_scales(bg, codes=None):
    """Scale code of every base-graph row from the three class codes of the graph (None for all at 1)."""
    codes = (0,) * SCALE_CLASSES if codes is None else tuple(codes)
    assert len(codes) == SCALE_CLASSES and all(0 <= c <= 3 for c in codes), f"bad scale codes {codes}"
    return [codes[row_class(bg, row)] for row in range(ROWS[bg])]


def scale_magnitude(magnitude, code):
    """a(m) = m - (m >> (code + 1)) for codes 1 to 3, and m for code 0."""
    return magnitude if code == 0 else magnitude - (magnitude >> (code + 1))


def scale_word(bg1_codes=None, bg2_codes=None):
    """CN_SCALE register value: BG1 class c at bits 2c + 1 to 2c, BG2 class c at bits 2c + 9 to 2c + 8."""
    value = 0
    for base, codes in ((0, bg1_codes), (8, bg2_codes)):
        for cls, code in enumerate(codes or (0,) * SCALE_CLASSES):
            value |= (code & 3) << (base + SCALE_BITS * cls)
    return value


def scale_port(bg1_codes=None, bg2_codes=None):
    """Core input port value: BG1 class c at bits 2c + 1 to 2c, BG2 class c at bits 2c + 7 to 2c + 6."""
    value = 0
    for base, codes in ((0, bg1_codes), (6, bg2_codes)):
        for cls, code in enumerate(codes or (0,) * SCALE_CLASSES):
            value |= (code & 3) << (base + SCALE_BITS * cls)
    return value


def scale_codes_from_word(word):
    """The class codes of both graphs from a CN_SCALE register value."""
    return {bg: tuple((word >> (base + SCALE_BITS * cls)) & 3 for cls in range(SCALE_CLASSES))
            for bg, base in ((1, 0), (2, 8))}


def quantize(llr, filler, shift):
    """6-bit channel LLRs: magnitude shifted right with rounding half away from zero, sat31, fillers at +31."""
    llr = np.asarray(llr, dtype=np.int64)
    magnitude = np.abs(llr)
    if shift:
        magnitude = (magnitude + (1 << (shift - 1))) >> shift
    channel = np.clip(np.where(llr < 0, -magnitude, magnitude), -CH_MAX, CH_MAX)
    return np.where(filler, CH_MAX, channel)


def corrected_offsets(min1, min2, offset):
    """Offset of the messages that carry min1 under the min1 correction.

    The offset is raised by one where min2 equals min1 and lowered by one where min2 - min1 is 4 to 11,
    within 0..15, and kept where min2 is MAG_MAX. The message that carries min2 keeps the layer offset.
    """
    gap = min2 - min1
    full = min2 >= MAG_MAX
    raise_ = ~full & (gap == RAISE_GAP)
    lower = ~full & (gap >= LOWER_GAPS[0]) & (gap <= LOWER_GAPS[1])
    up = min(offset + 1, OFFSET_MAX)
    down = max(offset - 1, 0)
    return np.where(raise_, up, np.where(lower, down, offset))


def decode_batch(channel, bg, zc, max_iter, offset, et_en=True, extra=0, order=None, adjust=None, scale=None,
                 correction=True, observe=None, skip_thr=0, skip_counts=None, trace=None):
    """Decode a batch of code blocks from 6-bit channel LLRs of shape (frames, columns * Zc).

    extra is the number of iterations past max_iter that an unconverged block may run (pool credits).
    adjust is the offset table of the graph, one signed entry per base-graph row, or None for all zeros.
    scale is the three class codes of the graph's check-node scale, or None for a scale of 1. The scaled
    minima are what a layer stores, so the old message of the next iteration subtracts only the offset.
    correction switches the min1 correction (corrected_offsets) on, as the core has it after reset.
    skip_thr is the layer-skipping threshold, 0 for off. skip_counts, when given, is an int64 array of shape
    (frames, 2) that receives the skipped layer processings (column 0) and skipped edges (column 1) of every
    frame.
    observe, when given, is called after every layer's minima with the row, min1 and min2 of shape
    (processing frames, Zc) and the layer offset, for test statistics only.
    trace, when given, is called after every layer with the iteration, the running frame numbers, the row,
    the skipped flag of every running frame, and Q, the posteriors read and the posteriors after the layer,
    each of shape (running frames, degree, Zc), for tests only. Q of a skipped frame is never used.
    Returns the final posteriors, iteration counts and convergence flags.
    """
    channel = np.atleast_2d(np.asarray(channel, dtype=np.int16))
    frames = channel.shape[0]
    assert channel.shape[1] == COLUMNS[bg] * zc
    assert 0 <= skip_thr <= SKIP_THR_MAX, f"skip_thr {skip_thr} outside 0..{SKIP_THR_MAX}"
    assert skip_counts is None or skip_counts.shape == (frames, 2), "skip_counts must have shape (frames, 2)"
    order = layer_order(bg) if order is None else order
    rows = row_edges(bg, zc)
    index = row_index(bg, zc)
    edge_count = sum(len(r[0]) for r in rows)
    offsets = layer_offsets(bg, offset, adjust)
    scales = layer_scales(bg, scale)
    single = degree_one_slots(bg)

    posterior = channel.copy()
    messages = np.zeros((frames, edge_count, zc), dtype=np.int16)
    iterations = np.zeros(frames, dtype=np.int64)
    converged = np.zeros(frames, dtype=bool)
    extra = np.broadcast_to(np.asarray(extra, dtype=np.int64), (frames,))
    limit = max_iter + extra

    # Clear the settled state of every layer when a code block starts
    settled_run = np.zeros((frames, ROWS[bg]), dtype=np.int8)
    last_clean = np.zeros(frames, dtype=bool)
    skipped_layers = np.zeros(frames, dtype=np.int64)
    skipped_edges = np.zeros(frames, dtype=np.int64)

    iteration = 0
    while True:
        iteration += 1

        # Pick the blocks that run this iteration
        within_max = iteration <= max_iter
        active = np.where(within_max, ~(converged & et_en) | (iteration == 1),
                          ~converged & (iteration <= limit))
        active &= iteration <= limit
        if not active.any():
            break
        frames_now = np.nonzero(active)[0]
        post = posterior[frames_now]
        msg = messages[frames_now]
        clean = np.ones(len(frames_now), dtype=bool)
        any_skipped = np.zeros(len(frames_now), dtype=bool)
        may_skip = skip_thr != 0 and iteration % 2 == 0 and iteration >= SKIP_FIRST_ITERATION

        for layer in order:
            edges_of_row = rows[layer][0]
            variables = index[layer]

            # Skip the layers settled in their two most recent processings
            if may_skip:
                skipped = settled_run[frames_now, layer] >= 2
            else:
                skipped = np.zeros(len(frames_now), dtype=bool)
            skipping = skipped.any()

            # Read phase
            read = post[:, variables]
            q = np.clip(read - msg[:, edges_of_row], -POST_MAX, POST_MAX)
            magnitude = np.minimum(np.abs(q), MAG_MAX)
            sign = q < 0

            # Check node
            # Take the first of equal magnitudes in the core's read order as min1
            reads = read_positions(bg, layer)
            position = reads[np.argmin(magnitude[:, reads, :], axis=1)]
            min1 = np.take_along_axis(magnitude, position[:, None, :], axis=1)
            masked = magnitude.copy()
            np.put_along_axis(masked, position[:, None, :], MAG_MAX + 1, axis=1)
            min2 = masked.min(axis=1, keepdims=True)
            parity = np.bitwise_xor.reduce(sign, axis=1, keepdims=True)
            if observe is not None:
                processed = ~skipped
                observe(layer, min1[processed, 0], min2[processed, 0], offsets[layer])
            is_min = np.arange(len(edges_of_row))[None, :, None] == position[:, None, :]
            chosen = scale_magnitude(np.where(is_min, min2, min1), scales[layer])
            if correction:
                layer_offset = np.where(is_min, offsets[layer], corrected_offsets(min1, min2, offsets[layer]))
            else:
                layer_offset = offsets[layer]
            new_magnitude = np.maximum(chosen - layer_offset, 0)
            new_message = np.where(parity ^ sign, -new_magnitude, new_magnitude).astype(np.int16)

            # Write phase
            written = np.clip(q + new_message, -POST_MAX, POST_MAX).astype(np.int16)
            if skipping:
                # A skipped layer keeps its messages and leaves its columns as they were read
                new_message = np.where(skipped[:, None, None], msg[:, edges_of_row], new_message)
                written = np.where(skipped[:, None, None], read, written)
            msg[:, edges_of_row] = new_message
            post[:, variables] = written
            if trace is not None:
                trace(iteration, frames_now, layer, skipped, q, read, written)

            # Convergence terms
            read_hard = read < 0
            check_bad = np.bitwise_xor.reduce(read_hard, axis=1).any(axis=1)
            sign_flip = ((written < 0) != read_hard).any(axis=(1, 2))
            clean &= ~((check_bad & ~skipped) | sign_flip)

            # Update the settled state of the processed layers
            if skip_thr:
                # The degree-one edge is left out of the magnitude test, so min2 stands in where it holds min1
                if single[layer] >= 0:
                    smallest = np.where(position == single[layer], min2[:, 0], min1[:, 0])
                else:
                    smallest = min1[:, 0]
                settled = (smallest >= skip_thr).all(axis=1) & ~check_bad
                run = np.where(settled, np.minimum(settled_run[frames_now, layer] + 1, 2), 0)
                settled_run[frames_now, layer] = np.where(skipped, settled_run[frames_now, layer], run)
            if skipping:
                any_skipped |= skipped
                skipped_layers[frames_now] += skipped
                skipped_edges[frames_now] += skipped * len(edges_of_row)

        posterior[frames_now] = post
        messages[frames_now] = msg
        iterations[frames_now] = iteration

        # Take the previous iteration as well when a layer was skipped
        converged[frames_now] = clean & (~any_skipped | last_clean[frames_now])
        last_clean[frames_now] = clean
    if skip_counts is not None:
        skip_counts[:, 0] = skipped_layers
        skip_counts[:, 1] = skipped_edges
    return posterior, iterations, converged


def decode(llr, filler, bg, zc, kprime, max_iter, shift, offset, et_en=True, extra=0, order=None, adjust=None,
           scale=None, correction=True, skip_thr=0):
    """Decode one code block from its loaded 8-bit LLRs into K' hard decisions, iterations, the flag and skips."""
    channel = quantize(llr, filler, shift)
    counts = np.zeros((1, 2), dtype=np.int64)
    posterior, iterations, converged = decode_batch(channel[None, :], bg, zc, max_iter, offset, et_en, extra, order,
                                                    adjust, scale, correction, skip_thr=skip_thr,
                                                    skip_counts=counts)
    hard = (posterior[0] < 0).astype(np.uint8)
    return {"hard": hard[:kprime], "full_hard": hard, "iterations": int(iterations[0]),
            "converged": bool(converged[0]), "skipped_layers": int(counts[0, 0]),
            "skipped_edges": int(counts[0, 1])}
