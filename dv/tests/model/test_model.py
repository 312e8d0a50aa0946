"""Reference model checks against py3gpp"""
import logging

import numpy as np
import pytest
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

from nrv_model import crc, decoder, encode, graph, job, params, pool, ratematch, raterecover, segment

log = logging.getLogger("test_model")

MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# TB sizes whose B divides into C equal byte-aligned blocks, per base graph
TB_SIZES = {
    1: [24, 200, 1000, 3816, 3832, 8424, 12008, 16896, 25320, 50040, 100008],
    2: [24, 40, 168, 296, 552, 640, 1000, 2000, 3816, 3832, 7656, 16016],
}


def make_desc(bg, a, g, qm=2, nl=1, rv=0, **fields):
    return job.descriptor(opcode=job.OP_DECODE, bg2=int(bg == 2), A=a, G=g, Qm=qm, NL=nl, rv=rv,
                          max_iter=fields.pop("max_iter", 8), **fields)


def derive(bg, a, g, qm=2, nl=1, rv=0, **fields):
    tbp = params.derive(make_desc(bg, a, g, qm, nl, rv, **fields))
    assert not tbp["ERR"], tbp["error"]
    return tbp


def base_of(bg, a):
    """Parameters of a TB at two coded bits per code block."""
    c = params.code_block_sizes(a, int(bg == 2))["c"]
    return derive(bg, a, 2 * c)


def coded_g(tbp, rate, qm, nl=1):
    unit = tbp["C"] * qm * nl
    return max(unit, int(round(tbp["A"] / rate / unit)) * unit)


