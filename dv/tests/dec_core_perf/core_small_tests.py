"""Decoder core tests on the reduced 64-lane build."""
import numpy as np
import cocotb
from cocotb.triggers import RisingEdge

from core_env import CBR_ABORTED, CBR_TAG, Block, CoreEnv, check_result, compare_stream, field
from tb.clock import reset, start_clock, start_watchdog


async def setup(dut, seed, name, cycles, load_gap=0.3, hd_ready=0.7):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    rng = np.random.default_rng(seed)
    env = CoreEnv(dut, clk, __import__("random").Random(seed), load_gap=load_gap, hd_ready=hd_ready)
    await reset(dut, clk)
    env.start()
    dut._log.info("%s: seed %d", name, seed)
    return env, rng


async def run_blocks(dut, env, blocks, limit):
    async def feed():
        for block in blocks:
            dut._log.info("load: tag %d, BG%d Zc %d, ET %d, %d iterations", block.tag, block.bg, block.zc,
                          block.et, block.max_iter)
            await env.load(block)

    cocotb.start_soon(feed())
    await env.wait_results(len(blocks), limit)


@cocotb.test()
async def small_noiseless(dut):
    """Strong noiseless LLRs on both graphs decode to the transmitted bits."""
    env, rng = await setup(dut, 11, "small_noiseless", 60000)
    blocks = [Block(rng, 1, 64, tag=1), Block(rng, 2, 64, tag=2, et=True),
              Block(rng, 1, 2, tag=3, et=True), Block(rng, 2, 7, tag=4, max_iter=3)]
    await run_blocks(dut, env, blocks, 50000)
    for block, result in zip(blocks, env.results):
        hard, _, converged = check_result(dut._log, block, result)
        assert np.array_equal(hard, block.codeword[:block.kprime])
        assert converged


@cocotb.test()
async def small_noisy(dut):
    """Noisy blocks with fillers match the reference model bit for bit."""
    env, rng = await setup(dut, 12, "small_noisy", 120000)
    blocks = []
    for tag in range(8):
        bg = 1 + tag % 2
        zc = [64, 40, 52, 13, 36, 64, 2, 30][tag]
        blocks.append(Block(rng, bg, zc, tag=16 + tag, et=bool(tag & 2), max_iter=4 + tag % 3,
                            noise=60.0, fillers=(zc if tag in (0, 1, 2, 6) else 0), shift=[0, 3, 7, 2][tag % 4],
                            offset=tag % 3))
    await run_blocks(dut, env, blocks, 110000)
    for block, result in zip(blocks, env.results):
        check_result(dut._log, block, result)


def ring_tag(ring, index):
    return (ring << 13) | index


async def wait_until(clk, condition, limit):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(clk)
    raise AssertionError("condition not reached")


def writing(env, block, iteration):
    """Condition that holds once the newest write is the block's own write in the given iteration."""
    def reached():
        if block.half is None or block.load_end is None or not env.writes:
            return False
        cycle, enables, _, iterations, _ = env.writes[-1]
        return cycle > block.load_end and (enables >> block.half) & 1 and iterations[block.half] == iteration
    return reached


@cocotb.test()
async def small_pool(dut):
    """Unconverged blocks ask the pool once per extra iteration, and a zero grant stops them."""
    env, rng = await setup(dut, 13, "small_pool", 80000)
    blocks = [
        Block(rng, 2, 52, tag=40, max_iter=2, cap=5, pool=True, et=True, noise=105.0),
        Block(rng, 2, 52, tag=41, max_iter=2, cap=3, pool=True, et=False, noise=105.0),
        Block(rng, 1, 20, tag=42, max_iter=5, cap=9, pool=True, et=True),
    ]
    env.grant_plan = {40: [1, 0], 41: [1, 1]}
    await run_blocks(dut, env, blocks, 70000)
    for block, result in zip(blocks, env.results):
        asked = [iters for tag, iters in env.pool_requests if tag == block.tag]
        dut._log.info("pool: tag %d asked %d times, after iterations %s", block.tag, len(asked), asked)
        check_result(dut._log, block, result, extra=env.granted.get(block.tag, 0))
    assert [t for t, _ in env.pool_requests if t == 40], "the noisy block never asked the pool"
    assert not [t for t, _ in env.pool_requests if t == 42], "a converged block asked the pool"
    assert all(iters < 3 for t, iters in env.pool_requests if t == 41), "a request past the cap"


