"""Inline top HARQ tests"""
import numpy as np

import cocotb

from tb.clock import start_watchdog
from tb.inline_env import RESP_SLVERR, InlineEnv
from tb.inline_stim import (LANES, PH_HARQ_RD, ST_DMA_RD_ERR, command, command_word, expect_decode, expect_empty, expect_failed,
                            transmit)

HARQ_A = 0x10000
HARQ_B = 0x20000
HARQ_BAD = 0x30000
HARQ_C = 0x38000


async def run_one(env, desc, soft, harq=None):
    """Push one command with its TB, wait for its output and return the model's expectation."""
    want = expect_decode(desc, soft, harq)
    entry = env.harq.track(desc, want)
    base = len(env.sink.done)
    await env.push(command_word(desc))
    env.source.send(desc["tag"], soft)
    await env.check([want], base)
    assert entry["compared"], f"tag {desc['tag']}: HARQ buffers not compared at its TLAST beat"
    return want


@cocotb.test()
async def retransmission(dut):
    """A second redundancy version is combined into the first and written back."""
    env = InlineEnv(dut, seed=31)
    start_watchdog(env.clk, 100000, "retransmission")
    rng = np.random.default_rng(31)
    await env.start(LANES)
    tag = 0x0400

    # Process A, BG2 at full Ncb, rv 0 then rv 2 at low SNR
    first = command(tag, 560, 1800, bg2=1, Qm=4, harq_en=1, new_data=1, rv=0, harq_addr=HARQ_A, max_iter=6)
    tb, soft = transmit(first, rng, 10.0, 20.0)
    want = await run_one(env, first, soft)
    second = dict(first, tag=tag + 1, new_data=0, rv=2)
    _, soft = transmit(second, rng, 10.0, 20.0, tb=tb)
    want = await run_one(env, second, soft, harq={0: env.harq_buffer(HARQ_A, len(want["harq"][0]))})

    # Process B, BG1 on a limited Ncb with rv 3 wrapping past it, three transmissions with repetition
    first = command(tag + 2, 1000, 2400, Qm=2, harq_en=1, new_data=1, rv=0, harq_addr=HARQ_B, lbrm_en=1,
                    tbs_lbrm=1400, max_iter=5)
    tb, soft = transmit(first, rng, 12.0, 18.0)
    want = await run_one(env, first, soft)
    for step, (rv, coded_bits) in enumerate(((3, 2400), (1, 4800))):
        again = dict(first, tag=tag + 3 + step, new_data=0, rv=rv, G=coded_bits)
        _, soft = transmit(again, rng, 12.0, 18.0, tb=tb)
        held = env.harq_buffer(HARQ_B, len(want["harq"][0]))
        want = await run_one(env, again, soft, harq={0: held})
    assert want["payload"] == tb, "process B did not recover its TB after three transmissions"


# The buffer at HARQ_C keeps the memory model's random fill, so the fetch also meets
# stored bytes of -128
@cocotb.test()
async def harq_fetch_error(dut):
    """An SLVERR on a HARQ fetch ends that command with a read error and the next one runs normally."""
    env = InlineEnv(dut, seed=32)
    start_watchdog(env.clk, 80000, "harq_fetch_error")
    rng = np.random.default_rng(32)
    await env.start(LANES)
    tag = 0x0500
    expected = []

    # Fail every read of one buffer
    env.memory.error_ranges.append((HARQ_BAD, HARQ_BAD + 0x1000))
    bad = command(tag, 560, 1800, bg2=1, Qm=4, harq_en=1, new_data=0, rv=2, harq_addr=HARQ_BAD)
    _, soft = transmit(bad, rng)
    expected.append(expect_failed(tag, ST_DMA_RD_ERR, 560 // 8, phase=PH_HARQ_RD, resp=RESP_SLVERR))
    env.harq.track(bad)
    await env.push(command_word(bad))
    env.source.send(tag, soft)

    # Follow it with a HARQ command on a good buffer and a plain one
    after = command(tag + 1, 560, 1800, bg2=1, Qm=4, harq_en=1, new_data=0, rv=0, harq_addr=HARQ_C)
    _, after_soft = transmit(after, rng)
    held = env.harq_buffer(HARQ_C, 3200)
    expected.append(expect_decode(after, after_soft, harq={0: held}))
    plain = command(tag + 2, 1000, 2400, Qm=4)
    _, plain_soft = transmit(plain, rng)
    expected.append(expect_decode(plain, plain_soft))
    entry = env.harq.track(after, expected[1])
    for desc, stream in ((after, after_soft), (plain, plain_soft)):
        await env.push(command_word(desc))
        env.source.send(desc["tag"], stream)
    dut._log.info("HARQ fetch of tag %d fails, tags %d and %d follow", tag, tag + 1, tag + 2)
    await env.check(expected)
    assert entry["compared"], "HARQ buffer of the command after the fetch error not compared at its TLAST beat"
