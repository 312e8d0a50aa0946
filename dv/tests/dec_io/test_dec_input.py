"""Decoder input buffer tests."""
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "model"))
from nrv_model.decoder import quantize  # noqa: E402
from nrv_model.params import pack_cbp  # noqa: E402
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

LANES = int(cocotb.top.LANES.value) if getattr(cocotb, "top", None) is not None else 384
BEAT = 64
CH_W = 6
COLUMNS = {False: 68, True: 52}


class Block:
    """One code block of load beats and the input-buffer columns it must produce."""

    def __init__(self, rng, zc, bg2, shift, tag, values=None):
        self.zc = zc
        self.bg2 = bg2
        self.columns = COLUMNS[bg2]
        length = self.columns * zc
        self.beats = -(-length // BEAT)
        self.params = pack_cbp({"BG2": int(bg2), "ZC": zc, "KPRIME": min(length, 8448), "SHIFT": shift,
                                "MAX_ITER": 8, "TAG": tag, "SKIP_THR": tag % 31 + 1})

        # Random LLRs with both extremes, fillers scattered and in one run, garbage past the end
        total = self.beats * BEAT
        llr = [rng.randint(-127, 127) for _ in range(total)]
        for position in rng.sample(range(length), min(8, length)):
            llr[position] = rng.choice((-127, 127, -64, 0, -1, 1))
        if values is not None:
            llr = [values(position) for position in range(total)]
        filler = [rng.random() < 0.05 for _ in range(total)]
        start = rng.randrange(length)
        for position in range(start, min(length, start + zc)):
            filler[position] = True
        self.llr = llr
        self.filler = filler
        channel = quantize(np.array(llr[:length]), np.array(filler[:length]), shift)
        self.expected = []
        for column in range(self.columns):
            word = 0
            for lane in range(zc):
                word |= (int(channel[column * zc + lane]) & 0x3F) << (CH_W * lane)
            self.expected.append(word)

    def beat(self, index):
        llr_word = 0
        filler_word = 0
        for slot in range(BEAT):
            llr_word |= (self.llr[index * BEAT + slot] & 0xFF) << (8 * slot)
            filler_word |= int(self.filler[index * BEAT + slot]) << slot
        return llr_word, filler_word, int(index == self.beats - 1)


def idle_inputs(dut):
    dut.s_load_valid.value = 0
    dut.s_load_params.value = 0
    dut.s_load_llr.value = 0
    dut.s_load_filler.value = 0
    dut.s_load_last.value = 0
    dut.ib_rd_en.value = 0
    dut.ib_rd_col.value = 0
    dut.ib_release.value = 0


def drive_beat(dut, block, index):
    llr_word, filler_word, last = block.beat(index)
    dut.s_load_valid.value = 1
    dut.s_load_params.value = block.params
    dut.s_load_llr.value = llr_word
    dut.s_load_filler.value = filler_word
    dut.s_load_last.value = last


async def load(dut, block, rng, valid_rate, start=0, stop_after=None):
    """Send the load beats with random gaps; valid stays up until each beat is taken."""
    sent = start
    valid = False
    cycles = 0
    first = None
    while sent < block.beats and (stop_after is None or sent < stop_after):
        if not valid:
            valid = rng.random() < valid_rate
        llr_word, filler_word, last = block.beat(sent)
        dut.s_load_valid.value = int(valid)
        dut.s_load_params.value = block.params
        dut.s_load_llr.value = llr_word if valid else rng.getrandbits(512)
        dut.s_load_filler.value = filler_word if valid else rng.getrandbits(64)
        dut.s_load_last.value = last
        await ReadOnly()
        cycles += 1
        taken = valid and dut.s_load_ready.value
        await RisingEdge(dut.clk)
        if taken:
            if first is None:
                first = cycles
            sent += 1
            valid = False
        await FallingEdge(dut.clk)
    dut.s_load_valid.value = 0
    return cycles - (first or 0) + 1


async def check_buffer(dut, block, name):
    """Wait for the held block, read every column and compare every lane."""
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.ib_valid.value:
            break
        waited += 1
        assert waited < 80, f"{name}: ib_valid did not rise"
    assert int(dut.ib_params.value) == block.params, f"{name}: ib_params differ"
    assert not dut.load_free.value, f"{name}: load_free while a block is held"
    await FallingEdge(dut.clk)

    # Read every column while the load port stays closed
    for column in range(block.columns):
        dut.ib_rd_en.value = 1
        dut.ib_rd_col.value = column
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not dut.s_load_ready.value, f"{name}: s_load_ready while a block is held"
        got = int(dut.ib_rd_data.value)
        if got != block.expected[column]:
            for lane in range(LANES):
                have = (got >> (CH_W * lane)) & 0x3F
                want = (block.expected[column] >> (CH_W * lane)) & 0x3F
                assert have == want, f"{name}: column {column} lane {lane} is {have}, expected {want}"
        await FallingEdge(dut.clk)
    dut.ib_rd_en.value = 0

    # Release the buffer
    dut.ib_release.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ib_release.value = 0
    await ReadOnly()
    assert not dut.ib_valid.value and dut.load_free.value, f"{name}: release did not free the buffer"
    await FallingEdge(dut.clk)


CASES = [(zc, bg2, shift) for zc in (2, 7, 52, 64, 384) if zc <= LANES
         for shift in (0, 3, 7) for bg2 in (False, True)]


@cocotb.test()
async def load_and_read_back(dut):
    """Every Zc, both graphs and shifts 0, 3 and 7 with fillers, under random valid gaps."""
    clk = start_clock(dut)
    start_watchdog(clk, 60000, "load_and_read_back")
    rng = random.Random(5)
    idle_inputs(dut)
    await reset(dut, clk)
    await FallingEdge(clk)
    for number, (zc, bg2, shift) in enumerate(CASES):
        block = Block(rng, zc, bg2, shift, number)
        name = f"zc {zc} bg{2 if bg2 else 1} shift {shift}"
        await load(dut, block, rng, 0.7)
        await check_buffer(dut, block, name)
        dut._log.info("%s: %d beats, %d columns match", name, block.beats, block.columns)


@cocotb.test()
async def every_value_at_every_shift(dut):
    """Every 8-bit LLR, -128 included, at shifts 0 to 7, with fillers among them."""
    clk = start_clock(dut)
    start_watchdog(clk, 60000, "every_value_at_every_shift")
    rng = random.Random(17)
    idle_inputs(dut)
    await reset(dut, clk)
    await FallingEdge(clk)
    # Offset the values by beat and slot, so that every slot of the beat meets every value within four blocks
    zc = min(64, LANES)
    beats = -(-COLUMNS[False] * zc // BEAT)
    for shift in range(8):
        for number in range(4):
            def values(position, first=number * beats):
                return ((first + position // BEAT + position % BEAT) % 256) - 128
            block = Block(rng, zc, False, shift, 8 * shift + number, values=values)
            await load(dut, block, rng, 0.8)
            await check_buffer(dut, block, f"shift {shift} block {number}")
        channel = quantize(np.array([3, 1, -1, -3, 127, -127, -128]), np.zeros(7, dtype=bool), shift)
        dut._log.info("shift %d: 4 blocks of %d columns match, model gives %s for +3, +1, -1, -3, +127, -127, -128",
                      shift, block.columns, ", ".join(f"{value:+d}" for value in channel))


@cocotb.test()
async def full_rate(dut):
    """Back-to-back beats take one cycle each when Zc is 64 or more."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "full_rate")
    rng = random.Random(9)
    idle_inputs(dut)
    await reset(dut, clk)
    await FallingEdge(clk)
    for zc, bg2 in ((384, False), (352, False), (104, True), (64, True), (36, False)):
        if zc > LANES:
            continue
        block = Block(rng, zc, bg2, 2, zc)
        name = f"zc {zc} bg{2 if bg2 else 1}"
        cycles = await load(dut, block, rng, 1.0)
        dut._log.info("%s: %d beats loaded in %d cycles", name, block.beats, cycles)
        if zc >= BEAT:
            assert cycles == block.beats, f"{name}: {cycles} cycles for {block.beats} beats"
        else:
            assert cycles <= block.columns + 1, f"{name}: {cycles} cycles for {block.columns} columns"
        await check_buffer(dut, block, name)


@cocotb.test()
async def reset_mid_load(dut):
    """Reset halfway through a load, then load a new block from the first cycle after reset."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "reset_mid_load")
    rng = random.Random(13)
    idle_inputs(dut)
    await reset(dut, clk)
    await FallingEdge(clk)
    for zc, bg2 in ((min(384, LANES), False), (7, True), (min(176, LANES), True)):
        block = Block(rng, zc, bg2, 1, 1)
        await load(dut, block, rng, 0.8, stop_after=block.beats // 2)
        dut._log.info("zc %d: reset after %d of %d beats", zc, block.beats // 2, block.beats)
        fresh = Block(rng, zc, bg2, 4, 2)
        dut.rst_n.value = 0
        drive_beat(dut, fresh, 0)
        for _ in range(4):
            await RisingEdge(clk)
            await ReadOnly()
            assert not dut.s_load_ready.value, "s_load_ready during reset"
            await FallingEdge(clk)
        dut.rst_n.value = 1
        await ReadOnly()
        assert not dut.s_load_ready.value, "s_load_ready before the first edge out of reset"
        await RisingEdge(clk)
        await ReadOnly()
        assert not dut.ib_valid.value, "ib_valid after reset"
        assert dut.load_free.value, "load_free low after reset"

        # The first beat, presented since reset, is taken in the first cycle after it
        assert dut.s_load_ready.value, "s_load_ready low in the first cycle after reset"
        await RisingEdge(clk)
        await FallingEdge(clk)
        await load(dut, fresh, rng, 0.8, start=1)
        await check_buffer(dut, fresh, f"zc {zc} after reset")
        dut._log.info("zc %d: block after reset matches", zc)


def _run(lanes, name):
    run(name, "nrv_dec_input", "test_dec_input",
        sources=["rtl/common/nrv_ram_1r1w.v", "rtl/core/nrv_dec_input.v", "rtl/sva/nrv_hs_checker.sv",
                 "rtl/sva/nrv_dec_input_sva.sv"],
        parameters={"LANES": lanes}, test_dir=Path(__file__).parent)


def test_dec_input_lanes64():
    _run(64, "dec_io_input_lanes64")