def loop_rate_match(d, e, k0, ncb, fillers, qm):
    """Bit selection and interleaving written as the loops of TS 38.212 clause 5.4.2."""
    start, stop = fillers
    selected = []
    j = 0
    while len(selected) < e:
        position = (k0 + j) % ncb
        if not start <= position < stop:
            selected.append(d[position])
        j += 1
    out = [0] * e
    for i in range(qm):
        for m in range(e // qm):
            out[i + m * qm] = selected[i * (e // qm) + m]
    return np.array(out)


def py3gpp_codewords(tbp, codewords):
    """Codewords in py3gpp's layout: punctured columns removed and fillers as -1."""
    zc = tbp["ZC"]
    start, stop = ratematch.filler_range(tbp)
    out = np.array([cw[2 * zc:] for cw in codewords], dtype=int).T
    out[start:stop, :] = -1
    return out


def random_tb(rng, a):
    return rng.integers(0, 2, a).astype(np.uint8)


def test_crc():
    rng = np.random.default_rng(11)
    for length in (1, 7, 24, 100, 1000, 8447):
        bits = random_tb(rng, length)
        for name in ("24A", "24B", "16"):
            expected = nrCRCEncode(bits, name)[:, 0]
            assert np.array_equal(crc.attach(bits, name), expected), (length, name)
            assert crc.check(expected, name)
    log.info("crc: 18 sequences match")


@pytest.mark.parametrize("bg", [1, 2])
def test_parameters(bg):
    for a in TB_SIZES[bg]:
        tbp = base_of(bg, a)
        info = getCBSInfo(tbp["b"], bg)
        assert (tbp["C"], tbp["ZC"], tbp["K"], tbp["F"]) == (info["C"], info["Zc"], info["K"], info["F"]), a
        assert tbp["KPRIME"] == tbp["K"] - tbp["F"]
        assert tbp["N"] == (66 if bg == 1 else 50) * tbp["ZC"]
        assert tbp["ZC"] in graph.LIFTING_SETS[tbp["ILS"]]
        assert tbp["CRC24A"] == int(a > 3824)
        log.info("parameters BG%d A=%d: C=%d Zc=%d K'=%d F=%d", bg, a, tbp["C"], tbp["ZC"], tbp["KPRIME"], tbp["F"])


def test_parameter_limits():
    base = dict(bg=1, a=1000, g=6000)
    assert not params.derive(make_desc(**base))["ERR"]
    cases = {
        "bad opcode": dict(opcode=3),
        "Qm 3": dict(Qm=3),
        "NL 5": dict(NL=5),
        "A 16": dict(A=16),
        "A not bytes": dict(A=1001),
        "G zero": dict(G=0),
        "G not NL Qm": dict(G=6001),
        "max_iter 0": dict(max_iter=0),
        "iter cap": dict(pool_en=1, max_iter=8, iter_cap=4),
        "harq align": dict(harq_en=1, harq_addr=32),
        "repetition": dict(G=16 * 3300 + 2),
        "Ncb below K - 2Zc": dict(lbrm_en=1, tbs_lbrm=100),
    }
    for name, change in cases.items():
        desc = make_desc(**base)
        desc.update(change)
        assert params.derive(desc)["ERR"], name
    assert params.derive(make_desc(1, 1000, 6000), ring_type=job.OP_ENCODE)["ERR"]
    assert params.derive(make_desc(1, 64000, 64000))["ERR"], "B not a multiple of 8C"
    assert params.derive(make_desc(1, 8424, 20000), lanes=64)["ERR"], "Zc above lanes"
    assert not params.derive(make_desc(1, 1000, 6000, pool_en=1, iter_cap=8))["ERR"]
    log.info("limits: %d error cases flagged", len(cases) + 3)


def test_tbp_packing():
    tbp = derive(1, 25320, 60000, qm=4, nl=2, rv=3, lbrm_en=1, tbs_lbrm=40000)
    word = params.pack(tbp)
    assert word < 1 << params.TBP_W
    assert (word >> 67) & 0x7FFF == tbp["N"]
    assert (word >> 144) & 0x7FFF == tbp["K0"]
    assert (word >> 161) & 0xFFFFF == 25320
    unpacked = params.unpack(word)
    assert all(unpacked[name] == tbp[name] for name in params.TBP_FIELDS)
    desc = make_desc(2, 1000, 6000, tag=0xBEEF, cookie=0x1234_5678_9ABC_DEF0, harq_addr=1 << 40)
    desc_word = job.pack_descriptor(desc)
    assert (desc_word >> 32) & 0xFFFFF == 1000
    assert (desc_word >> 20) & 1 == 1
    assert job.unpack_descriptor(desc_word) == desc
    record = dict(tag=5, opcode=1, ring=3, status=0, tb_crc_ok=1, resp=0, phase=0, C=4, fail_count=1, fail_map=4,
                  iter_sum=20, iter_min=3, iter_max=8, desc_index=9, cookie=77)
    assert job.unpack_record(job.pack_record(record)) == record
    assert (job.pack_record(record) >> 24) & 0xFF == 0

    # Put the response code of a DECERR in word 1 bits 3:2
    failed = dict(record, status=2, tb_crc_ok=0, resp=3, phase=3)
    assert job.unpack_record(job.pack_record(failed)) == failed
    assert (job.pack_record(failed) >> 34) & 3 == 3
    log.info("packing: TBP, descriptor and record round trip")


@pytest.mark.parametrize("bg", [1, 2])
def test_segmentation(bg):
    rng = np.random.default_rng(bg)
    for a in TB_SIZES[bg]:
        tbp = base_of(bg, a)
        bits = random_tb(rng, a)
        blocks, filler = segment.segment(bits, tbp)
        with_crc = nrCRCEncode(bits, segment.tb_crc_name(a))[:, 0]
        expected = nrCodeBlockSegmentLDPC(with_crc, bg)
        ours = np.where(filler[:, None], -1, blocks.T.astype(int))
        assert np.array_equal(ours, expected), a
        payload, tb_ok, block_ok = segment.desegment(blocks, tbp)
        assert np.array_equal(payload, bits) and tb_ok and all(block_ok)
        damaged = blocks.copy()
        damaged[-1, 3] ^= 1
        _, tb_ok, block_ok = segment.desegment(damaged, tbp)
        assert not tb_ok and not block_ok[-1]
    log.info("segmentation BG%d: %d TB sizes match", bg, len(TB_SIZES[bg]))


@pytest.mark.parametrize("bg", [1, 2])
def test_encoding(bg):
    rng = np.random.default_rng(20 + bg)
    checked = 0
    for zc in graph.LIFTING_SIZES:
        bits = random_tb(rng, graph.SYSTEMATIC[bg] * zc)
        codeword = encode.encode(bits, bg, zc)
        assert not graph.syndrome(codeword, bg, zc).any(), zc
        # py3gpp picks the BG2 set index from K with a Kb below 10 when K <= 640, which selects the wrong
        # shift table for Zc up to 64, so those sizes are checked by the parity checks above only.
        if bg == 2 and zc <= 64:
            continue
        expected = nrLDPCEncode(bits[:, None].astype(int), bg)[:, 0]
        assert np.array_equal(codeword[2 * zc:], expected), zc
        checked += 1
    log.info("encoding BG%d: %d lifting sizes match py3gpp, all satisfy H", bg, checked)


@pytest.mark.parametrize("bg", [1, 2])
def test_rate_matching(bg):
    rng = np.random.default_rng(30 + bg)
    count = 0
    for a in TB_SIZES[bg][::2]:
        for qm in (1, 2, 4, 6, 8):
            for rv in range(4):
                base = base_of(bg, a)
                g = coded_g(base, 0.5 if rv % 2 else 0.8, qm)
                tbp = derive(bg, a, g, qm=qm, rv=rv)
                blocks, _ = segment.segment(random_tb(rng, a), tbp)
                codewords = [encode.encode(block, bg, tbp["ZC"]) for block in blocks]
                ours = ratematch.rate_match_tb(codewords, tbp)
                expected = nrRateMatchLDPC(py3gpp_codewords(tbp, codewords), g, rv, MODULATIONS[qm], 1)
                assert np.array_equal(ours, expected), (a, qm, rv)
                count += 1
    log.info("rate matching BG%d: %d cases match py3gpp", bg, count)


def test_rate_matching_lbrm_and_layers():
    # py3gpp supports only Ncb = N and one layer, so these cases are checked against the clause 5.4.2 loops.
    rng = np.random.default_rng(40)
    cases = [(1, 25320, 4, 2, 3, 30000), (1, 8424, 6, 3, 1, 9000), (2, 3816, 2, 4, 2, 4000),
             (2, 552, 8, 1, 3, 600), (1, 200, 2, 2, 3, 256)]
    for bg, a, qm, nl, rv, tbs_lbrm in cases:
        base = base_of(bg, a)
        g = coded_g(base, 0.3, qm, nl)
        tbp = derive(bg, a, g, qm=qm, nl=nl, rv=rv, lbrm_en=1, tbs_lbrm=tbs_lbrm)
        assert tbp["NCB"] < tbp["N"], "case does not limit Ncb"
        blocks, _ = segment.segment(random_tb(rng, a), tbp)
        codewords = [encode.encode(block, bg, tbp["ZC"]) for block in blocks]
        ours = ratematch.rate_match_tb(codewords, tbp)
        expected = []
        for r, cw in enumerate(codewords):
            e = params.code_block_e(g, qm, nl, tbp["C"], r)
            expected.append(loop_rate_match(cw[2 * tbp["ZC"]:], e, tbp["K0"], tbp["NCB"],
                                            ratematch.filler_range(tbp), qm))
        assert np.array_equal(ours, np.concatenate(expected)), (bg, a)
        log.info("LBRM BG%d A=%d NL=%d rv%d: Ncb=%d of N=%d, k0=%d", bg, a, nl, rv, tbp["NCB"], tbp["N"], tbp["K0"])


def rate_for_graph(bg, a):
    """Target rate that makes py3gpp's graph choice equal bg."""
    if bg == 2:
        return 0.2
    return 0.9 if a <= 3824 else 0.5


@pytest.mark.parametrize("bg", [1, 2])
def test_rate_recovery(bg):
    rng = np.random.default_rng(50 + bg)
    count = 0
    sizes = [a for a in TB_SIZES[bg] if bg == 2 or a > 292]
    for a in sizes[::2]:
        for qm in (1, 2, 4, 6, 8):
            for rv in range(4):
                base = base_of(bg, a)
                n_buffer = base["N"] - base["F"]
                # Sweep shortened, exact and repeated buffers
                factor = (0.6, 1.0, 1.7, 3.2)[(qm + rv) % 4]
                g = max(base["C"] * qm, int(n_buffer * factor * base["C"]) // (base["C"] * qm) * base["C"] * qm)
                tbp = derive(bg, a, g, qm=qm, rv=rv)
                soft = rng.integers(-127, 128, g)
                expected = nrRateRecoverLDPC(soft.astype(float), a, rate_for_graph(bg, a), rv, MODULATIONS[qm], 1)
                assert expected.shape[1] == tbp["C"]
                start, stop = ratematch.filler_range(tbp)
                for r, piece in enumerate(raterecover.split_tb(soft, tbp)):
                    sums = raterecover.recover(piece, tbp)
                    reference = expected[:, r]
                    assert np.all(np.isinf(reference[start:stop]))
                    keep = np.ones(tbp["N"], dtype=bool)
                    keep[start:stop] = False
                    assert np.array_equal(sums[keep], reference[keep].astype(np.int64)), (a, qm, rv, r)
                count += 1
    log.info("rate recovery BG%d: %d cases match py3gpp", bg, count)


def test_rate_recovery_lbrm_and_layers():
    # Limited Ncb and NL > 1 are outside py3gpp, so recovery is checked as the adjoint of rate matching:
    # every soft bit lands on the position its coded bit came from.
    rng = np.random.default_rng(60)
    for bg, a, qm, nl, rv, tbs_lbrm, rate in [(1, 25320, 4, 2, 3, 30000, 0.2), (2, 552, 8, 1, 2, 600, 0.1),
                                              (2, 3816, 2, 3, 3, 4000, 0.15)]:
        base = base_of(bg, a)
        g = coded_g(base, rate, qm, nl)
        tbp = derive(bg, a, g, qm=qm, nl=nl, rv=rv, lbrm_en=1, tbs_lbrm=tbs_lbrm)
        for r in range(tbp["C"]):
            e = params.code_block_e(g, qm, nl, tbp["C"], r)
            label = loop_rate_match(np.arange(tbp["N"]), e, tbp["K0"], tbp["NCB"],
                                    ratematch.filler_range(tbp), qm)
            soft = rng.integers(-127, 128, e)
            expected = np.zeros(tbp["NCB"], dtype=np.int64)
            np.add.at(expected, label, soft)
            assert np.array_equal(raterecover.recover(soft, tbp), expected)
        log.info("recovery LBRM BG%d A=%d: Ncb=%d, k0=%d, E=%d", bg, a, tbp["NCB"], tbp["K0"], e)


def test_harq_combine_and_load():
    rng = np.random.default_rng(70)
    tbp = derive(2, 24, 640, qm=2, rv=0)
    assert tbp["ZC"] == 7 and tbp["F"] == 30
    soft = rng.integers(-128, 128, tbp["E_LO"])
    sums = raterecover.recover(soft, tbp)
    start, stop = ratematch.filler_range(tbp)
    assert np.all(sums[start:stop] == 0)
    combined_new = raterecover.combine(sums, tbp)
    assert np.array_equal(combined_new[:start], np.clip(sums[:start], -127, 127))
    assert np.all(combined_new[start:stop] == 127)
    held = rng.integers(-127, 128, tbp["NCB"]).astype(np.int8).tobytes()
    combined = raterecover.combine(sums, tbp, np.frombuffer(held, dtype=np.uint8))
    expected = np.clip(np.frombuffer(held, dtype=np.int8).astype(int) + sums, -127, 127)
    expected[start:stop] = 127
    assert np.array_equal(combined, expected)
    llr, filler = raterecover.load_stream(combined, tbp)
    assert len(llr) == 52 * 7 and np.all(llr[:14] == 0)
    assert np.array_equal(llr[14:14 + tbp["NCB"]], combined)
    assert np.array_equal(np.nonzero(filler)[0], np.arange(tbp["KPRIME"], tbp["K"]))
    beats = raterecover.load_beats(llr, filler)
    assert len(beats) == -(-len(llr) // 64)
    assert (beats[0][0] >> (8 * 20)) & 0xFF == int(llr[20]) & 0xFF
    log.info("combine: saturation, fillers and load format hold")


def test_limited_wrap():
    # A redundancy version whose start lies near the end of a limited Ncb wraps within the first pass.
    tbp = derive(2, 24, 1400, qm=2, rv=3, lbrm_en=1, tbs_lbrm=233)
    assert tbp["NCB"] == 349 and tbp["K0"] == 42 * 7
    order = ratematch.selection(tbp["E_LO"], tbp["K0"], tbp["NCB"], ratematch.filler_range(tbp))
    assert order[0] == tbp["K0"] and order[tbp["NCB"] - tbp["K0"]] == 0
    log.info("wrap: rv3 start %d wraps at Ncb %d", tbp["K0"], tbp["NCB"])


def scalar_min1_offset(min1, min2, offset, correction):
    """Offset of the messages that carry min1, by the gap to min2."""
    if not correction or min2 == 31:
        return offset
    gap = min2 - min1
    if gap == 0:
        return min(offset + 1, 15)
    if 4 <= gap <= 11:
        return max(offset - 1, 0)
    return offset


def scalar_decode(channel, bg, zc, max_iter, offset, et_en, adjust=None, correction=False, ties="read"):
    """The decoding algorithm edge by edge and lane by lane.

    The first of equal smallest magnitudes in the core's read order holds min1 (ties="read"), or the first in
    column order (ties="column").
    """
    post = [int(v) for v in channel]
    rows = graph.row_edges(bg, zc)
    msgs = {}
    converged = False
    for iteration in range(1, max_iter + 1):
        clean = True
        for layer in decoder.layer_order(bg):
            numbers, cols, shifts = rows[layer]

            # Take the offset of this base-graph row
            row_offset = offset
            if adjust is not None:
                row_offset = offset + adjust[layer]
                if row_offset < 0:
                    row_offset = 0
                if row_offset > 15:
                    row_offset = 15

            for lane in range(zc):
                variables = [col * zc + (lane + shift) % zc for col, shift in zip(cols, shifts)]
                q = [max(-255, min(255, post[v] - msgs.get((n, lane), 0))) for n, v in zip(numbers, variables)]
                mags = [min(abs(x), 31) for x in q]
                signs = [x < 0 for x in q]
                if ties == "read":
                    first = next(int(p) for p in decoder.read_positions(bg, layer) if mags[p] == min(mags))
                else:
                    first = mags.index(min(mags))
                min1 = mags[first]
                min2 = min(mags[:first] + mags[first + 1:])
                min1_offset = scalar_min1_offset(min1, min2, row_offset, correction)
                total = sum(signs) % 2
                parity = sum(post[v] < 0 for v in variables) % 2
                clean &= parity == 0
                for slot, (n, v) in enumerate(zip(numbers, variables)):
                    if slot == first:
                        size = max(min2 - row_offset, 0)
                    else:
                        size = max(min1 - min1_offset, 0)
                    r = -size if total ^ signs[slot] else size
                    msgs[(n, lane)] = r
                    new = max(-255, min(255, q[slot] + r))
                    clean &= (new < 0) == (post[v] < 0)
                    post[v] = new
        converged = clean
        if converged and et_en:
            break
    return np.array(post), iteration, converged


@pytest.mark.parametrize("bg,zc,et_en", [(1, 2, True), (2, 3, False), (2, 5, True), (1, 4, False)])
def test_decoder_matches_scalar(bg, zc, et_en):
    rng = np.random.default_rng(80 + zc)
    column_differs = 0
    for trial in range(3):
        bits = random_tb(rng, graph.SYSTEMATIC[bg] * zc)
        cw = encode.encode(bits, bg, zc)
        channel = np.clip((1 - 2 * cw.astype(int)) * 6 + rng.integers(-12, 13, len(cw)), -31, 31)
        channel[:2 * zc] = 0
        offset = int(rng.integers(0, 4))

        # Compare with the correction on, ties broken in read order
        post, iters, conv = decoder.decode_batch(channel[None, :], bg, zc, 5, offset, et_en)
        ref_post, ref_iters, ref_conv = scalar_decode(channel, bg, zc, 5, offset, et_en, correction=True)
        assert np.array_equal(post[0], ref_post) and iters[0] == ref_iters and conv[0] == ref_conv

        # Count the blocks that ties in column order would decode differently
        column_post, _, _ = scalar_decode(channel, bg, zc, 5, offset, et_en, correction=True, ties="column")
        column_differs += not np.array_equal(post[0], column_post)

        # Compare with the correction off, where the tie order cannot matter
        post, iters, conv = decoder.decode_batch(channel[None, :], bg, zc, 5, offset, et_en, correction=False)
        ref_post, ref_iters, ref_conv = scalar_decode(channel, bg, zc, 5, offset, et_en, ties="column")
        assert np.array_equal(post[0], ref_post) and iters[0] == ref_iters and conv[0] == ref_conv
    assert column_differs, "ties in column order decoded every block as the read order does"
    log.info("decoder BG%d Zc=%d: vectorised and scalar forms agree with the correction on and off, %d of 3 blocks "
             "differ with ties in column order", bg, zc, column_differs)


def random_table(rng, bg, low=-8, high=7):
    return [int(v) for v in rng.integers(low, high + 1, graph.ROWS[bg])]


@pytest.mark.parametrize("bg,zc,offset", [(1, 2, 0), (2, 3, 15), (2, 4, 2), (1, 3, 5)])
def test_layer_offsets_match_scalar(bg, zc, offset):
    rng = np.random.default_rng(120 + 10 * bg + zc)
    for trial in range(3):
        adjust = random_table(rng, bg)
        bits = random_tb(rng, graph.SYSTEMATIC[bg] * zc)
        cw = encode.encode(bits, bg, zc)
        channel = np.clip((1 - 2 * cw.astype(int)) * 8 + rng.integers(-14, 15, len(cw)), -31, 31)
        channel[:2 * zc] = 0
        et_en = trial != 1
        for correction in (True, False):
            post, iters, conv = decoder.decode_batch(channel[None, :], bg, zc, 4, offset, et_en, adjust=adjust,
                                                     correction=correction)
            ref_post, ref_iters, ref_conv = scalar_decode(channel, bg, zc, 4, offset, et_en, adjust, correction)
            assert np.array_equal(post[0], ref_post) and iters[0] == ref_iters and conv[0] == ref_conv

            # Check that the table changes the outcome, so the comparison above means something
            plain, _, _ = decoder.decode_batch(channel[None, :], bg, zc, 4, offset, et_en, correction=correction)
            assert not np.array_equal(plain[0], post[0]), "the table left every posterior unchanged"
    log.info("layer offsets BG%d Zc=%d offset %d: vectorised and scalar forms agree", bg, zc, offset)


def test_layer_offset_rule():
    for bg in (1, 2):
        rows = graph.ROWS[bg]
        for offset in (0, 1, 7, 15):
            adjust = [(r % 16) - 8 for r in range(rows)]
            got = decoder.layer_offsets(bg, offset, adjust)
            for r in range(rows):
                want = offset + adjust[r]
                want = 0 if want < 0 else 15 if want > 15 else want
                assert got[r] == want, f"BG{bg} row {r} offset {offset}"
            assert decoder.layer_offsets(bg, offset) == [offset] * rows


# Min1 correction by min2 - min1, gaps 0 to 31: + raises the offset, - lowers it, . keeps it
CORRECTION_BY_GAP = "+...--------...................."
RAISED = {0: 1, 1: 2, 7: 8, 14: 15, 15: 15}
LOWERED = {0: 0, 1: 0, 7: 6, 14: 13, 15: 14}


def test_corrected_offsets_table():
    assert len(CORRECTION_BY_GAP) == 32
    cases, expected = [], []
    for offset in (0, 1, 7, 14, 15):
        for gap in range(32):
            # Take min2 below 31 at both ends of the range, then min2 at 31
            pairs = [(min1, min1 + gap, gap) for min1 in sorted({0, 30 - gap}) if min1 >= 0]
            pairs.append((31 - gap, 31, None))
            for min1, min2, below in pairs:
                mark = "." if below is None else CORRECTION_BY_GAP[below]
                if mark == "+":
                    want = RAISED[offset]
                elif mark == "-":
                    want = LOWERED[offset]
                else:
                    want = offset
                got = decoder.corrected_offsets(np.int64(min1), np.int64(min2), offset)
                assert int(got) == want, f"min1 {min1} min2 {min2} offset {offset}"
                cases.append((min1, min2, offset))
                expected.append(want)

    # Check the same cases as arrays, one offset at a time
    cases = np.array(cases)
    expected = np.array(expected)
    for offset in RAISED:
        chosen = cases[:, 2] == offset
        got = decoder.corrected_offsets(cases[chosen, 0], cases[chosen, 1], offset)
        assert np.array_equal(got, expected[chosen])
    log.info("min1 correction: %d cases of gap, min2 and offset match the typed table", len(cases))


def test_correction_off_is_offset_only():
    rng = np.random.default_rng(151)
    changed = 0
    for bg, zc, offset in ((1, 8, 1), (2, 16, 2), (2, 6, 0), (1, 5, 15)):
        bits = random_tb(rng, graph.SYSTEMATIC[bg] * zc)
        cw = encode.encode(bits, bg, zc)
        channel = np.clip((1 - 2 * cw.astype(int)) * 7 + rng.integers(-14, 15, len(cw)), -31, 31)
        channel[:2 * zc] = 0
        adjust = random_table(rng, bg, -3, 3)
        post, iters, conv = decoder.decode_batch(channel[None, :], bg, zc, 4, offset, False, adjust=adjust,
                                                 correction=False)
        ref_post, ref_iters, ref_conv = scalar_decode(channel, bg, zc, 4, offset, False, adjust)
        assert np.array_equal(post[0], ref_post) and iters[0] == ref_iters and conv[0] == ref_conv

        # Count the blocks whose posteriors the correction changes
        on, _, _ = decoder.decode_batch(channel[None, :], bg, zc, 4, offset, False, adjust=adjust)
        changed += not np.array_equal(on[0], post[0])
    assert changed >= 3, f"the correction changed only {changed} of 4 blocks"
    log.info("min1 correction off: offset-only decoding on 4 blocks, %d changed by the correction", changed)


def test_offset_table_layout():
    rng = np.random.default_rng(131)
    for bg in (1, 2):
        adjust = random_table(rng, bg)
        words = decoder.table_words(bg, adjust)
        port = decoder.table_port(adjust)
        for r in range(graph.ROWS[bg]):
            nibble = adjust[r] & 0xF
            assert (words[r // 8] >> (4 * (r % 8))) & 0xF == nibble
            assert (port >> (4 * r)) & 0xF == nibble
        assert port >> (4 * graph.ROWS[bg]) == 0
        assert decoder.table_from_words(bg, words) == adjust

        # Clear the bits past the last row on read-back
        dirty = list(words)
        dirty[5] |= 0xFFFFFFFF & ~((1 << (4 * (graph.ROWS[bg] - 40))) - 1)
        assert decoder.readable_words(bg, dirty) == words
    assert decoder.readable_words(1, [0xFFFFFFFF] * 6)[5] == 0x00FFFFFF
    assert decoder.readable_words(2, [0xFFFFFFFF] * 6)[5] == 0x000000FF


def test_zero_tables_decode_as_before():
    rng = np.random.default_rng(141)
    for bg, a in ((1, 1000), (2, 640)):
        base = base_of(bg, a)
        g = coded_g(base, 0.6, 2)
        tb = bytes(rng.integers(0, 256, a // 8, dtype=np.uint8))
        enc = job.encode_job(job.descriptor(opcode=job.OP_ENCODE, bg2=int(bg == 2), A=a, G=g, Qm=2, NL=1), tb)
        noisy = (1 - 2 * enc["coded"].astype(float)) + rng.normal(0, 0.8, g)
        soft = np.clip(np.round(noisy * 16), -128, 127).astype(np.int8).view(np.uint8)
        desc = make_desc(bg, a, g, et_en=1, offset=2, shift=1)
        plain = job.decode_job(desc, soft)
        zero = job.decode_job(desc, soft, tables={1: [0] * 46, 2: [0] * 42})
        other = job.decode_job(desc, soft, tables={3 - bg: random_table(rng, 3 - bg)})
        own = job.decode_job(desc, soft, tables={bg: random_table(rng, bg, -4, 6)})
        for result in (zero, other):
            assert result["output"] == plain["output"] and result["record"] == plain["record"]
        assert own["record"]["iter_sum"] != plain["record"]["iter_sum"] or own["output"] != plain["output"]
        log.info("tables BG%d: zero and other-graph tables decode as none, %d iterations, %d with its own table",
                 bg, plain["record"]["iter_sum"], own["record"]["iter_sum"])


@pytest.mark.parametrize("bg,a,qm,rv", [(1, 8424, 2, 0), (1, 25320, 4, 2), (2, 1000, 2, 3), (2, 16016, 6, 0)])
def test_decode_high_snr(bg, a, qm, rv):
    rng = np.random.default_rng(a)
    base = base_of(bg, a)
    g = coded_g(base, 0.5 if rv == 0 else 0.3, qm)
    tb = bytes(rng.integers(0, 256, a // 8, dtype=np.uint8))
    enc = job.encode_job(job.descriptor(opcode=job.OP_ENCODE, bg2=int(bg == 2), A=a, G=g, Qm=qm, NL=1, rv=rv), tb)
    assert enc["record"]["status"] == job.ST_OK
    noise = rng.normal(0, 0.35, g)
    soft = np.clip(np.round((1 - 2 * enc["coded"].astype(float) + noise) * 40), -128, 127).astype(np.int8)
    desc = make_desc(bg, a, g, qm=qm, rv=rv, et_en=1, offset=1, shift=2, harq_en=1, new_data=1)
    result = job.decode_job(desc, soft.view(np.uint8))
    record = result["record"]
    assert result["output"] == tb
    assert record["tb_crc_ok"] == 1 and record["fail_count"] == 0 and record["C"] == enc["tbp"]["C"]
    assert len(result["harq"]) == record["C"]
    log.info("decode BG%d A=%d: C=%d, iterations %d..%d", bg, a, record["C"], record["iter_min"], record["iter_max"])


def test_converged_blocks_satisfy_parity():
    rng = np.random.default_rng(90)
    total = 0
    for bg, zc in [(1, 16), (2, 20), (1, 7), (2, 64)]:
        bits = rng.integers(0, 2, (60, graph.SYSTEMATIC[bg] * zc))
        cws = np.array([encode.encode(b, bg, zc) for b in bits])
        scale = rng.uniform(0.3, 1.2, (60, 1))
        channel = np.clip(np.round((1 - 2 * cws) * 8 + rng.normal(0, 1, cws.shape) * 8 / scale), -31, 31)
        channel[:, :2 * zc] = 0
        for et_en in (True, False):
            post, iters, conv = decoder.decode_batch(channel, bg, zc, 6, 1, et_en)
            hard = (post < 0).astype(np.uint8)
            for frame in np.nonzero(conv)[0]:
                assert not graph.syndrome(hard[frame], bg, zc).any()
            if not et_en:
                assert np.all(iters == 6)
            total += int(conv.sum())
        log.info("parity BG%d Zc=%d: %d of 60 converged with ET on", bg, zc, int(conv.sum()))
    assert total > 0


def test_iteration_pool():
    balance = pool.IterationPool(max_iter=4, iter_cap=10, enabled=True)
    assert balance.extra_allowed() == 0
    balance.finish(1)
    balance.finish(2)
    assert balance.extra_allowed() == 5
    balance.finish(9)
    assert balance.extra_allowed() == 0
    assert pool.IterationPool(4, 10, False).extra_allowed() == 0
    rng = np.random.default_rng(91)
    bg, zc = 2, 16
    bits = rng.integers(0, 2, (6, 10 * zc))
    cws = np.array([encode.encode(b, bg, zc) for b in bits])
    channel = np.clip(np.round((1 - 2 * cws) * 4 + rng.normal(0, 6, cws.shape)), -31, 31)
    channel[:, :2 * zc] = 0

    def one(frame, extra):
        post, iters, conv = decoder.decode_batch(channel[frame][None, :], bg, zc, 3, 0, True, extra)
        return {"iterations": int(iters[0]), "converged": bool(conv[0])}

    first = pool.decode_tb(range(6), 3, 12, True, one)
    again = pool.decode_tb(range(6), 3, 12, True, one)
    assert first == again
    used = 0
    for result in first:
        assert result["iterations"] <= 12
        assert result["iterations"] - 3 <= max(0, used)
        used += 3 - result["iterations"]
    log.info("pool: iterations %s", [r["iterations"] for r in first])


def test_harq_retransmission():
    rng = np.random.default_rng(95)
    bg, a, qm = 2, 2000, 2
    tb = bytes(rng.integers(0, 256, a // 8, dtype=np.uint8))
    base = base_of(bg, a)
    g = coded_g(base, 0.75, qm)
    harq = None
    records = []
    for transmission, rv in enumerate((0, 2)):
        enc = job.encode_job(job.descriptor(opcode=job.OP_ENCODE, bg2=1, A=a, G=g, Qm=qm, NL=1, rv=rv), tb)
        noisy = (1 - 2 * enc["coded"].astype(float)) + rng.normal(0, 0.9, g)
        soft = np.clip(np.round(noisy * 20), -128, 127).astype(np.int8).view(np.uint8)
        desc = make_desc(bg, a, g, qm=qm, rv=rv, et_en=1, offset=1, shift=1, harq_en=1,
                         new_data=int(transmission == 0))
        result = job.decode_job(desc, soft, harq)
        tbp = result["tbp"]
        start, stop = ratematch.filler_range(tbp)

        # Check the written buffer is the saturated sum of the held buffer and this transmission
        held = np.zeros(tbp["NCB"], dtype=np.int64) if harq is None else np.frombuffer(harq[0], np.int8)
        expected = np.clip(held + result["blocks"][0]["sums"], -127, 127)
        expected[start:stop] = 127
        assert np.array_equal(np.frombuffer(result["harq"][0], np.int8), expected)
        harq = result["harq"]
        records.append(result["record"])
        log.info("HARQ rv%d: TB CRC %d, %d iterations", rv, result["record"]["tb_crc_ok"],
                 result["record"]["iter_max"])
    assert records[-1]["tb_crc_ok"] == 1
