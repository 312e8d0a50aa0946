"""Inline top stream and command error tests"""
import numpy as np

import cocotb

from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import (LANES, ST_LEN_ERR, ST_PARAM_ERR, ST_SEQ_ERR, command, command_word, either, expect_decode,
                            expect_empty, padded, transmit)

# Fields of a command that decoded nothing
NO_DECODE = {"tb_crc_ok": 0, "phase": 0, "iter_min": 0, "iter_max": 0}


@cocotb.test()
async def parameter_error(dut):
    """A command that breaks a limit ends with one empty beat and its TB is dropped."""
    env = InlineEnv(dut, seed=21)
    start_watchdog(env.clk, 80000, "parameter_error")
    rng = np.random.default_rng(21)
    await env.start(LANES)
    expected = []
    tag = 0x0200

    # Break a different limit in each bad command
    bad_commands = [
        command(tag + 0, 560, 1800, bg2=1, Qm=3),
        command(tag + 3, 1000, 2401, Qm=2),
        command(tag + 6, 1000, 2400, max_iter=0),
        command(tag + 9, 4000, 9000, Qm=2),
    ]
    for index, bad in enumerate(bad_commands):
        good = [command(bad["tag"] + 1, 200, 1200, bg2=1), command(bad["tag"] + 2, 1000, 2400, Qm=4)]
        expected.append(expect_empty(bad["tag"], ST_PARAM_ERR, C=0, **NO_DECODE))
        await env.push(command_word(bad))
        env.source.send(bad["tag"], rng.integers(0, 256, 64 * (index + 2), dtype=np.uint8).tobytes())
        for desc in good:
            _, soft = transmit(desc, rng)
            expected.append(expect_decode(desc, soft))
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
        dut._log.info("bad command tag %d (%s) and two good ones queued", bad["tag"],
                      ["Qm 3", "G not a multiple of Qm", "max_iter 0", "Zc above the lane count"][index])
    await env.check(expected)


@cocotb.test()
async def length_error(dut):
    """A TB with TLAST early is padded, one with extra beats is cut, and both end with length error."""
    env = InlineEnv(dut, seed=22)
    start_watchdog(env.clk, 80000, "length_error")
    rng = np.random.default_rng(22)
    await env.start(LANES)
    expected = []
    tag = 0x0300

    # Build each short or long TB and a good command after it
    cases = [("early by several beats", 2400, -300), ("early inside the last beat", 2392, -5),
             ("two extra beats", 2384, 128), ("one extra beat after a full last beat", 2304, 64)]
    for index, (name, coded_bits, change) in enumerate(cases):
        desc = command(tag + 2 * index, 1000, coded_bits, Qm=4)
        _, soft = transmit(desc, rng)
        if change < 0:
            sent = soft[:len(soft) + change]
            expected.append(expect_decode(desc, padded(soft, len(sent), len(soft)), status=ST_LEN_ERR))
        else:
            extra = rng.integers(0, 256, -len(soft) % 64 + change, dtype=np.uint8).tobytes()
            sent = soft + extra
            expected.append(expect_decode(desc, soft, status=ST_LEN_ERR))
        await env.push(command_word(desc))
        env.source.send(desc["tag"], sent)

        good = command(tag + 2 * index + 1, 200, 1200, bg2=1)
        _, good_soft = transmit(good, rng)
        expected.append(expect_decode(good, good_soft))
        await env.push(command_word(good))
        env.source.send(good["tag"], good_soft)
        dut._log.info("tag %d: %s, %d soft bits sent for G %d", desc["tag"], name, len(sent), len(soft))
    await env.check(expected)


@cocotb.test()
async def tag_mismatch(dut):
    """A newer tag ends the head command with sequence error; an older tag is dropped."""
    env = InlineEnv(dut, seed=23)
    start_watchdog(env.clk, 80000, "tag_mismatch")
    rng = np.random.default_rng(23)
    await env.start(LANES)
    expected = []

    # Start near the tag wrap
    tags = [(0xFFFD + index) & 0xFFFF for index in range(6)]
    descs = [command(tags[0], 200, 1200, bg2=1), command(tags[1], 560, 1800, bg2=1, Qm=4),
             command(tags[2], 1000, 2400, Qm=4), command(tags[3], 200, 1200, bg2=1),
             command(tags[4], 24, 300, bg2=1), command(tags[5], 200, 1200, bg2=1)]
    softs = [transmit(desc, rng)[1] for desc in descs]
    for desc in descs:
        await env.push(command_word(desc))

    # TB 0 normal, then a stale TB, then TB 1
    env.source.send(tags[0], softs[0])
    expected.append(expect_decode(descs[0], softs[0]))
    env.source.send((tags[0] - 1) & 0xFFFF, rng.integers(0, 256, 200, dtype=np.uint8).tobytes())
    env.source.send(tags[1], softs[1])
    expected.append(expect_decode(descs[1], softs[1]))

    # TB 2 missing, so command 2 ends with sequence error and TB 3 goes to command 3
    env.source.send(tags[3], softs[3])
    expected.append(expect_empty(tags[2], ST_SEQ_ERR, **NO_DECODE))
    expected.append(expect_decode(descs[3], softs[3]))

    # A TB exactly 32767 tags older than the head, then TBs 4 and 5
    env.source.send((tags[4] - 0x7FFF) & 0xFFFF, rng.integers(0, 256, 130, dtype=np.uint8).tobytes())
    env.source.send(tags[4], softs[4])
    expected.append(expect_decode(descs[4], softs[4]))
    env.source.send(tags[5], softs[5])
    expected.append(expect_decode(descs[5], softs[5]))
    dut._log.info("tags %s queued with one stale TB, one skipped and one far older", [hex(t) for t in tags])
    await env.check(expected)


@cocotb.test()
async def missing_tlast(dut):
    """A TB without TLAST cannot shift later commands onto the wrong soft bits."""
    env = InlineEnv(dut, seed=24)
    start_watchdog(env.clk, 60000, "missing_tlast")
    rng = np.random.default_rng(24)
    await env.start(LANES)
    tag = 0x0380
    descs = [command(tag + index, 1000, 2400, Qm=4) if index % 2 else command(tag + index, 560, 1800, bg2=1, Qm=4)
             for index in range(4)]
    softs = [transmit(desc, rng)[1] for desc in descs]
    for desc in descs:
        await env.push(command_word(desc))

    # Send TB 1 without TLAST, so it either ends at the tag change or swallows TB 2
    env.source.send(descs[0]["tag"], softs[0])
    env.source.send(descs[1]["tag"], softs[1], last=False)
    for desc, soft in zip(descs[2:], softs[2:]):
        env.source.send(desc["tag"], soft)
    expected = [
        expect_decode(descs[0], softs[0]),
        either(expect_decode(descs[1], softs[1], status=ST_LEN_ERR), expect_decode(descs[1], softs[1])),
        either(expect_decode(descs[2], softs[2]), expect_empty(descs[2]["tag"], ST_SEQ_ERR, **NO_DECODE)),
        expect_decode(descs[3], softs[3]),
    ]
    dut._log.info("tag %d sent without TLAST between tags %d and %d", descs[1]["tag"], descs[0]["tag"],
                  descs[2]["tag"])
    await env.check(expected)
    dut._log.info("tags %s ended with status %s", [entry["tag"] for entry in env.sink.done],
                  [entry["status"] for entry in env.sink.done])
