"""Inline command queue tests"""
import random

import numpy as np

import cocotb

from nrv_model import job
from nrv_model.queues import Statistics
from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, InlineEnv
from tb.inline_stim import (LANES, PH_HARQ_RD, ST_DMA_RD_ERR, ST_LEN_ERR, ST_OK, ST_PARAM_ERR, ST_SEQ_ERR, command,
                            command_word, either, expect_decode, expect_empty, expect_failed, padded, transmit)

REG_STAT_BASE = 0x020
STAT_NAMES = ("jobs", "cbs", "cb_fail", "iters", "errors")
REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
CMD_FLUSH = 1 << 1
CMD_DEPTH = 16
IRQ_CMD_DROP = 1 << 16
ST_ABORTED = 4
ST_FLUSHED = 5
HARQ_BASE = 0x40000
SMALL = {"A": 200, "G": 1200, "bg2": 1}


async def read_statistics(env):
    return {name: await env.axil.read(REG_STAT_BASE + 4 * number) for number, name in enumerate(STAT_NAMES)}


async def command_status(env):
    value = await env.axil.read(REG_CMD_STATUS)
    return value & 0x1F, value >> 8 & 1


def decoded(desc, soft, harq=None):
    """(iterations, converged) of each code block of the model's decode."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), harq, lanes=LANES)
    return Statistics().decoded(result)


def expect_aborted(desc):
    """An aborted command ends with one empty beat, or with its A/8 undefined bytes once its output started."""
    return either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8))


@cocotb.test()
async def command_fifo_full_and_empty(dut):
    """Pushes fill the command FIFO, CMD_STATUS reports full, one more push is dropped with its interrupt, and the
    FIFO drains to empty."""
    env = InlineEnv(dut, seed=61)
    start_watchdog(env.clk, 250_000, "command_fifo_full_and_empty")
    rng = np.random.default_rng(61)
    await env.start(LANES)
    count, full = await command_status(env)
    assert (count, full) == (0, 0), f"CMD_STATUS count {count} full {full} after reset"
    await env.axil.write(REG_IRQ_ENABLE, IRQ_CMD_DROP)

    # Push without soft bits until the FIFO reports full
    tag = 0x0600
    pushed = []
    counts = []
    while True:
        desc = command(tag + len(pushed), **SMALL)
        await env.push(command_word(desc), wait_room=False)
        pushed.append(desc)
        count, full = await command_status(env)
        counts.append(count)
        if full or len(pushed) == 3 * CMD_DEPTH:
            break
    assert full, f"CMD_STATUS never reported full after {len(pushed)} pushes, counts {counts}"
    assert count == CMD_DEPTH, f"CMD_STATUS count {count} when full"
    assert not await env.axil.read(REG_IRQ_STATUS) & IRQ_CMD_DROP, "drop interrupt before any push was dropped"
    dut._log.info("FIFO full after %d pushes, counts %s", len(pushed), counts)

    # One more push is dropped and raises the interrupt
    dropped = command(tag + len(pushed), **SMALL)
    await env.push(command_word(dropped), wait_room=False)
    await env.cycles(4)
    assert await env.axil.read(REG_IRQ_STATUS) & IRQ_CMD_DROP, "no drop interrupt for a push on a full FIFO"
    assert int(dut.irq.value), "irq low with the drop interrupt enabled"
    assert await command_status(env) == (CMD_DEPTH, 1), "a dropped push changed CMD_STATUS"
    await env.axil.write(REG_IRQ_STATUS, IRQ_CMD_DROP)
    await env.cycles(2)
    assert not int(dut.irq.value), "irq high after the drop interrupt was cleared"

    # Send the TBs, push the dropped command again once there is room, and drain
    expected = []
    for desc in pushed:
        _, soft = transmit(desc, rng)
        expected.append(expect_decode(desc, soft))
        env.source.send(desc["tag"], soft)
    _, soft = transmit(dropped, rng)
    expected.append(expect_decode(dropped, soft))
    await env.push(command_word(dropped))
    env.source.send(dropped["tag"], soft)
    await env.check(expected)
    count, full = await command_status(env)
    assert (count, full) == (0, 0), f"CMD_STATUS count {count} full {full} after every command ended"
    statistics = await read_statistics(env)
    assert statistics["jobs"] == len(expected) and statistics["errors"] == 0, f"statistics {statistics}"
    dut._log.info("%d commands ended, FIFO empty, the dropped push never reached the output", len(expected))


@cocotb.test()
async def statistics_after_errors(dut):
    """Every statistics counter against the model after commands with parameter, length, sequence and HARQ
    errors and blocks that do not converge."""
    env = InlineEnv(dut, seed=62, soft_gap=0.3, dec_ready=0.6)
    start_watchdog(env.clk, 400_000, "statistics_after_errors")
    rng = np.random.default_rng(62)
    pick = random.Random(62)
    await env.start(LANES)
    start = await read_statistics(env)
    assert not any(start.values()), f"statistics not zero after reset: {start}"
    stats = Statistics()
    expected = []
    tag = 0x0700
    bad_harq = HARQ_BASE
    env.memory.error_ranges.append((bad_harq, bad_harq + 0x2000))
    kinds = [kind for kind in ("good", "good", "weak", "weak", "param", "early", "extra", "skip", "harq")
             for _ in range(3)]
    pick.shuffle(kinds)

    for index, kind in enumerate(kinds):
        shape = dict(pick.choice(({"A": 200, "G": 1200, "bg2": 1}, {"A": 560, "G": 1800, "bg2": 1, "Qm": 4},
                                  {"A": 1000, "G": 2400, "Qm": 4})))
        desc = command(tag, shape.pop("A"), shape.pop("G"), max_iter=pick.randint(2, 8), **shape)
        if kind == "weak":
            desc.update(max_iter=pick.randint(1, 3), et_en=pick.randint(0, 1))
        if kind == "param":
            desc["NL"] = 0
        if kind == "harq":
            desc.update(harq_en=1, new_data=0, harq_addr=bad_harq, et_en=0)
        sigma = 40.0 if kind == "weak" else 8.0
        soft = transmit(dict(desc, NL=1), rng, sigma=sigma)[1]
        await env.push(command_word(desc))

        # Shape the stream and count the expected statistics
        if kind in ("good", "weak"):
            expected.append(expect_decode(desc, soft))
            stats.job(ST_OK, blocks=decoded(desc, soft))
            env.source.send(tag, soft)
        elif kind == "param":
            expected.append(expect_empty(tag, ST_PARAM_ERR, C=0))
            stats.job(ST_PARAM_ERR)
            env.source.send(tag, soft[:640])
        elif kind == "early":
            count = pick.randint(64, len(soft) - 1)
            sent = padded(soft, count, len(soft))
            expected.append(expect_decode(desc, sent, status=ST_LEN_ERR))
            stats.job(ST_LEN_ERR, blocks=decoded(desc, sent))
            env.source.send(tag, soft[:count])
        elif kind == "extra":
            extra = rng.integers(0, 256, -len(soft) % 64 + 64 * pick.randint(1, 3), dtype=np.uint8).tobytes()
            expected.append(expect_decode(desc, soft, status=ST_LEN_ERR))
            stats.job(ST_LEN_ERR, blocks=decoded(desc, soft))
            env.source.send(tag, soft + extra)
        elif kind == "skip":
            expected.append(expect_empty(tag, ST_SEQ_ERR))
            stats.job(ST_SEQ_ERR)
        else:
            expected.append(expect_failed(tag, ST_DMA_RD_ERR, desc["A"] // 8, phase=PH_HARQ_RD))
            stats.job(ST_DMA_RD_ERR, maybe_blocks=[(desc["max_iter"], None)])
            env.source.send(tag, soft)
        dut._log.info("command %d tag %d: %s, A %d, max_iter %d", index, tag, kind, desc["A"], desc["max_iter"])
        tag += 1

    # Close with a good command so that a final skip is resolved
    desc = command(tag, **SMALL)
    soft = transmit(desc, rng)[1]
    expected.append(expect_decode(desc, soft))
    stats.job(ST_OK, blocks=decoded(desc, soft))
    await env.push(command_word(desc))
    env.source.send(tag, soft)
    await env.check(expected, cycles=300_000)

    measured = await read_statistics(env)
    dut._log.info("statistics %s, model from %s to %s", measured, stats.low, stats.high)
    problems = stats.mismatches(measured)
    assert not problems, "; ".join(problems)
    dut._log.info("statistics match the model after %d commands", len(expected))


@cocotb.test()
async def command_flush(dut):
    """A flush ends every command whose TB has not started with status flushed, and later TBs of those tags are
    dropped."""
    env = InlineEnv(dut, seed=63)
    start_watchdog(env.clk, 150_000, "command_flush")
    rng = np.random.default_rng(63)
    await env.start(LANES)
    tag = 0x0800
    commands = [command(tag + n, 1000, 2400, Qm=4, et_en=0, max_iter=20) for n in range(4)]
    streams = [transmit(desc, rng)[1] for desc in commands]
    for desc in commands:
        await env.push(command_word(desc))

    # Start the first TB only, then flush the rest
    env.source.send(tag, streams[0])
    while env.source.pending:
        await env.cycles(10)
    await env.cycles(50)
    await env.axil.write(REG_CMD_CTRL, CMD_FLUSH)
    expected = [expect_decode(commands[0], streams[0])]
    expected += [expect_empty(desc["tag"], ST_FLUSHED, C=0) for desc in commands[1:]]
    await env.check(expected, cycles=15_000)
    assert await command_status(env) == (0, 0), "commands left after the flush"

    # Send the flushed tags' TBs late, to be dropped, and run the next command
    after = command(tag + 4, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    for desc, soft in zip(commands[1:], streams[1:]):
        env.source.send(desc["tag"], soft)
    env.source.send(after["tag"], after_soft)
    await env.check(expected + [expect_decode(after, after_soft)])
    dut._log.info("flush ended three commands, their late TBs were dropped")


@cocotb.test()
async def command_abort(dut):
    """An abort ends every command not yet ended with status aborted, including one whose TB is half received."""
    env = InlineEnv(dut, seed=64)
    start_watchdog(env.clk, 150_000, "command_abort")
    rng = np.random.default_rng(64)
    await env.start(LANES)
    tag = 0x0900
    commands = [command(tag + n, 1000, 2400, Qm=4, et_en=0, max_iter=25) for n in range(3)]
    streams = [transmit(desc, rng)[1] for desc in commands]
    for desc in commands:
        await env.push(command_word(desc))

    # Send the first TB and half of the second, then abort
    env.source.send(tag, streams[0])
    env.source.send(tag + 1, streams[1][:1280], last=False)
    while env.source.pending:
        await env.cycles(10)
    await env.cycles(200)
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    expected = [expect_aborted(desc) for desc in commands]
    await env.check(expected, cycles=15_000)
    assert await command_status(env) == (0, 0), "commands left after the abort"

    # Send the rest of the cut TB, to be dropped, and run the next command
    after = command(tag + 3, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    env.source.send(tag + 1, streams[1][1280:])
    env.source.send(after["tag"], after_soft)
    await env.check(expected + [expect_decode(after, after_soft)])
    statistics = await read_statistics(env)
    assert statistics["errors"] == 3, f"STAT_ERRORS {statistics['errors']} after three aborted commands"
    dut._log.info("abort ended three commands, the rest of the cut TB was dropped")
