"""Layer skipping in the reference model"""
import logging

import numpy as np
import pytest

from nrv_model import decoder, encode, graph, job, params

log = logging.getLogger("test_skip_model")

# Recommended threshold per base graph from the frame-error-rate study
SKIP_THR_RECOMMENDED = {1: 4, 2: 4}

# First extension parity column of each graph, the degree-one column of rows 4 and up
EXTENSION_START = {1: 26, 2: 14}
OFFSET = 2


def make_frames(rng, bg, zc, count, sigma, sent=None):
    """Codewords and 6-bit channel LLRs at four steps per LLR unit, with columns from sent on not transmitted."""
    bits = rng.integers(0, 2, (count, graph.SYSTEMATIC[bg] * zc))
    codewords = encode.encode(bits, bg, zc).astype(np.int64)
    received = 1 - 2 * codewords + sigma * rng.normal(size=codewords.shape)
    channel = np.clip(np.round(4 * 2 * received / sigma ** 2), -31, 31).astype(np.int16)
    channel[:, :2 * zc] = 0
    if sent is not None:
        channel[:, sent * zc:] = 0
    return codewords, channel


class Recorder:
    """Per frame, iteration and row: the skip decision, and the settled test and convergence terms recounted.

    The settled test is also taken on what a skipped layer would have read, which the rule must ignore.
    """

    def __init__(self, bg, zc, frames, iterations, skip_thr):
        self.bg, self.zc, self.skip_thr = bg, zc, skip_thr
        shape = (frames, iterations + 1, graph.ROWS[bg])
        self.ran = np.zeros(shape, dtype=bool)
        self.skipped = np.zeros(shape, dtype=bool)
        self.settled = np.zeros(shape, dtype=bool)
        self.dirty = np.zeros(shape, dtype=bool)
        self.smallest_all = np.full(shape, -1, dtype=np.int64)
        self.sequence = []
        rows = graph.row_edges(bg, zc)
        self.degree = np.array([len(rows[row][0]) for row in range(graph.ROWS[bg])])
        self.others = [rows[row][1] < EXTENSION_START[bg] for row in range(graph.ROWS[bg])]

    def __call__(self, iteration, frames, row, skipped, q, read, written):
        magnitude = np.minimum(np.abs(q.astype(np.int64)), decoder.MAG_MAX)
        others = magnitude[:, self.others[row], :].min(axis=1)
        odd = np.bitwise_xor.reduce(read < 0, axis=1).any(axis=1)
        flips = ((written < 0) != (read < 0)).any(axis=(1, 2))
        self.ran[frames, iteration, row] = True
        self.skipped[frames, iteration, row] = skipped
        self.settled[frames, iteration, row] = (others >= self.skip_thr).all(axis=1) & ~odd
        self.dirty[frames, iteration, row] = np.where(skipped, flips, odd | flips)
        self.smallest_all[frames, iteration, row] = magnitude.min(axis=(1, 2))
        self.sequence.append((iteration, row))

    def expected_skips(self, frame):
        """Skip decisions of one frame under the rule, from its recounted settled tests."""
        expected = np.zeros_like(self.skipped[frame])
        history = [[] for _ in range(graph.ROWS[self.bg])]
        for iteration in range(1, self.ran.shape[1]):
            for row in decoder.layer_order(self.bg):
                if not self.ran[frame, iteration, row]:
                    continue
                recent = history[row][-2:]
                skip = (self.skip_thr != 0 and iteration % 2 == 0 and iteration >= 4 and len(recent) == 2
                        and all(recent))
                expected[iteration, row] = skip
                if not skip:
                    history[row].append(bool(self.settled[frame, iteration, row]))
        return expected

    def clean(self, frame):
        """Whether each iteration of one frame was clean: no sign change and no odd parity in a processed layer."""
        return ~self.dirty[frame].any(axis=1)

    def expected_flags(self, frame):
        """Convergence after each iteration of one frame under the rule with skipped layers."""
        clean = self.clean(frame)
        flags = np.zeros_like(clean)
        for iteration in range(1, len(clean)):
            skipped = self.skipped[frame, iteration].any()
            flags[iteration] = clean[iteration] and (not skipped or clean[iteration - 1])
        return flags


def min1_offset(min1, min2, offset):
    """Offset of the messages that carry min1 under the min1 correction."""
    if min2 == decoder.MAG_MAX:
        return offset
    if min2 == min1:
        return min(offset + 1, 15)
    if 4 <= min2 - min1 <= 11:
        return max(offset - 1, 0)
    return offset


