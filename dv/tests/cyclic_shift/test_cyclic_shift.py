"""Cyclic shift network tests."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import start_clock, start_watchdog  # noqa: E402

LATENCY = 3

# Lifting sizes of TS 38.212 Table 5.3.2-1
LIFTING_SIZES = sorted(a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384)
assert len(LIFTING_SIZES) == 51


def rotate(lanes, zc, shift):
    return [lanes[(i + shift) % zc] if i < zc else 0 for i in range(len(lanes))]


def copies(value, groups, width=9):
    """The same amount for every lane group."""
    return sum(value << (width * group) for group in range(groups))


def pack(lanes, width):
    word = 0
    for i, value in enumerate(lanes):
        word |= value << (width * i)
    return word


def make_vectors(rng, lanes, width):
    """Edge and random shifts for every lifting size that fits, random data in every lane."""
    vectors = []
    for zc in LIFTING_SIZES:
        if zc > lanes:
            continue
        shifts = [0, 1, zc - 1] + [rng.randrange(zc) for _ in range(5)]
        for shift in shifts:
            data = [rng.getrandbits(width) for _ in range(lanes)]
            vectors.append((zc, shift, data))
    return vectors


async def drive(dut, vectors, rng, lanes, width, en_rate, name):
    """Apply vectors, one per enabled cycle, and compare every output against the rotation rule."""
    clk = dut.clk
    groups = int(dut.GROUPS.value)
    expected = []
    sent = 0
    checked = 0
    while checked < len(vectors):
        en = rng.random() < en_rate
        if sent < len(vectors):
            zc, shift, data = vectors[sent]
        else:
            zc, shift, data = 2, 0, [0] * lanes
        dut.en.value = int(en)
        dut.zc.value = copies(zc, groups)
        dut.shift.value = copies(shift, groups)
        dut.in_data.value = pack(data, width)
        await RisingEdge(clk)

        # Record what the captured input must become
        if en:
            expected.append(pack(rotate(data, zc, shift), width) if sent < len(vectors) else None)
            sent += 1
        await ReadOnly()

        # Check the output, which holds while en is low
        if len(expected) >= LATENCY:
            index = len(expected) - LATENCY
            want = expected[index]
            if want is not None:
                if int(dut.out_data.value) != want:
                    zc, shift, _ = vectors[index]
                    raise AssertionError(f"{name}: vector {index} (zc {zc}, shift {shift}) mismatch")
                if en:
                    checked += 1
                    if checked % 100 == 0:
                        dut._log.info("%s: %d of %d vectors checked", name, checked, len(vectors))
        await FallingEdge(clk)
    dut._log.info("%s: all %d vectors match", name, checked)


@cocotb.test()
async def back_to_back(dut):
    """Every lifting size with edge and random shifts, a new input every cycle."""
    clk = start_clock(dut)
    start_watchdog(clk, 5000, "back_to_back")
    lanes = int(dut.LANES.value)
    width = int(dut.LANE_W.value)
    rng = random.Random(11 + width)
    vectors = make_vectors(rng, lanes, width)
    dut._log.info("back_to_back: %d vectors, %d lanes of %d bits, %d lane groups", len(vectors), lanes, width,
                  int(dut.GROUPS.value))
    await drive(dut, vectors, rng, lanes, width, 1.0, "back_to_back")


@cocotb.test()
async def random_enable(dut):
    """Same coverage with en toggled at random, so the pipeline holds mid-flight."""
    clk = start_clock(dut)
    start_watchdog(clk, 10000, "random_enable")
    lanes = int(dut.LANES.value)
    width = int(dut.LANE_W.value)
    rng = random.Random(23 + width)
    vectors = make_vectors(rng, lanes, width)
    dut._log.info("random_enable: %d vectors, %d lanes of %d bits", len(vectors), lanes, width)
    await drive(dut, vectors, rng, lanes, width, 0.6, "random_enable")


def _run(width, lanes, group_lanes=None):
    parameters = {"LANES": lanes, "LANE_W": width}
    name = f"cyclic_shift_w{width}_lanes{lanes}"
    if group_lanes:
        parameters["GROUP_LANES"] = group_lanes
        name += f"_g{group_lanes}"
    run(name, "nrv_cyclic_shift", "test_cyclic_shift", sources=["rtl/core/nrv_cyclic_shift.v"],
        parameters=parameters, test_dir=Path(__file__).parent)


# Every lifting size up to 384 in 384 one-bit lanes, as the encoder uses it
def test_cyclic_shift_w1():
    _run(1, 384)


# The posterior width in the lane groups of the decoder core, every lifting size up to 64
def test_cyclic_shift_w9_groups():
    _run(9, 64, 16)


# A last group shorter than the others
def test_cyclic_shift_w1_groups():
    _run(1, 64, 40)
