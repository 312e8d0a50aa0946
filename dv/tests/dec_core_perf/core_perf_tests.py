"""Decoder core throughput and stress tests at 384 lanes."""
import random

import numpy as np
import cocotb

from core_env import HALF_NAMES, Block, CoreEnv, check_result, compare_stream, gen_schedule, predicted
from tb.clock import reset, start_clock, start_watchdog

TARGET_ITER = {1: 371, 2: 231}
# Cycles per stream iteration of release 1.2, which skip_thr 0 must keep
RELEASE_ITER = {1: 336, 2: 229}
TARGET_USE = 0.85
TARGET_BLOCK = 1900
EDGES = {1: 316, 2: 197}
BACK_TO_BACK = {1: 6, 2: 4}


async def setup(dut, seed, name, cycles, load_gap=0.0, hd_ready=1.0):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    env = CoreEnv(dut, clk, random.Random(seed), load_gap=load_gap, hd_ready=hd_ready)
    await reset(dut, clk)
    env.start()
    dut._log.info("%s: seed %d", name, seed)
    return env, np.random.default_rng(seed)


async def run_blocks(dut, env, blocks, limit):
    async def feed():
        for block in blocks:
            dut._log.info("load: tag %d, BG%d Zc %d, ET %d, %d iterations", block.tag, block.bg, block.zc,
                          block.et, block.max_iter)
            await env.load(block)

    cocotb.start_soon(feed())
    await env.wait_results(len(env.results) + len(blocks), limit)


def iteration_starts(env, block):
    """Cycle of the first enabled write of each own iteration of a block."""
    starts = {}
    for cycle, iteration in env.block_writes(block):
        starts.setdefault(iteration, cycle)
    return starts


def iteration_cycles(env, block, bg, label):
    """Cycles per own iteration from iteration 2 to 8, asserted against the target and the check-node use."""
    writes = env.block_writes(block)
    counts = [sum(1 for _, it in writes if it == iteration) for iteration in range(1, 9)]
    assert counts == [EDGES[bg]] * 8, f"{label}: enabled writes per iteration {counts}"
    starts = iteration_starts(env, block)
    per_iter = (starts[8] - starts[2]) / 6
    use = EDGES[bg] / per_iter
    dut_log = env.dut._log
    dut_log.info("%s: %.1f cycles per stream iteration for %d edges, %.1f %% check-node use in half %s "
                 "(targets at most %d cycles, at least %.0f %%)", label, per_iter, EDGES[bg], 100 * use,
                 HALF_NAMES[block.half], TARGET_ITER[bg], 100 * TARGET_USE)
    assert per_iter <= TARGET_ITER[bg], f"{label}: {per_iter:.1f} cycles per iteration, above {TARGET_ITER[bg]}"
    assert use >= TARGET_USE, f"{label}: check-node use {100 * use:.1f} %, below {100 * TARGET_USE:.0f} %"
    return per_iter


