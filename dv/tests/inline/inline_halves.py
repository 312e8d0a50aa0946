"""Inline top tests of the core lane halves"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb import inline_stim
from tb.axi_mem import DECERR, SLVERR
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import command_word, derive, sized_command, transmit
from tb.top_jobs import sizes_at
from inline_halves_base import CMD_ABORT, REG_CMD_CTRL, HarqSpace, expect_aborted, log_outputs, run_commands

BG1, BG2 = 0, 1

# Graphs and lifting sizes of the mixed stream, from the smallest lifting size up to the lane count
STREAMS = ((BG1, 64), (BG2, 64), (BG1, 2), (BG2, 7), (BG1, 13), (BG2, 24), (BG1, 40), (BG2, 52))


def random_fields(rng):
    """Per-block controls that each lane half keeps for its own code block."""
    harq = rng.random() < 0.5
    return dict(max_iter=int(rng.integers(3, 9)), et_en=int(rng.random() < 0.5), shift=int(rng.integers(4)),
                offset=int(rng.integers(4)), harq_en=int(harq), new_data=int(not harq or rng.random() < 0.3))


@cocotb.test()
async def paired_single_blocks(dut):
    """Single-block commands of one lifting size back to back, so that blocks of different commands pair in the
    cores, with the iteration limits, shift, offset, K' and HARQ use of each command drawn at random."""
    env = InlineEnv(dut, seed=71)
    start_watchdog(env.clk, 200_000, "paired_single_blocks")
    rng = np.random.default_rng(71)
    await env.start(inline_stim.LANES)
    sizes = sizes_at(BG1, 64, inline_stim.LANES)
    descs = [sized_command(0x1100 + n, BG1, sizes, float(rng.uniform(0.4, 0.8)), rng, **random_fields(rng))
             for n in range(14)]
    await run_commands(env, descs, rng, HarqSpace())
    log_outputs(env)
    dut._log.info("%d single-block commands at Zc 64 matched the model", len(descs))


@cocotb.test()
async def mixed_streams(dut):
    """Single-block commands of both base graphs and several lifting sizes in runs of one to three, so that the
    cores change stream between runs and blocks pair within them."""
    env = InlineEnv(dut, seed=72)
    start_watchdog(env.clk, 200_000, "mixed_streams")
    rng = np.random.default_rng(72)
    await env.start(inline_stim.LANES)
    descs = []
    while len(descs) < 16:
        bg2, zc = STREAMS[int(rng.integers(len(STREAMS)))]
        sizes = sizes_at(bg2, zc, inline_stim.LANES)
        for _ in range(int(rng.integers(1, 4))):
            descs.append(sized_command(0x1200 + len(descs), bg2, sizes, float(rng.uniform(0.3, 0.8)), rng,
                                       **random_fields(rng)))
    order = [(2 if desc["bg2"] else 1, derive(desc)["ZC"]) for desc in descs]
    dut._log.info("stream of graph and lifting size: %s", order)
    await run_commands(env, descs, rng, HarqSpace())
    log_outputs(env)
    changes = sum(first != second for first, second in zip(order, order[1:]))
    dut._log.info("%d commands with %d changes of graph or lifting size matched the model", len(descs), changes)


@cocotb.test()
async def harq_fetch_error_paired(dut):
    """A SLVERR and a DECERR on HARQ fetches among retransmissions that keep every half busy; each failing command
    reports its error and the commands after it complete."""
    env = InlineEnv(dut, seed=73)
    start_watchdog(env.clk, 200_000, "harq_fetch_error_paired")
    rng = np.random.default_rng(73)
    await env.start(inline_stim.LANES)
    sizes = sizes_at(BG1, 64, inline_stim.LANES)
    descs = [sized_command(0x1300 + n, BG1, sizes, 0.5, rng, harq_en=1, new_data=0, et_en=0,
                           max_iter=int(rng.integers(4, 7))) for n in range(10)]
    errors = {3: SLVERR, 6: DECERR}
    await run_commands(env, descs, rng, HarqSpace(), fetch_errors=errors)
    log_outputs(env)
    for index in errors:
        failed, after = env.sink.done[index], env.sink.done[index + 1]
        dut._log.info("tag %d: status %d phase %d resp %d, tag %d after it: status %d", failed["tag"],
                      failed["status"], failed["phase"], failed["resp"], after["tag"], after["status"])


async def wait_stalled(env, cycles, limit=30_000):
    """Wait until the soft-bit stream has offered a beat without TREADY for the given number of cycles in a row."""
    dut = env.dut
    stalled = 0
    for _ in range(limit):
        await ReadOnly()
        offered = int(dut.s_axis_soft_tvalid.value) and not int(dut.s_axis_soft_tready.value)
        stalled = stalled + 1 if offered else 0
        await RisingEdge(env.clk)
        if stalled >= cycles:
            return True
    return False


@cocotb.test()
async def abort_all_halves(dut):
    """An abort while single-block commands decode in every half and the soft-bit stream is stalled in the middle
    of a TB ends each command aborted, and the commands pushed after it decode as the model gives."""
    env = InlineEnv(dut, seed=74)
    start_watchdog(env.clk, 200_000, "abort_all_halves")
    rng = np.random.default_rng(74)
    await env.start(inline_stim.LANES)
    space = HarqSpace()
    sizes = sizes_at(BG1, 64, inline_stim.LANES)
    tag = 0x1400
    long = [sized_command(tag + n, BG1, sizes, 0.5, rng, et_en=0, max_iter=25, harq_en=n % 2) for n in range(9)]
    for desc in long:
        if desc["harq_en"]:
            space.place(desc)
        env.harq.track(desc)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], transmit(desc, rng)[1])

    # Abort once four TBs have been received and the stream has stalled inside a later one
    beats = sum(-(-desc["G"] // 64) for desc in long[:4])
    while env.source.sent_beats < beats:
        await RisingEdge(env.clk)
    stalled = await wait_stalled(env, 100)
    assert not env.sink.done, "a command ended before the abort"
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    dut._log.info("abort with %d of %d soft-bit beats sent, stream %s", env.source.sent_beats,
                  sum(-(-desc["G"] // 64) for desc in long), "stalled" if stalled else "never stalled")
    expected = [expect_aborted(desc) for desc in long]
    await env.check(expected, cycles=60_000)
    log_outputs(env)

    # Run commands of both graphs after the abort
    after = [sized_command(tag + 9, BG1, sizes, 0.5, rng, harq_en=1, new_data=1),
             sized_command(tag + 10, BG2, sizes_at(BG2, 64, inline_stim.LANES), 0.5, rng)]
    await run_commands(env, after, rng, space, base=len(expected))
    log_outputs(env, len(expected))
    dut._log.info("%d commands aborted in the cores, two commands after the abort matched the model", len(long))