def scalar_decode(channel, bg, zc, max_iter, et_en, skip_thr):
    """Layer skipping edge by edge and lane by lane, with the min1 correction on and no offset table."""
    post = [int(v) for v in channel]
    rows = graph.row_edges(bg, zc)
    messages = {}
    history = {row: [] for row in range(graph.ROWS[bg])}
    skipped_layers = skipped_edges = 0
    previous_clean = False
    for iteration in range(1, max_iter + 1):
        clean = True
        skipped_any = False
        for layer in decoder.layer_order(bg):
            numbers, cols, shifts = rows[layer]

            # Skip after two settled processings in an even iteration from 4 on
            if skip_thr and iteration % 2 == 0 and iteration >= 4 and history[layer][-2:] == [True, True]:
                skipped_any = True
                skipped_layers += 1
                skipped_edges += len(numbers)
                continue

            settled = True
            for lane in range(zc):
                variables = [col * zc + (lane + shift) % zc for col, shift in zip(cols, shifts)]
                q = [max(-255, min(255, post[v] - messages.get((n, lane), 0))) for n, v in zip(numbers, variables)]
                mags = [min(abs(x), decoder.MAG_MAX) for x in q]
                first = next(int(p) for p in decoder.read_positions(bg, layer) if mags[p] == min(mags))
                min1 = mags[first]
                min2 = min(mags[:first] + mags[first + 1:])
                parity = sum(post[v] < 0 for v in variables) % 2
                clean &= parity == 0

                # Test the magnitudes of every edge off the extension parity columns
                rest = min(m for m, col in zip(mags, cols) if col < EXTENSION_START[bg])
                settled &= rest >= skip_thr and parity == 0

                total = sum(x < 0 for x in q) % 2
                for slot, (n, v) in enumerate(zip(numbers, variables)):
                    if slot == first:
                        size = max(min2 - OFFSET, 0)
                    else:
                        size = max(min1 - min1_offset(min1, min2, OFFSET), 0)
                    message = -size if total ^ (q[slot] < 0) else size
                    messages[(n, lane)] = message
                    new = max(-255, min(255, q[slot] + message))
                    clean &= (new < 0) == (post[v] < 0)
                    post[v] = new
            history[layer].append(bool(settled))
        converged = clean and (not skipped_any or previous_clean)
        previous_clean = clean
        if converged and et_en:
            break
    return np.array(post), iteration, converged, skipped_layers, skipped_edges


def run(channel, bg, zc, max_iter, et_en, skip_thr, extra=0):
    counts = np.zeros((len(channel), 2), dtype=np.int64)
    recorder = Recorder(bg, zc, len(channel), max_iter + int(np.max(extra)), skip_thr)
    result = decoder.decode_batch(channel, bg, zc, max_iter, OFFSET, et_en, extra, skip_thr=skip_thr,
                                  skip_counts=counts, trace=recorder)
    return result, counts, recorder


def test_degree_one_slots():
    for bg in (1, 2):
        slots = decoder.degree_one_slots(bg)
        for row, (_, cols, _) in enumerate(graph.row_edges(bg, 8)):
            if row < 4:
                assert slots[row] == -1 and cols.max() < EXTENSION_START[bg]
            else:
                assert cols[slots[row]] == row + EXTENSION_START[bg] - 4
                assert np.count_nonzero(cols >= EXTENSION_START[bg]) == 1
    log.info("degree-one edges: none on rows 0 to 3, the extension parity column on every later row")


@pytest.mark.parametrize("bg,zc,sigma", [(1, 3, 1.1), (2, 4, 1.3)])
def test_matches_scalar(bg, zc, sigma):
    rng = np.random.default_rng(200 + zc)
    _, channel = make_frames(rng, bg, zc, 8, sigma)
    changed = skipped = 0
    for skip_thr, et_en in ((1, False), (8, True), (12, False)):
        counts = np.zeros((len(channel), 2), dtype=np.int64)
        post, iters, conv = decoder.decode_batch(channel, bg, zc, 8, OFFSET, et_en, skip_thr=skip_thr,
                                                 skip_counts=counts)
        plain, _, _ = decoder.decode_batch(channel, bg, zc, 8, OFFSET, et_en)
        for frame in range(len(channel)):
            want = scalar_decode(channel[frame], bg, zc, 8, et_en, skip_thr)
            assert np.array_equal(post[frame], want[0]), f"frame {frame} skip_thr {skip_thr}"
            assert (iters[frame], conv[frame], counts[frame, 0], counts[frame, 1]) == want[1:]
            changed += not np.array_equal(post[frame], plain[frame])
        skipped += int(counts[:, 0].sum())
    assert changed, "skipping changed no posterior, so the comparison proves little"
    log.info("scalar BG%d Zc=%d: posteriors, iterations, flags and counts agree, %d layers skipped, %d of %d blocks "
             "decode differently from skipping off", bg, zc, skipped, changed, 3 * len(channel))