async def measure(dut, bg, seed):
    """One block alone, then blocks back to back in both halves, at Zc 384, 8 iterations, early termination off."""
    name = f"perf_bg{bg}"
    count = BACK_TO_BACK[bg]
    env, rng = await setup(dut, seed, name, 20000 + 3000 * count)
    env.record_writes = True

    # Time one block alone against the generator
    alone = Block(rng, bg, 384, tag=bg * 16, max_iter=8, flips=40)
    await run_blocks(dut, env, [alone], 8000)
    check_result(dut._log, alone, env.results[0])
    compare_stream(dut._log, bg, [write[0] for write in env.writes], f"BG{bg} Zc 384 alone")
    per_iter = iteration_cycles(env, alone, bg, f"BG{bg} Zc 384 alone")
    _, starts, sched = predicted(bg, 8)
    dut._log.info("BG%d Zc 384 alone: %.1f cycles per iteration, generator %.1f, release 1.2 %d", bg, per_iter,
                  (starts[7] - starts[1]) / 6, RELEASE_ITER[bg])
    assert per_iter == RELEASE_ITER[bg], f"BG{bg} alone: {per_iter:.1f} cycles per iteration, release 1.2 took " \
        f"{RELEASE_ITER[bg]}"
    if bg == 1:
        # The first layers are the four degree-19 rows, whose write order the generator chose
        _, written, _, _ = gen_schedule.simulate(sched, 2)
        measured = [cycle for cycle, _ in env.block_writes(alone)]
        core = measured[EDGES[1] + 75] - measured[EDGES[1]] + 1
        natural = gen_schedule.Schedule(sched.rows, sched.layers, {r: sched.rows[r] for r in sched.layers},
                                        {r: sched.rows[r] for r in sched.layers})
        _, plain, _, _ = gen_schedule.simulate(natural, 2)
        dut._log.info("BG1 rows 0 to 3 (four degree-19 rows): %d cycles for 76 writes in iteration 2, generator %d, "
                      "%d with the columns in natural order", core, written[EDGES[1] + 75] - written[EDGES[1]] + 1,
                      plain[EDGES[1] + 75] - plain[EDGES[1]] + 1)

    # Feed blocks back to back so that both halves decode
    env.writes.clear()
    blocks = [Block(rng, bg, 384, tag=bg * 16 + 1 + i, max_iter=8, flips=40) for i in range(count)]
    first = len(env.results)
    await run_blocks(dut, env, blocks, 6000 + 3000 * count)
    for block, result in zip(blocks, env.results[first:]):
        check_result(dut._log, block, result)
    halves = [block.half for block in blocks]
    assert set(halves) == {0, 1}, f"{name}: all blocks went to half {HALF_NAMES[halves[0]]}"
    compare_stream(dut._log, bg, [write[0] for write in env.writes], f"BG{bg} Zc 384 back to back")

    # Take the iteration figures of blocks that decoded beside another one
    for block in blocks[1:-1]:
        iteration_cycles(env, block, bg, f"BG{bg} Zc 384 tag {block.tag}")
    done = sorted(d["cycle"] for d in env.done if d["tag"] in {b.tag for b in blocks})
    per_block = (done[-1] - done[1]) / (count - 2)
    dut._log.info("BG%d Zc 384, 8 iterations, %d blocks back to back in %s: %.1f cycles per code block in steady "
                  "state (done cycles %s), %.2f information bits per cycle", bg, count,
                  "".join(HALF_NAMES[h] for h in halves), per_block, done, (8448 if bg == 1 else 3840) / per_block)
    if bg == 1:
        assert per_block <= TARGET_BLOCK, f"BG1: {per_block:.1f} cycles per code block, above {TARGET_BLOCK}"


@cocotb.test()
async def perf_bg1(dut):
    """BG1 at Zc 384: cycles per stream iteration, check-node use per half and cycles per block."""
    await measure(dut, 1, 21)


@cocotb.test()
async def perf_bg2(dut):
    """BG2 at Zc 384: cycles per stream iteration and check-node use per half."""
    await measure(dut, 2, 22)


@cocotb.test()
async def stress_mixed(dut):
    """Back-to-back blocks that change graph and Zc, early termination off and on, with backpressure."""
    env, rng = await setup(dut, 23, "stress_mixed", 60000, load_gap=0.2, hd_ready=0.6)
    blocks = [
        Block(rng, 1, 384, tag=100, max_iter=3, noise=55.0),
        Block(rng, 2, 52, tag=101, max_iter=4, noise=55.0, fillers=20),
        Block(rng, 1, 384, tag=102, max_iter=6, et=True, noise=55.0),
        Block(rng, 2, 52, tag=103, max_iter=6, et=True, noise=55.0),
        Block(rng, 2, 52, tag=104, max_iter=2, noise=55.0),
        Block(rng, 1, 384, tag=105, max_iter=2, flips=200),
    ]
    await run_blocks(dut, env, blocks, 55000)
    for block, result in zip(blocks, env.results):
        check_result(dut._log, block, result)
