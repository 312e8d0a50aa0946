"""HARQ buffer formats of the model"""
import logging
import sys
from pathlib import Path

import numpy as np
import pytest

from nrv_model import harq, job, params, ratematch

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import fer  # noqa: E402

log = logging.getLogger("test_harq_model")

COMPRESSED = (harq.FMT_5, harq.FMT_4)
FORMATS = (harq.FMT_8, harq.FMT_5, harq.FMT_4)
VALUES = np.arange(-harq.LLR_MAX, harq.LLR_MAX + 1)

# Ncb of both graphs at small and large Zc, with and without a limited buffer, so the last entry ends anywhere in a
# byte and a beat
NCB_VALUES = (1, 7, 13, 64, 66 * 2, 50 * 7, 3200, 4224, 66 * 13 + 5, 25344)


def nearest_level(magnitude, levels):
    """Index of the nearest level, the lower one on a tie, by scanning every level."""
    best = 0
    for index, level in enumerate(levels):
        if abs(magnitude - level) < abs(magnitude - levels[best]):
            best = index
    return best


def bit_string(entries, bits):
    """Entries laid one after another, lowest bit first, as a list of bits."""
    return [(int(entry) >> k) & 1 for entry in entries for k in range(bits)]


@pytest.mark.parametrize("fmt", COMPRESSED)
def test_level_table(fmt):
    levels = harq.LEVELS[fmt]
    bits = harq.entry_bits(fmt)
    log.info("%d-bit levels %s", bits, " ".join(str(level) for level in levels))
    assert len(levels) == 1 << (bits - 1)
    assert levels[0] == 0 and levels[-1] == harq.LLR_MAX
    assert all(upper > lower for lower, upper in zip(levels, levels[1:]))


@pytest.mark.parametrize("fmt", COMPRESSED)
def test_compress_every_value(fmt):
    """Nearest level with ties to the lower one, sign only on a nonzero index, symmetric in the sign."""
    levels = harq.LEVELS[fmt]
    bits = harq.entry_bits(fmt)
    entries = harq.compress(VALUES, fmt)
    values = harq.expand(entries, fmt)
    ties = 0
    for value, entry, read in zip(VALUES, entries, values):
        index = nearest_level(abs(value), levels)
        negative = value < 0 and index != 0
        assert entry == (int(negative) << (bits - 1)) | index, f"{bits}-bit compress({value}) gave {entry}"
        assert read == (-levels[index] if negative else levels[index]), f"{bits}-bit read of {value} gave {read}"
        ties += any(2 * abs(value) == levels[i] + levels[i + 1] for i in range(len(levels) - 1))
    log.info("%d-bit: %d values, %d of them on a tie", bits, len(VALUES), ties)

    # Check the end points and the sign
    for value in (0, harq.LLR_MAX, -harq.LLR_MAX):
        assert harq.quantize([value], fmt)[0] == value, f"{bits}-bit {value} not exact"
    assert np.array_equal(harq.quantize(-VALUES, fmt), -harq.quantize(VALUES, fmt))
    assert np.array_equal(harq.quantize(values, fmt), values), "a level does not compress to itself"


@pytest.mark.parametrize("fmt", COMPRESSED)
def test_ties_go_down(fmt):
    levels = harq.LEVELS[fmt]
    checked = 0
    for lower, upper in zip(levels, levels[1:]):
        if (lower + upper) % 2 == 0:
            middle = (lower + upper) // 2
            assert harq.quantize([middle, -middle], fmt).tolist() == [lower, -lower], (lower, upper)
            checked += 1
    log.info("%d-bit: %d ties between adjacent levels", harq.entry_bits(fmt), checked)


@pytest.mark.parametrize("fmt", FORMATS)
def test_expand_every_entry(fmt):
    """Every b-bit entry reads back, a sign-set index 0 as 0 and an 8-bit -128 as -127."""
    bits = harq.entry_bits(fmt)
    entries = np.arange(1 << bits)
    values = harq.expand(entries, fmt)
    if fmt == harq.FMT_8:
        expected = [max(entry - 256 if entry > 127 else entry, -harq.LLR_MAX) for entry in entries]
        assert values[0x80] == -harq.LLR_MAX
    else:
        levels = harq.LEVELS[fmt]
        half = 1 << (bits - 1)
        expected = [-levels[entry - half] if entry >= half else levels[entry] for entry in entries]
        assert values[half] == 0
    assert values.tolist() == expected
    log.info("%d-bit: %d entries, from %d to %d", bits, len(entries), values.min(), values.max())


def test_eight_bit_is_the_value():
    """harq_fmt 0 stores the combined value as its two's complement byte."""
    assert np.array_equal(harq.compress(VALUES, harq.FMT_8), VALUES & 0xFF)
    assert np.array_equal(harq.quantize(VALUES, harq.FMT_8), VALUES)


