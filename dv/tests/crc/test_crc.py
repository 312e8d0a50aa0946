"""CRC engine tests against py3gpp nrCRCEncode."""
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from py3gpp.nrCRCEncode import nrCRCEncode

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

POLYS = {0: ("24A", 24), 1: ("24B", 24), 2: ("16", 16)}


def expected_crc(message, poly):
    """Return the CRC of a byte string as an integer with p0 in the top bit."""
    name, length = POLYS[poly]
    bits = np.unpackbits(np.frombuffer(bytes(message), dtype=np.uint8)).astype(int)
    coded = nrCRCEncode(bits, name)[:, 0]
    value = 0
    for bit in coded[-length:]:
        value = (value << 1) | int(bit)
    return value


def chunks(message, rng, random_split):
    """Split a message into words of 1 to 8 leading bytes."""
    words = []
    position = 0
    while position < len(message):
        take = rng.randint(1, 8) if random_split else 8
        words.append(message[position:position + take])
        position += take
    return words


async def idle(dut):
    dut.init.value = 0
    dut.valid.value = 0
    dut.data.value = 0
    dut.nbytes.value = 8


async def fold_message(dut, clk, words, poly, rng):
    """Clear the register, then fold each word with random idle cycles in between."""
    await FallingEdge(clk)
    dut.poly.value = poly
    dut.init.value = 1
    dut.valid.value = int(rng.random() < 0.5)
    dut.data.value = rng.getrandbits(64)
    await FallingEdge(clk)
    dut.init.value = 0
    for word in words:
        while rng.random() < 0.25:
            dut.valid.value = 0
            dut.data.value = rng.getrandbits(64)
            await FallingEdge(clk)
        padded = bytes(word) + bytes(rng.getrandbits(8) for _ in range(8 - len(word)))
        dut.valid.value = 1
        dut.data.value = int.from_bytes(padded, "little")
        dut.nbytes.value = len(word)
        await FallingEdge(clk)
    dut.valid.value = 0
    await RisingEdge(clk)
    await ReadOnly()
    return int(dut.crc.value)


@cocotb.test()
async def crc_random_messages(dut):
    """Random messages of 1 to 300 bytes in all three polynomials, whole and ragged words."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "crc_random_messages")
    rng = random.Random(11)
    await idle(dut)
    dut.poly.value = 0
    await reset(dut, clk)
    checked = 0
    for poly in POLYS:
        for trial in range(120):
            length = trial + 1 if trial < 40 else rng.randint(1, 300)
            message = bytes(rng.getrandbits(8) for _ in range(length))
            words = chunks(message, rng, random_split=trial % 2 == 1)
            got = await fold_message(dut, clk, words, poly, rng)
            want = expected_crc(message, poly)
            assert got == want, (f"CRC{POLYS[poly][0]} of {length} bytes in {len(words)} words: "
                                 f"got {got:06x}, expected {want:06x}")
            checked += 1
        dut._log.info("CRC%s: %d messages match", POLYS[poly][0], checked)
        checked = 0


@cocotb.test()
async def crc_zero_and_reset(dut):
    """A zero message keeps a zero CRC, and reset in mid-message clears the register."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "crc_zero_and_reset")
    rng = random.Random(12)
    await idle(dut)
    dut.poly.value = 0
    await reset(dut, clk)

    # Check the all-zero message
    got = await fold_message(dut, clk, [bytes(8)] * 4, 0, rng)
    assert got == 0, f"zero message gave {got:06x}"
    dut._log.info("zero message keeps a zero register")

    # Reset while a message is being folded
    message = bytes(rng.getrandbits(8) for _ in range(24))
    await fold_message(dut, clk, chunks(message, rng, False)[:2], 1, rng)
    await FallingEdge(clk)
    dut.rst_n.value = 0
    dut.valid.value = 1
    await FallingEdge(clk)
    dut.rst_n.value = 1
    dut.valid.value = 0
    await RisingEdge(clk)
    await ReadOnly()
    assert int(dut.crc.value) == 0, "register not cleared by reset"

    # Fold in the first cycle after reset
    await FallingEdge(clk)
    dut.valid.value = 1
    dut.poly.value = 1
    dut.nbytes.value = 8
    dut.data.value = int.from_bytes(message[:8], "little")
    await FallingEdge(clk)
    dut.valid.value = 0
    await ReadOnly()
    want = expected_crc(message[:8], 1)
    assert int(dut.crc.value) == want, "fold in the first cycle after reset"
    dut._log.info("reset clears the register and the next word folds normally")


def test_crc():
    run("crc", "nrv_crc", "test_crc", sources=["rtl/tx/nrv_crc.v"], test_dir=Path(__file__).parent)