@pytest.mark.parametrize("bg,zc", [(1, 16), (2, 24), (1, 8), (2, 40)])
def test_skip_off_bit_exact(bg, zc):
    rng = np.random.default_rng(300 + zc)
    _, channel = make_frames(rng, bg, zc, 40, 0.8)
    extra = rng.integers(0, 4, len(channel))
    for et_en in (True, False):
        for max_iter, pool in ((5, 0), (4, extra)):
            before = decoder.decode_batch(channel, bg, zc, max_iter, OFFSET, et_en, pool)
            counts = np.full((len(channel), 2), -1, dtype=np.int64)
            after = decoder.decode_batch(channel, bg, zc, max_iter, OFFSET, et_en, pool, skip_thr=0,
                                         skip_counts=counts)
            for got, want in zip(after, before):
                assert np.array_equal(got, want)
            assert not counts.any(), "skip_thr 0 reported skipped layers"

    # Check noisy blocks that never skip at the top threshold decode as with skipping off
    _, noisy = make_frames(rng, bg, zc, 40, 1.2)
    strict = decoder.decode_batch(noisy, bg, zc, 6, OFFSET, False)
    counts = np.zeros((len(noisy), 2), dtype=np.int64)
    never = decoder.decode_batch(noisy, bg, zc, 6, OFFSET, False, skip_thr=31, skip_counts=counts)
    unskipped = counts[:, 0] == 0
    assert unskipped.any()
    for got, want in zip(never, strict):
        assert np.array_equal(got[unskipped], want[unskipped])

    # Check the single-block call
    llr = channel[0].astype(np.int64) * 2
    filler = np.zeros(len(llr), dtype=bool)
    plain = decoder.decode(llr, filler, bg, zc, 8 * zc, 6, 1, OFFSET, True)
    off = decoder.decode(llr, filler, bg, zc, 8 * zc, 6, 1, OFFSET, True, skip_thr=0)
    assert off["skipped_layers"] == 0 and off["skipped_edges"] == 0
    for key in ("hard", "full_hard", "iterations", "converged"):
        assert np.array_equal(off[key], plain[key])
    log.info("skip_thr 0 BG%d Zc=%d: bit-exact with ET on and off and pool credits, %d of %d blocks unskipped "
             "at skip_thr 31 decode as skipping off", bg, zc, int(unskipped.sum()), len(noisy))


@pytest.mark.parametrize("bg,zc,sigma,hazard", [(1, 16, 1.05, True), (2, 32, 0.9, False)])
def test_skip_iterations(bg, zc, sigma, hazard):
    rng = np.random.default_rng(400 + zc)
    _, channel = make_frames(rng, bg, zc, 100, sigma)
    extra = np.full(len(channel), 2)
    (_, iterations, converged), _, recorder = run(channel, bg, zc, 9, False, 1, extra)
    assert np.all((iterations >= 9) & np.where(converged, iterations <= 11, iterations == 11))
    by_iteration = recorder.skipped.sum(axis=(0, 2))
    assert not by_iteration[:4].any(), f"layers skipped before iteration 4: {by_iteration[:4]}"
    assert not by_iteration[1::2].any(), f"layers skipped in odd iterations: {by_iteration}"
    assert by_iteration[4] and by_iteration[6] and by_iteration[8], f"too few skips: {by_iteration}"
    for frame in range(len(channel)):
        assert np.array_equal(recorder.skipped[frame], recorder.expected_skips(frame)), f"frame {frame}"
    unsettled = int((recorder.skipped & ~recorder.settled).sum())
    assert unsettled or not hazard, "no skipped layer would have failed the settled test"

    # Check the layer order is unchanged by skips
    order = decoder.layer_order(bg)
    assert recorder.sequence == [(t, row) for t in range(1, iterations.max() + 1) for row in order]
    log.info("skip iterations BG%d Zc=%d: skipped layers per iteration %s, every decision as the rule gives it, "
             "%d skips where the layer would not have settled", bg, zc, by_iteration[1:].tolist(), unsettled)