@cocotb.test()
async def small_abort(dut):
    """Abort drops the decoding block at a layer boundary and a block still in the input buffer."""
    env, rng = await setup(dut, 14, "small_abort", 80000)
    env.record_writes = True
    first = Block(rng, 1, 64, tag=ring_tag(1, 1), max_iter=8)
    second = Block(rng, 2, 48, tag=ring_tag(2, 2), max_iter=4, noise=50.0)
    third = Block(rng, 1, 64, tag=ring_tag(4, 3), max_iter=8, noise=40.0)
    fourth = Block(rng, 2, 64, tag=ring_tag(3, 4), max_iter=3)

    async def feed():
        for block in (first, second, third, fourth):
            await env.load(block)

    cocotb.start_soon(feed())
    clk = env.clk

    # Abort ring 1 while its block is in iteration 2
    await wait_until(clk, writing(env, first, 2), 20000)
    dut.abort_valid.value = 1
    dut.abort_ring.value = 1
    await RisingEdge(clk)
    dut.abort_valid.value = 0
    dut._log.info("abort: ring 1 during iteration 2 at cycle %d", env.cycle)

    # Abort ring 3 while its block waits behind the other graph's stream
    await wait_until(clk, lambda: fourth.load_end is not None and writing(env, third, 2)(), 40000)
    dut.abort_valid.value = 1
    dut.abort_ring.value = 3
    await RisingEdge(clk)
    dut.abort_valid.value = 0
    dut._log.info("abort: ring 3 with its block in the input buffer at cycle %d", env.cycle)

    await env.wait_results(4, 40000)
    order = [field(word, CBR_TAG) for word, _, _ in env.results]
    assert order == [first.tag, second.tag, third.tag, fourth.tag], f"results in order {order}"
    for block, (word, words, _) in zip((first, fourth), (env.results[0], env.results[3])):
        assert (word >> CBR_ABORTED) & 1, f"tag {block.tag} not aborted"
        assert len(words) == 1, f"aborted tag {block.tag} returned {len(words)} beats"
    check_result(dut._log, second, env.results[1])
    check_result(dut._log, third, env.results[2])
    assert len(env.done) == 4


@cocotb.test()
async def small_reset(dut):
    """A reset in mid-decode leaves the core idle, and the next block decodes normally."""
    env, rng = await setup(dut, 15, "small_reset", 60000)
    env.record_writes = True
    clk = env.clk
    block = Block(rng, 1, 64, tag=50, max_iter=8)
    task = cocotb.start_soon(env.load(block))
    await wait_until(clk, writing(env, block, 3), 20000)
    task.cancel()
    dut._log.info("reset: asserted in iteration 3 at cycle %d", env.cycle)
    await reset(dut, clk, cycles=5)
    dut.s_load_valid.value = 0
    env.results.clear()
    env.done.clear()
    after = [Block(rng, 2, 64, tag=51, max_iter=4, noise=50.0), Block(rng, 1, 40, tag=52, max_iter=3, et=True)]
    await run_blocks(dut, env, after, 40000)
    for block, result in zip(after, env.results):
        check_result(dut._log, block, result)
    assert [d["tag"] for d in env.done] == [51, 52]


async def cycles(dut, bg, seed):
    """Every write of the stream of three back-to-back blocks falls on the generator's cycle."""
    env, rng = await setup(dut, seed, f"small_cycles_bg{bg}", 40000, load_gap=0.0, hd_ready=1.0)
    env.record_writes = True
    blocks = [Block(rng, bg, 64, tag=bg * 16 + i, max_iter=8, flips=10) for i in range(3)]
    await run_blocks(dut, env, blocks, 30000)
    for block, result in zip(blocks, env.results):
        check_result(dut._log, block, result)
    iterations = compare_stream(dut._log, bg, [write[0] for write in env.writes], f"BG{bg} Zc 64")

    # Every block writes each edge once in each of its 8 iterations before its done pulse
    edges = len(env.writes) // iterations
    for block in blocks:
        writes = env.block_writes(block)
        counts = [sum(1 for _, it in writes if it == iteration) for iteration in range(1, 9)]
        done = next(d["cycle"] for d in env.done if d["tag"] == block.tag)
        dut._log.info("cycles: tag %d in half %s, own iterations %d to %d, done %d cycles after its last write",
                      block.tag, "AB"[block.half], writes[0][1], writes[-1][1], done - writes[-1][0])
        assert counts == [edges] * 8 and len(writes) == 8 * edges, f"tag {block.tag}: writes per iteration {counts}"
    dut._log.info("cycles: BG%d Zc 64, %d stream iterations on the predicted cycles", bg, iterations)


@cocotb.test()
async def small_cycles_bg1(dut):
    """Read and commit cycles of BG1 against the schedule generator."""
    await cycles(dut, 1, 5)


@cocotb.test()
async def small_cycles_bg2(dut):
    """Read and commit cycles of BG2 against the schedule generator."""
    await cycles(dut, 2, 6)
