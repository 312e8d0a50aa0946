"""Inline top command order test"""
import random

import numpy as np

import cocotb

from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import (LANES, ST_BAD_WITHOUT_TB, ST_LEN_ERR, ST_SEQ_ERR, command, command_word, expect_decode,
                            expect_empty, padded, transmit)

SHAPES = [
    {"A": 200, "G": 1200, "bg2": 1},
    {"A": 24, "G": 300, "bg2": 1, "rv": 2},
    {"A": 560, "G": 1800, "bg2": 1, "Qm": 4},
    {"A": 1000, "G": 2400, "Qm": 4},
    {"A": 1384, "G": 3000, "Qm": 6, "shift": 1},
    {"A": 1000, "G": 1920, "Qm": 8, "lbrm_en": 1, "tbs_lbrm": 1600, "rv": 3},
]
KINDS = ["good"] * 6 + ["param", "early", "extra", "skip", "stale"]


@cocotb.test()
async def random_mix(dut):
    """A random mix of good and faulty commands ends with one TLAST beat each, in command order."""
    env = InlineEnv(dut, seed=51, soft_gap=0.3, dec_ready=0.5)
    start_watchdog(env.clk, 200000, "random_mix")
    rng = np.random.default_rng(51)
    pick = random.Random(51)
    await env.start(LANES)
    expected = []
    first_tag = tag = 0x0900

    for index in range(24):
        kind = pick.choice(KINDS)
        shape = dict(pick.choice(SHAPES))
        desc = command(tag, shape.pop("A"), shape.pop("G"), **shape)
        if kind == "param":
            desc["NL"] = 0
        soft = transmit(desc, rng)[1] if kind != "param" else b""
        await env.push(command_word(desc))

        # Shape the stream of this command
        if kind == "good":
            expected.append(expect_decode(desc, soft))
            env.source.send(tag, soft)
        elif kind == "param":
            expected.append(expect_empty(tag, ST_BAD_WITHOUT_TB, C=0))
        elif kind == "early":
            count = pick.randint(1, len(soft) - 1)
            expected.append(expect_decode(desc, padded(soft, count, len(soft)), status=ST_LEN_ERR))
            env.source.send(tag, soft[:count])
        elif kind == "extra":
            extra = rng.integers(0, 256, -len(soft) % 64 + 64 * pick.randint(1, 3), dtype=np.uint8).tobytes()
            expected.append(expect_decode(desc, soft, status=ST_LEN_ERR))
            env.source.send(tag, soft + extra)
        elif kind == "skip":
            expected.append(expect_empty(tag, ST_SEQ_ERR, iter_min=0, iter_max=0))
        else:
            expected.append(expect_decode(desc, soft))
            stale = (first_tag - pick.randint(1, 40)) & 0xFFFF
            env.source.send(stale, rng.integers(0, 256, 150, dtype=np.uint8).tobytes())
            env.source.send(tag, soft)
        dut._log.info("command %d tag %d: %s, A %d", index, tag, kind, desc["A"])
        tag += 1

    # Close the stream with a good command so that a final skip is resolved
    desc = command(tag, 200, 1200, bg2=1)
    soft = transmit(desc, rng)[1]
    expected.append(expect_decode(desc, soft))
    await env.push(command_word(desc))
    env.source.send(tag, soft)
    await env.check(expected)
    await env.cycles(500)
    assert len(env.sink.done) == len(expected), f"{len(env.sink.done)} TLAST beats for {len(expected)} commands"
