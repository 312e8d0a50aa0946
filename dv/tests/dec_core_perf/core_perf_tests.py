"""Decoder core throughput and stress tests at 384 lanes."""
import random

import numpy as np
import cocotb

from core_env import Block, CoreEnv, check_result, gen_schedule, predicted
from tb.clock import reset, start_clock, start_watchdog

TARGET_ITER = {1: 371, 2: 231}
TARGET_BLOCK = 3800


async def setup(dut, seed, name, cycles, load_gap=0.0, hd_ready=1.0):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    env = CoreEnv(dut, clk, random.Random(seed), load_gap=load_gap, hd_ready=hd_ready)
    await reset(dut, clk)
    env.start()
    return env, np.random.default_rng(seed)


async def run_blocks(dut, env, blocks, limit):
    async def feed():
        for block in blocks:
            dut._log.info("load: tag %d, BG%d Zc %d, ET %d, %d iterations", block.tag, block.bg, block.zc,
                          block.et, block.max_iter)
            await env.load(block)

    cocotb.start_soon(feed())
    await env.wait_results(len(blocks), limit)


async def measure(dut, bg, seed):
    """Three back-to-back blocks at Zc 384, 8 iterations, early termination off."""
    env, rng = await setup(dut, seed, f"perf_bg{bg}", 40000)
    env.record_fires = True
    blocks = [Block(rng, bg, 384, tag=bg * 16 + i, max_iter=8, flips=40) for i in range(3)]
    await run_blocks(dut, env, blocks, 30000)
    for block, result in zip(blocks, env.results):
        check_result(dut._log, block, result)

    # Compare every read issue with the schedule generator
    reads, starts, commits, sched = predicted(bg, 8, 3)
    base = env.fires[0][0]
    measured = [cycle - base for cycle, _, _ in env.fires]
    assert len(measured) == len(reads), f"{len(measured)} reads issued, {len(reads)} predicted"
    mismatch = [i for i, (m, p) in enumerate(zip(measured, reads)) if m != p]
    assert not mismatch, f"read {mismatch[0]} issued at {measured[mismatch[0]]}, predicted {reads[mismatch[0]]}"

    # Cycles per iteration from iteration 2 to 8 of the first block
    firsts = [cycle - base for cycle, index, _ in env.fires if index == 0]
    per_iter = (firsts[7] - firsts[1]) / 6
    edges = sum(len(r) for r in sched.rows)
    dut._log.info("BG%d Zc 384: %.1f cycles per iteration for %d edges (%.1f %% busy, target %d), "
                  "generator %.1f", bg, per_iter, edges, 100 * edges / per_iter, TARGET_ITER[bg],
                  (starts[7] - starts[1]) / 6)
    assert per_iter <= TARGET_ITER[bg]

    # Cycles per block between commits
    done = [d["cycle"] - base for d in env.done]
    per_block = (done[2] - done[0]) / 2
    dut._log.info("BG%d Zc 384, 8 iterations back to back: %.1f cycles per code block, generator %.1f",
                  bg, per_block, (commits[2] - commits[0]) / 2)
    assert done == commits, f"commit cycles {done}, predicted {commits}"
    if bg == 1:
        edges_per_iter = len(reads) // 24
        core = measured[edges_per_iter + 75] - measured[edges_per_iter] + 1
        natural = gen_schedule.Schedule(sched.rows, sched.layers, {r: sched.rows[r] for r in sched.layers},
                                        {r: sched.rows[r] for r in sched.layers})
        plain, _, _, _ = gen_schedule.simulate(natural, 3)
        plain_core = plain[edges_per_iter + 75] - plain[edges_per_iter] + 1
        dut._log.info("BG1 rows 0 to 3 (four degree-19 rows): %d cycles for 76 edges in iteration 2, "
                      "%d with the columns in natural order", core, plain_core)
        dut._log.info("BG1 Zc 384: %.0f information bits per %.1f cycles, target at most %d",
                      8448, per_block, TARGET_BLOCK)
        assert per_block <= TARGET_BLOCK


@cocotb.test()
async def perf_bg1(dut):
    """BG1 at Zc 384: cycles per iteration and per code block match the generator and the targets."""
    await measure(dut, 1, 21)


@cocotb.test()
async def perf_bg2(dut):
    """BG2 at Zc 384: cycles per iteration match the generator and the target."""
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
