"""Inline top tests with several code blocks"""
import numpy as np

import cocotb

from tb.clock import start_watchdog
from tb import inline_stim
from tb.inline_env import InlineEnv
from tb.inline_stim import command, command_word, expect_decode, transmit

LANES = 384
HARQ_BASE = 0x20000


@cocotb.test()
async def several_code_blocks(dut):
    """TBs of two and three code blocks on both graphs, with HARQ new data and the iteration pool."""
    inline_stim.LANES = LANES
    env = InlineEnv(dut, seed=61, dec_ready=0.6)
    start_watchdog(env.clk, 200000, "several_code_blocks")
    rng = np.random.default_rng(61)
    await env.start(LANES)
    tag = 0x0A00

    # Build TBs of two and three code blocks
    plans = [
        (command(tag, 3848, 9600, bg2=1, Qm=2), 24.0, 9.0),
        (command(tag + 1, 8456, 12000, Qm=4, harq_en=1, harq_addr=HARQ_BASE), 24.0, 10.0),
        (command(tag + 2, 7704, 15000, bg2=1, Qm=6, pool_en=1, max_iter=4, iter_cap=8), 16.0, 10.0),
        (command(tag + 3, 200, 1200, bg2=1), 24.0, 8.0),
    ]
    expected = []
    for desc, amplitude, sigma in plans:
        _, soft = transmit(desc, rng, amplitude, sigma)
        expected.append(expect_decode(desc, soft))
        env.harq.track(desc, expected[-1])
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        dut._log.info("tag %d: A %d, C %d, Zc %d, model fields %s", desc["tag"], desc["A"],
                      expected[-1]["tbp"]["C"], expected[-1]["tbp"]["ZC"], expected[-1]["fields"])
    await env.check(expected)

    # Check that each code block's HARQ buffer was compared at the TLAST beat
    assert env.harq.entry(tag + 1)["compared"], "HARQ buffers not compared at the TLAST beat"
    dut._log.info("HARQ buffers of %d code blocks matched at the TLAST beat", expected[1]["tbp"]["C"])