@pytest.mark.parametrize("bg,zc,sent", [(1, 16, 40), (2, 16, 24)])
def test_untransmitted_degree_one(bg, zc, sent):
    rng = np.random.default_rng(500 + bg)
    _, channel = make_frames(rng, bg, zc, 20, 0.5, sent)
    _, _, recorder = run(channel, bg, zc, 6, False, 8)
    untransmitted = [row for row in range(4, graph.ROWS[bg]) if row + EXTENSION_START[bg] - 4 >= sent]
    assert untransmitted

    # Check the degree-one edge holds a zero Q in every processing of these rows
    processed = recorder.ran & ~recorder.skipped
    for row in untransmitted:
        assert np.all(recorder.smallest_all[:, 1:, row][processed[:, 1:, row]] == 0)

    # Count the rows that still settle and are skipped, which only min2 in place of min1 allows
    skipped = recorder.skipped[:, 4, untransmitted]
    assert skipped.mean() > 0.5, f"only {skipped.mean():.2f} of the untransmitted rows skipped in iteration 4"
    for frame in range(len(channel)):
        assert np.array_equal(recorder.skipped[frame], recorder.expected_skips(frame))
    log.info("untransmitted degree-one BG%d: %d rows, %.0f %% skipped in iteration 4 with min1 at 0", bg,
             len(untransmitted), 100 * skipped.mean())


@pytest.mark.parametrize("bg,zc,sigma", [(1, 16, 0.85), (2, 24, 1.05)])
def test_convergence_with_skips(bg, zc, sigma):
    rng = np.random.default_rng(600 + zc)
    _, channel = make_frames(rng, bg, zc, 150, sigma)
    window_cases = 0
    unskipped_cases = 0
    for et_en, max_iter in ((True, 10), (False, 8), (False, 6)):
        (_, iterations, converged), _, recorder = run(channel, bg, zc, max_iter, et_en, 8)
        for frame in range(len(channel)):
            flags = recorder.expected_flags(frame)
            clean = recorder.clean(frame)
            if et_en:
                stops = [t for t in range(1, max_iter + 1) if flags[t]]
                want_iterations = stops[0] if stops else max_iter
            else:
                want_iterations = max_iter
            assert iterations[frame] == want_iterations, f"frame {frame}"
            assert converged[frame] == flags[want_iterations], f"frame {frame}"
            if et_en:
                assert not (want_iterations % 2 == 0 and recorder.skipped[frame, want_iterations].any() and
                            converged[frame]), "stopped after an even iteration with a skipped layer"

            # Count the even iterations decided by the previous one and those without a skip
            for t in range(4, want_iterations + 1, 2):
                if clean[t] and not clean[t - 1]:
                    if recorder.skipped[frame, t].any():
                        assert not flags[t]
                        window_cases += 1
                    else:
                        assert flags[t]
                        unskipped_cases += 1
    assert window_cases, "no even iteration was decided by the iteration before it"
    assert unskipped_cases, "no clean even iteration without skips followed an unclean one"
    log.info("convergence BG%d Zc=%d: %d even iterations held back by iteration t - 1, %d converged without skips",
             bg, zc, window_cases, unskipped_cases)


@pytest.mark.parametrize("bg,zc", [(1, 16), (2, 32)])
def test_converged_blocks_satisfy_parity(bg, zc):
    rng = np.random.default_rng(700 + zc)
    _, channel = make_frames(rng, bg, zc, 200, 1.05)
    for skip_thr in (1, SKIP_THR_RECOMMENDED[bg]):
        for et_en in (True, False):
            counts = np.zeros((len(channel), 2), dtype=np.int64)
            posterior, _, converged = decoder.decode_batch(channel, bg, zc, 8, OFFSET, et_en, skip_thr=skip_thr,
                                                           skip_counts=counts)
            hard = (posterior < 0).astype(np.uint8)
            for frame in np.nonzero(converged)[0]:
                assert not graph.syndrome(hard[frame], bg, zc).any(), f"frame {frame} converged with odd checks"
            skipping = int((counts[:, 0] > 0).sum())
            assert converged.any() and not converged.all()
            assert skipping, "no block skipped a layer"
            log.info("parity BG%d Zc=%d skip_thr %d ET %d: %d of %d converged, %d skipped a layer", bg, zc, skip_thr,
                     et_en, int(converged.sum()), len(channel), skipping)


