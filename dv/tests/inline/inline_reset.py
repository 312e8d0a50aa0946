"""Inline top backpressure and reset tests"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_PUSH, REG_CMD_STATUS, REG_CMD_WORD, InlineEnv
from tb.inline_stim import LANES, ST_BAD_WITHOUT_TB, command, command_word, expect_decode, expect_empty, transmit

HARQ_BASE = 0x50000


@cocotb.test()
async def output_backpressure(dut):
    """Heavy TREADY backpressure on the decoded stream loses and reorders nothing."""
    env = InlineEnv(dut, seed=41, soft_gap=0.05, dec_ready=0.15)
    start_watchdog(env.clk, 150000, "output_backpressure")
    rng = np.random.default_rng(41)
    await env.start(LANES)
    expected = []

    # Queue long outputs so that the output stalls the decode path
    tag = 0x0600
    descs = [command(tag + index, 1384, 3000, Qm=6) if index % 2 == 0 else command(tag + index, 560, 1800, bg2=1, Qm=4)
             for index in range(8)]
    descs[3].update(harq_en=1, harq_addr=HARQ_BASE)
    for desc in descs:
        _, soft = transmit(desc, rng)
        expected.append(expect_decode(desc, soft))
        env.harq.track(desc, expected[-1])
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)

    # Watch the input stall while the output is held
    stalled = 0
    while len(env.sink.done) < len(expected):
        await RisingEdge(env.clk)
        await ReadOnly()
        stalled += int(bool(dut.s_axis_soft_tvalid.value) and not dut.s_axis_soft_tready.value)
    dut._log.info("soft-bit stream stalled for %d cycles behind the output", stalled)
    await RisingEdge(env.clk)
    await env.check(expected)
    assert env.harq.entry(descs[3]["tag"])["compared"], "HARQ buffer under backpressure not compared at TLAST"

    # Hold TREADY low until the soft-bit stream stops. The lane halves of both cores take many TBs before the
    # stall reaches the stream, so a full command FIFO is sent.
    base = len(env.sink.done)
    env.sink.ready = 0.0
    more = []
    for index in range(16):
        desc = command(tag + 8 + index, 1384, 3000, Qm=6)
        _, soft = transmit(desc, rng)
        more.append(expect_decode(desc, soft))
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
    await env.cycles(6000)
    sent = env.source.sent_beats
    await env.cycles(1000)
    dut._log.info("output held: %d soft beats waiting, %d taken in the last 1000 cycles", env.source.pending,
                  env.source.sent_beats - sent)
    assert env.source.pending > 0, "every TB was taken with the output held, so nothing pushed back"
    assert env.source.sent_beats == sent, "soft bits still taken after 6000 cycles of a held output"

    # Release the output and check every held command
    env.sink.ready = 0.3
    await env.check(more, base)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with commands in flight, then a CMD_PUSH in the first cycle after reset."""
    env = InlineEnv(dut, seed=42, dec_ready=0.5)
    start_watchdog(env.clk, 120000, "reset_in_traffic")
    rng = np.random.default_rng(42)
    await env.start(LANES)

    for round_index, wait in enumerate((0, 1500, 4000)):
        # Start traffic and cut it at a different point each round
        tag = 0x0700 + 0x10 * round_index
        for index in range(4):
            desc = command(tag + index, 1000, 2400, Qm=4, harq_en=index == 1, harq_addr=HARQ_BASE)
            _, soft = transmit(desc, rng)
            env.harq.track(desc, expect_decode(desc, soft))
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
        await env.cycles(wait)
        dut._log.info("round %d: reset %d cycles into traffic, %d beats sent, %d commands ended so far", round_index,
                      wait, env.source.sent_beats, len(env.sink.done))
        await env.reset()

        # Push the reset command words in the first cycle after reset
        base = len(env.sink.done)
        await env.axil.write(REG_CMD_PUSH, 1)
        dut._log.info("CMD_PUSH presented in the first cycle after reset, address taken after %d cycles",
                      env.axil.address_wait)
        status = await env.axil.read(REG_CMD_STATUS)
        word = await env.axil.read(REG_CMD_WORD)
        dut._log.info("after reset: CMD_STATUS %#x, CMD_WORD0 %#x", status, word)
        assert word == 0, f"CMD_WORD0 reads {word:#x} after reset"
        assert status & 0x1F <= 1, f"CMD_STATUS shows {status & 0x1F} commands after reset and one push"
        expected = [expect_empty(0, ST_BAD_WITHOUT_TB, C=0)]

        # Run fresh commands after it
        for index in range(1, 3):
            desc = command(index, 560, 1800, bg2=1, Qm=4)
            _, soft = transmit(desc, rng)
            expected.append(expect_decode(desc, soft))
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
        await env.check(expected, base)

    # Report reset handshake faults once every round has run
    for problem in env.reset_errors:
        dut._log.error(problem)
    assert not env.reset_errors, f"{len(env.reset_errors)} handshake outputs seen high in reset, first: " \
                                 f"{env.reset_errors[0]}"
