"""Inline top decode tests"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, InlineEnv
from tb.inline_stim import LANES, command, command_word, expect_decode, harq_stride, transmit

HARQ_BASE = 0x40000
IRQ_CMD_DROP = 1 << 16


@cocotb.test()
async def back_to_back(dut):
    """Commands of both graphs pushed ahead of their TBs decode in order."""
    env = InlineEnv(dut, seed=11)
    start_watchdog(env.clk, 120000, "back_to_back")
    rng = np.random.default_rng(11)
    await env.start(LANES)

    # Build commands with consecutive tags
    tag = 0x0100
    plans = [
        (command(tag + 0, 200, 1200, bg2=1), 24.0, 8.0),
        (command(tag + 1, 1000, 2400, Qm=4), 24.0, 10.0),
        (command(tag + 2, 560, 1800, bg2=1, Qm=4, NL=2, harq_en=1, harq_addr=HARQ_BASE), 20.0, 12.0),
        (command(tag + 3, 1384, 3000, Qm=6, shift=1, offset=2), 30.0, 12.0),
        (command(tag + 4, 24, 300, bg2=1, rv=1), 24.0, 8.0),
        (command(tag + 5, 1000, 2400, rv=3, lbrm_en=1, tbs_lbrm=1400, et_en=0, max_iter=3), 24.0, 8.0),
        (command(tag + 6, 200, 1200, bg2=1, max_iter=4, shift=2), 10.0, 22.0),
        (command(tag + 7, 1384, 3000, Qm=6, shift=1, offset=2), 30.0, 12.0),
    ]
    expected, streams = [], []
    for desc, amplitude, sigma in plans:
        _, soft = transmit(desc, rng, amplitude, sigma)
        expected.append(expect_decode(desc, soft))
        streams.append((desc["tag"], soft))
        dut._log.info("command tag %d: A %d G %d bg2 %d, model status %d fields %s", desc["tag"], desc["A"],
                      desc["G"], desc["bg2"], expected[-1]["status"], expected[-1]["fields"])

    # Push every command before any soft bit
    entries = [env.harq.track(desc, want) for (desc, _, _), want in zip(plans, expected)]
    for desc, _, _ in plans:
        await env.push(command_word(desc))
    queued = await env.queued()
    dut._log.info("%d commands queued", queued)
    assert queued == len(plans), f"CMD_STATUS shows {queued} commands, {len(plans)} pushed"

    # Stream every TB back to back
    for stream_tag, soft in streams:
        env.source.send(stream_tag, soft)
    await env.check(expected)

    # Check that the HARQ buffer written for new data was compared at its TLAST beat
    harq_desc = plans[2][0]
    assert entries[2]["compared"], "HARQ buffer of the new-data command not compared at its TLAST beat"
    dut._log.info("HARQ buffer of tag %d compared, stride %d", harq_desc["tag"], harq_stride(harq_desc))
    assert await env.queued() == 0, "commands left in the FIFO"


@cocotb.test()
async def soft_bits_before_command(dut):
    """A TB that arrives before its command is held and then decoded."""
    env = InlineEnv(dut, seed=12)
    start_watchdog(env.clk, 60000, "soft_bits_before_command")
    rng = np.random.default_rng(12)
    await env.start(LANES)
    expected = []

    for tag, desc in ((0x7FFF, command(0x7FFF, 560, 1800, bg2=1, Qm=4)),
                      (0x8000, command(0x8000, 1000, 2400, Qm=2))):
        _, soft = transmit(desc, rng)
        expected.append(expect_decode(desc, soft))

        # Offer the TB with no command queued
        env.source.send(tag, soft)
        accepted = False
        for _ in range(400):
            await RisingEdge(env.clk)
            await ReadOnly()
            accepted |= bool(dut.s_axis_soft_tready.value and dut.s_axis_soft_tvalid.value)
        assert not accepted, f"soft bits of tag {tag} accepted with no command queued"
        assert env.source.pending == -(-len(soft) // 64), "beats of the held TB were taken"
        dut._log.info("tag %d held for 400 cycles with no command queued", tag)

        # Push its command and let it run
        await RisingEdge(env.clk)
        await env.push(command_word(desc))
        await env.check(expected)


@cocotb.test()
async def command_fifo_full(dut):
    """A push into a full command FIFO is dropped and flagged, and the queued commands still run."""
    env = InlineEnv(dut, seed=13)
    start_watchdog(env.clk, 60000, "command_fifo_full")
    rng = np.random.default_rng(13)
    await env.start(LANES)
    await env.axil.write(REG_IRQ_ENABLE, IRQ_CMD_DROP)

    # Fill the FIFO with small commands and no soft bits
    tag = 0x0C00
    descs = []
    while True:
        status = await env.axil.read(REG_CMD_STATUS)
        if status >> 8 & 1:
            break
        assert len(descs) < 32, "CMD_STATUS never reports full"
        assert status & 0x1F == len(descs), f"CMD_STATUS counts {status & 0x1F} with {len(descs)} pushed"
        descs.append(command(tag + len(descs), 24, 300, bg2=1))
        await env.push(command_word(descs[-1]), wait_room=False)
    dut._log.info("command FIFO full after %d pushes", len(descs))

    # Push once more and check that it is dropped and flagged
    assert not int(dut.irq.value), "irq high before any drop"
    await env.push(command_word(command(tag + len(descs), 24, 300, bg2=1)), wait_room=False)
    status = await env.axil.read(REG_CMD_STATUS)
    flags = await env.axil.read(REG_IRQ_STATUS)
    assert status & 0x1F == len(descs), f"CMD_STATUS counts {status & 0x1F} after a push into a full FIFO"
    assert flags & IRQ_CMD_DROP, f"IRQ_STATUS {flags:#x} does not flag the dropped command"
    assert int(dut.irq.value), "irq low with the drop flag enabled"
    await env.axil.write(REG_IRQ_STATUS, IRQ_CMD_DROP)
    flags = await env.axil.read(REG_IRQ_STATUS)
    assert not flags & IRQ_CMD_DROP and not int(dut.irq.value), "drop flag survives its write-one-to-clear"
    dut._log.info("dropped push flagged and cleared")

    # Drain the queued commands
    expected = []
    for desc in descs:
        _, soft = transmit(desc, rng)
        expected.append(expect_decode(desc, soft))
        env.source.send(desc["tag"], soft)
    await env.check(expected)