@pytest.mark.parametrize("bg,zc", [(1, 24), (2, 16)])
def test_skip_counts(bg, zc):
    rng = np.random.default_rng(800 + zc)
    _, channel = make_frames(rng, bg, zc, 80, 0.8)
    (posterior, iterations, converged), counts, recorder = run(channel, bg, zc, 8, False, 4)
    skipped_rows = recorder.skipped.sum(axis=1)
    assert np.array_equal(counts[:, 0], skipped_rows.sum(axis=1))
    assert np.array_equal(counts[:, 1], skipped_rows @ recorder.degree)
    processings = recorder.degree.sum()
    assert np.all(counts[:, 0] <= 3 * graph.ROWS[bg]) and np.all(counts[:, 1] <= 3 * processings)
    assert counts[:, 0].max() > graph.ROWS[bg], "no block skipped in more than one iteration"

    # Check a block alone decodes and counts as it does in the batch
    for frame in range(0, len(channel), 9):
        alone = np.zeros((1, 2), dtype=np.int64)
        post, iters, conv = decoder.decode_batch(channel[frame:frame + 1], bg, zc, 8, OFFSET, False, skip_thr=4,
                                                 skip_counts=alone)
        assert np.array_equal(post[0], posterior[frame]) and iters[0] == iterations[frame]
        assert conv[0] == converged[frame] and np.array_equal(alone[0], counts[frame])
    log.info("skip counts BG%d Zc=%d: up to %d layers and %d of %d edge processings skipped", bg, zc,
             int(counts[:, 0].max()), int(counts[:, 1].max()), 8 * processings)


def test_job_skip_thr():
    desc = job.descriptor(opcode=job.OP_DECODE, A=1000, G=3000, Qm=2, NL=1, max_iter=8, skip_thr=21)
    word = job.pack_descriptor(desc)
    assert (word >> 160) & 0x1F == 21 and (word >> 165) & 0x7FF_FFFF == 0
    assert job.unpack_descriptor(word)["skip_thr"] == 21
    assert not params.derive(desc)["ERR"]

    # Decode one job with skipping, without it, and from a descriptor that lacks the field
    rng = np.random.default_rng(901)
    a, g = 1000, 3000
    tb = bytes(rng.integers(0, 256, a // 8, dtype=np.uint8))
    enc = job.encode_job(job.descriptor(opcode=job.OP_ENCODE, A=a, G=g, Qm=2, NL=1, skip_thr=5), tb)
    noisy = (1 - 2 * enc["coded"].astype(float)) + rng.normal(0, 0.5, g)
    soft = np.clip(np.round(noisy * 16), -128, 127).astype(np.int8).view(np.uint8)
    fields = dict(opcode=job.OP_DECODE, A=a, G=g, Qm=2, NL=1, max_iter=8, shift=1, offset=OFFSET, et_en=0)
    plain = job.decode_job(job.descriptor(**fields), soft)
    legacy = {name: value for name, value in job.descriptor(**fields).items() if name != "skip_thr"}
    old = job.decode_job(legacy, soft)
    skipping = job.decode_job(job.descriptor(skip_thr=SKIP_THR_RECOMMENDED[1], **fields), soft)
    assert old["output"] == plain["output"] and old["record"] == plain["record"]
    assert plain["blocks"][0]["skipped_layers"] == 0
    block = skipping["blocks"][0]
    assert block["skipped_layers"] > 0 and block["skipped_edges"] > block["skipped_layers"]
    assert skipping["output"] == tb and skipping["record"]["iter_sum"] == 8

    # Check the job passes the threshold that a direct decode of the same LLRs takes
    direct = decoder.decode(block["llr"], block["filler"], 1, skipping["tbp"]["ZC"], skipping["tbp"]["KPRIME"], 8, 1,
                            OFFSET, False, skip_thr=SKIP_THR_RECOMMENDED[1])
    assert direct["skipped_layers"] == block["skipped_layers"]
    assert np.array_equal(direct["hard"], block["hard"])
    log.info("job: skip_thr in word 5 bits 4:0, %d layers and %d edges skipped, a descriptor without the field "
             "decodes as skip_thr 0", block["skipped_layers"], block["skipped_edges"])