@pytest.mark.parametrize("fmt", FORMATS)
def test_pack_random_buffers(fmt):
    """Round trip of random buffers, with the bits after the last entry zero and the byte and beat counts."""
    rng = np.random.default_rng(11 + fmt)
    bits = harq.entry_bits(fmt)
    for ncb in NCB_VALUES:
        values = rng.integers(-harq.LLR_MAX, harq.LLR_MAX + 1, ncb)
        entries = harq.compress(values, fmt)
        data = harq.pack(entries, fmt)

        # Compare with a bit-by-bit layout
        stream = bit_string(entries, bits)
        assert len(data) == -(-ncb * bits // 8) == harq.buffer_bytes(ncb, fmt)
        expected = bytes(sum(bit << k for k, bit in enumerate(stream[start:start + 8]))
                         for start in range(0, len(stream), 8))
        assert data == expected, f"{bits}-bit Ncb {ncb}: layout differs"
        tail = len(data) * 8 - ncb * bits
        if tail:
            assert data[-1] >> (8 - tail) == 0, f"{bits}-bit Ncb {ncb}: bits after the last entry"

        # Unpack and load, also with garbage after the last byte, which must be ignored
        assert np.array_equal(harq.unpack(data, ncb, fmt), entries)
        assert np.array_equal(harq.unpack(data + bytes([0xFF] * 64), ncb, fmt), entries)
        assert np.array_equal(harq.load(harq.store(values, fmt), ncb, fmt), harq.quantize(values, fmt))

        # Count beats and stride
        beats = -(-ncb * bits // 512)
        assert harq.buffer_beats(ncb, fmt) == beats
        assert harq.stride(ncb, fmt) == params.harq_stride(ncb, fmt) == beats * 64
        assert len(data) <= harq.stride(ncb, fmt) < len(data) + 64
    log.info("%d-bit: %d buffer sizes packed, unpacked and counted", bits, len(NCB_VALUES))


def test_stride_per_format():
    for ncb in NCB_VALUES:
        strides = [harq.stride(ncb, fmt) for fmt in FORMATS]
        assert strides[0] == -(-ncb // 64) * 64, ncb
        assert all(stride % 64 == 0 for stride in strides)
        assert strides[0] >= strides[1] >= strides[2], (ncb, strides)
    beats = [harq.buffer_beats(25344, fmt) for fmt in FORMATS]
    assert beats == [396, 248, 198], beats
    log.info("BG1 Zc 384 beats per buffer: %s", beats)


@pytest.mark.parametrize("fmt", FORMATS)
def test_derived_fields(fmt):
    """The derived buffer size and beat count of a decode job follow its format, and format 3 is refused."""
    desc = job.descriptor(opcode=job.OP_DECODE, A=8424, G=25344, Qm=2, NL=1, max_iter=8, harq_en=1, harq_fmt=fmt)
    tbp = params.derive(desc)
    assert not tbp["ERR"], tbp.get("error")
    assert tbp["HARQ_FMT"] == fmt
    assert tbp["HARQ_BYTES"] == harq.buffer_bytes(tbp["NCB"], fmt)
    assert tbp["HARQ_BEATS"] == harq.buffer_beats(tbp["NCB"], fmt)
    assert params.derive(dict(desc, harq_fmt=3))["ERR"]
    log.info("harq_fmt %d: Ncb %d, %d bytes, %d beats", fmt, tbp["NCB"], tbp["HARQ_BYTES"], tbp["HARQ_BEATS"])


@pytest.mark.parametrize("name", fer.HARQ_CODES)
@pytest.mark.parametrize("fmt", FORMATS)
def test_fer_path_matches_jobs(name, fmt):
    """The HARQ case of the FER run gives the combined buffers, stored bytes and hard decisions of decode_job over
    three transmissions."""
    code = fer.code_by_name(name)
    setting = fer.recommended(code)
    frames = 2
    snr_db = fer.HARQ_START_DB[name][2] - 0.3
    tbp, codewords, sent = fer.harq_frames(code, snr_db, fer.chunk_seed(code, "tune", 98), frames)
    steps = fer.harq_transmissions(code, setting, tbp, sent, fmt, decoded=(1, 2, 3))
    for frame in range(frames):
        stored = None
        for number, (rv, (_, soft)) in enumerate(zip(fer.HARQ_RVS, sent), 1):
            desc = job.descriptor(opcode=job.OP_DECODE, bg2=int(code["bg"] == 2), new_data=int(number == 1),
                                  harq_en=1, harq_fmt=fmt, et_en=1, rv=rv, A=code["a"], G=code["e"], Qm=2, NL=1,
                                  shift=setting["shift"], offset=setting["offset"], max_iter=fer.MAX_ITER)
            transmitted = ratematch.interleave(soft[frame], 2).astype(np.uint8)
            result = job.decode_job(desc, transmitted, None if stored is None else {0: stored},
                                    tables={code["bg"]: setting["adjust"]})
            stored = result["harq"][0]
            combined, hard = steps[number - 1]
            block = result["blocks"][0]
            where = f"{name} harq_fmt {fmt} frame {frame} transmission {number}"
            assert np.array_equal(block["combined"], combined[frame]), f"{where}: combined buffer differs"
            assert stored == harq.store(combined[frame], fmt), f"{where}: stored buffer differs"
            assert np.array_equal(block["hard"], hard[frame, :tbp["KPRIME"]]), f"{where}: hard decisions differ"
            log.info("%s: %d iterations, converged %s, %d bytes stored", where, block["iterations"],
                     block["converged"], len(stored))

    # Check that the third transmission adds onto positions of the first
    positions = [set(p.tolist()) for p, _ in sent]
    assert positions[2] & positions[0] and not positions[1] & positions[0]
