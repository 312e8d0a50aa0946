"""Two-half decoder core scenarios"""
from dec_core_bench import HALF_NAMES, POLICIES, ring_tag

# Cycles after the first write of an iteration at which a gated last beat goes, inside even a BG2 iteration
GATE_DELAY = 100

# Cycles within which a block whose ring was aborted during its load must finish after the load
ABORT_AT_LOAD_BOUND = 100


def pick(bench, bg, zc, accept, noise, tries=60, **options):
    """Draw blocks from the bench's generator, at each noise level in turn, until the model's result of one
    passes the test."""
    levels = noise if isinstance(noise, tuple) else (noise,)
    for draw in range(tries):
        block = bench.block(bg, zc, noise=levels[draw % len(levels)], **options)
        if accept(block.expected):
            return block
    raise AssertionError(f"{bench.name}: no BG{bg} Zc {zc} block with {options} passed in {tries} draws")


def clean(bench, bg, zc, **options):
    return pick(bench, bg, zc, lambda want: want["converged"] and want["iterations"] <= 2, 0.3, et_en=True,
                **options)


def slow(bench, bg, zc, low, high, **options):
    options.setdefault("max_iter", 12)
    return pick(bench, bg, zc, lambda want: low <= want["iterations"] <= high, (1.0, 1.1, 1.2, 1.3, 1.4),
                et_en=True, **options)


def placed(block, half, release=None):
    block.want_half = half
    block.release = release
    return block


def started_between(block, low, high):
    """Whether some own iteration of the block started in the open interval of cycles."""
    return any(low < start < high for start in block.iteration_start.values())


async def join_chain(bench, bg, zc, first_join, noise=0.8):
    """Four blocks of one stream in alternate halves, each joining beside a block in a later own iteration.

    Block 1 joins at stream iteration first_join beside block 0 in that iteration, block 2 beside block 1 in
    its 3rd iteration and block 3 beside block 2 in its 5th. The last beat of each load waits until the
    partner has run part of the iteration before the join, and each half is free by then, so the load alone
    decides the join.
    """
    bench.load_probability = 1.0
    lengths = (first_join, 3, 5, 3)
    blocks = [placed(bench.block(bg, zc, et_en=False, max_iter=length, noise=noise), index % 2)
              for index, length in enumerate(lengths)]
    plan = ((1, 0, first_join), (2, 1, 3), (3, 2, 5))
    for index, partner, join in plan:
        blocks[index].release = bench.in_iteration(blocks[partner], join - 1, GATE_DELAY)
    for block in blocks:
        bench.queue(block)
    await bench.run_until_idle()

    # Check each join against the partner's progress when the load ended
    stream = {0: 1}
    for index, partner, join in plan:
        block, other = blocks[index], blocks[partner]
        stream[index] = stream[partner] + join - 1
        previous, following = other.iteration_start.get(join - 1), other.iteration_start.get(join)
        bench.log.info("%s: block %d (half %s) loaded at cycle %d, partner in its iteration %d from cycle %s to %s; "
                       "joined at stream iteration %d beside iteration %s of block %d", bench.name, index,
                       HALF_NAMES[block.half], block.load_end, join - 1, previous, following, stream[index],
                       block.partner_iteration, partner)
        if previous is None or following is None or not previous <= block.load_end < following:
            bench.fail(f"block {index} of the chain did not finish its load in iteration {join - 1} of block "
                       f"{partner}")
        if block.partner is not other or block.partner_iteration != join:
            seen = None if block.partner is None else blocks.index(block.partner)
            bench.fail(f"block {index} of the chain joined beside block {seen} in its iteration "
                       f"{block.partner_iteration}, expected block {partner} in iteration {join}")
    bench.check()
    bench.log.info("%s: BG%d Zc %d joins at stream iterations %s, beside partner iterations %s", bench.name, bg, zc,
                   [stream[i] for i in (1, 2, 3)], [blocks[i].partner_iteration for i in (1, 2, 3)])


async def stream_change(bench, old, new, et_en):
    """A block of another graph or Zc waits until both halves finish, and a later block of the old stream
    loaded into a free half waits behind it.

    With early termination off the old stream's blocks run 2 and 6 iterations. With it on, the block in
    half A needs 6 to 11 iterations and the block in half B at most 2, so half B is free well before the
    stream ends.
    """
    bench.load_probability = 1.0
    if et_en:
        first = placed(slow(bench, *old, 6, 11), 0)
        second = placed(clean(bench, *old, max_iter=8), 1, bench.in_iteration(first, 1, GATE_DELAY))
        runner, spare = first, 1
    else:
        first = placed(bench.block(*old, et_en=False, max_iter=2, noise=0.8), 0)
        second = placed(bench.block(*old, et_en=False, max_iter=6, noise=0.8), 1,
                        bench.in_iteration(first, 1, GATE_DELAY))
        runner, spare = second, 0
    change = placed(bench.block(*new, et_en=et_en, max_iter=4, noise=0.7), 1 - spare)
    late = placed(bench.block(*old, et_en=et_en, max_iter=3, noise=0.7), spare,
                  bench.in_iteration(runner, 4 if et_en else 3, GATE_DELAY))
    for block in (first, second, change, late):
        bench.queue(block)
    await bench.run_until_idle()

    old_end = max(first.last_write, second.last_write)
    bench.log.info("%s: old stream BG%d Zc %d writes until cycle %d, BG%d Zc %d block loaded at %d writes from "
                   "%d to %d, old-stream block loaded into the free half %s at %d starts at %d", bench.name, *old,
                   old_end, *new, change.load_end, change.first_write, change.last_write, HALF_NAMES[spare],
                   late.load_end, late.first_write)
    if not late.load_end < old_end:
        bench.fail("the old-stream block loaded only after the old stream ended, so it could not join early")
    if not change.first_write > old_end:
        bench.fail("the block of the new stream wrote before both halves of the old stream finished")
    if not late.first_write > change.last_write:
        bench.fail("the later old-stream block started before the new stream's block finished")
    bench.check()


async def early_convergence(bench, bg, zc, noisy_half):
    """One half converges early and takes two more blocks while the other half runs on."""
    bench.load_probability = 1.0
    noisy = placed(slow(bench, bg, zc, 7, 12), noisy_half)
    fast = [placed(clean(bench, bg, zc, max_iter=8), 1 - noisy_half) for _ in range(3)]
    fast[0].release = bench.in_iteration(noisy, 1, GATE_DELAY)
    for block in [noisy, *fast]:
        bench.queue(block)
    await bench.run_until_idle()
    bench.log.info("%s: noisy block in half %s took %d iterations, done at %d; clean blocks in half %s done at %s",
                   bench.name, HALF_NAMES[noisy_half], noisy.expected["iterations"], noisy.done_cycle,
                   HALF_NAMES[1 - noisy_half], [b.done_cycle for b in fast])
    reused = [b for b in fast[1:] if b.first_write < noisy.last_write]
    if not reused:
        bench.fail("no clean block started in the freed half while the noisy block still ran")
    bench.check()


async def pool_one_waits(bench, bg, zc, delay=(400, 700)):
    """A half waits hundreds of cycles for each grant while the other half runs."""
    bench.load_probability = 1.0
    bench.pool_delay = delay
    runner = placed(bench.block(bg, zc, et_en=False, max_iter=10, noise=0.8), 0)
    asker = placed(pick(bench, bg, zc, lambda want: want["iterations"] > 2, 1.3, max_iter=2, iter_cap=6,
                        pool_en=True, credits=3, et_en=True), 1, bench.in_iteration(runner, 1, GATE_DELAY))
    for block in (runner, asker):
        bench.queue(block)
    await bench.run_until_idle()
    waits = list(zip((cycle for cycle, _ in asker.requests), asker.answers))
    bench.log.info("%s: half B asked the pool at %s and got answers at %s; %d iterations as the model",
                   bench.name, [c for c, _ in asker.requests], asker.answers, asker.expected["iterations"])
    if not any(started_between(runner, low, high) for low, high in waits):
        bench.fail("half A started no iteration while half B waited for a grant")
    bench.check()


async def pool_both_wait(bench, bg, zc, delay=(400, 700)):
    """Both halves wait for grants at once, so the stream pauses and restarts, then zero grants and a slow
    request handshake."""
    bench.load_probability = 1.0
    bench.pool_delay = delay
    first = placed(pick(bench, bg, zc, lambda want: want["iterations"] > 2, 1.3, max_iter=2, iter_cap=7,
                        pool_en=True, credits=2, et_en=True), 0)
    second = placed(pick(bench, bg, zc, lambda want: want["iterations"] > 2, 1.3, max_iter=2, iter_cap=5,
                         pool_en=True, credits=9, et_en=False), 1, bench.in_iteration(first, 1, GATE_DELAY))
    for block in (first, second):
        bench.queue(block)
    await bench.run_until_idle()
    spans = [list(zip((cycle for cycle, _ in b.requests), b.answers)) for b in (first, second)]
    overlap = [(a, b) for a in spans[0] for b in spans[1] if max(a[0], b[0]) < min(a[1], b[1])]
    bench.log.info("%s: waits of half A %s, of half B %s, both waiting in %s", bench.name, spans[0], spans[1],
                   overlap)
    if not overlap:
        bench.fail("the two halves never waited for a grant at the same time")

    # Answer with zero credits and one credit, with a request handshake that waits
    bench.pool_delay = (0, 40)
    bench.pool_ready_probability = 0.3
    none = placed(pick(bench, bg, zc, lambda want: not want["converged"], 1.4, max_iter=3, iter_cap=6,
                       pool_en=True, credits=0, et_en=True), 0)
    one = placed(pick(bench, bg, zc, lambda want: want["iterations"] > 3, 1.3, max_iter=3, iter_cap=6,
                      pool_en=True, credits=1, et_en=True), 1, bench.in_iteration(none, 1, GATE_DELAY))
    for block in (none, one):
        bench.queue(block)
    await bench.run_until_idle()
    bench.pool_ready_probability = 1.0
    bench.log.info("%s: %d pool requests answered", bench.name, bench.pool_request_count)


async def slots_full(bench, bg, zc):
    """Half A fills both hard-decision slots behind half B's long block under output stalls, and waits
    while half B goes on."""
    bench.load_probability = 1.0
    bench.hd_stall = ((1500, 2500), (100, 300))
    bench.hd_ready_probability = 0.5
    long = placed(bench.block(bg, zc, et_en=False, max_iter=14, noise=0.8), 1)
    short = [placed(bench.block(bg, zc, et_en=False, max_iter=1, noise=0.6), 0) for _ in range(3)]
    short[0].release = bench.in_iteration(long, 1, GATE_DELAY)
    for block in [long, *short]:
        bench.queue(block)
    await bench.run_until_idle(limit=300000)
    waiting = short[2]
    bench.log.info("%s: third block of half A loaded at %d, started at %d; half B's block in iterations from %s",
                   bench.name, waiting.load_end, waiting.first_write, sorted(long.iteration_start.values()))
    if not bench.seen_hd_full[0]:
        bench.fail("hd_free of half A never fell")
    if not started_between(long, waiting.load_end, waiting.first_write):
        bench.fail("half B started no iteration while half A waited for a hard-decision slot")
    bench.hd_stall = None
    bench.check()


async def abort_one_half(bench, bg, zc, ring, iteration, half=0):
    """Abort the block of one half during its load (iteration 0) or in an own iteration while the other half's
    block of ring 2 runs on, then decode another block in the first half beside it.

    Each case has its own ring 2 block, because results leave in load order and those of the aborted half wait
    in its two slots until the ring 2 block has left.
    """
    bench.load_probability = 1.0
    index = 8 * ring + 2 * iteration + half
    runner = placed(bench.block(bg, zc, tag=ring_tag(2, index), et_en=False, max_iter=10, noise=0.8), 1 - half)
    victim = placed(bench.block(bg, zc, tag=ring_tag(ring, index), et_en=False, max_iter=8), half)
    bench.queue(runner)
    await bench.run_until(runner.started, what="the start of the ring 2 block")
    if iteration == 0:
        gate = {"open": False}
        victim.release = lambda: gate["open"]
        bench.queue(victim)
        await bench.run_until(lambda: bench.loading is victim and bench.beat == len(victim.beats) - 1,
                              what=f"the last beat of the ring {ring} block")
        await bench.abort(ring)
        gate["open"] = True
        await bench.run_until(lambda: victim.done_cycle is not None, limit=5000, what="the end of the aborted load")
        lag = victim.done_cycle - victim.load_end
        bench.log.info("%s: block aborted during its load finished %d cycles after its last beat", bench.name, lag)
        if lag > ABORT_AT_LOAD_BOUND:
            bench.fail(f"block aborted during its load finished {lag} cycles after its last beat")
    else:
        bench.queue(victim)
        await bench.run_until(bench.in_iteration(victim, iteration, 40 if iteration == 1 else GATE_DELAY),
                              what=f"iteration {iteration} of the ring {ring} block")
        await bench.abort(ring)

    # Load the aborted half again beside the ring 2 block
    follower = placed(bench.block(bg, zc, tag=ring_tag(3, index), et_en=False, max_iter=3, noise=0.7), half)
    bench.queue(follower)
    await bench.run_until_idle()
    bench.log.info("%s: ring %d block aborted in %s of half %s, which took the next block at cycle %d, ring 2 "
                   "block wrote until %d", bench.name, ring, "its load" if iteration == 0 else f"iteration {iteration}",
                   HALF_NAMES[half], follower.first_write, runner.last_write)
    if not follower.first_write < runner.last_write:
        bench.fail(f"half {HALF_NAMES[half]} took no block beside the ring 2 block after the abort")
    bench.check()


async def abort_both_halves(bench, bg, zc, other):
    """Abort both halves in different iterations, then decode a block of another ring and stream."""
    bench.load_probability = 1.0
    both = [placed(bench.block(bg, zc, tag=ring_tag(6, half), et_en=False, max_iter=8), half) for half in (0, 1)]
    both[1].release = bench.in_iteration(both[0], 1, GATE_DELAY)
    for block in both:
        bench.queue(block)
    await bench.run_until(bench.in_iteration(both[1], 2, GATE_DELAY), what="iteration 2 of the second ring 6 block")
    await bench.abort(6)
    after = bench.block(*other, tag=ring_tag(1, 2), et_en=True, max_iter=4, noise=0.7)
    bench.queue(after)
    await bench.run_until_idle()
    bench.log.info("%s: both halves aborted in iterations %d and %d, the ring 1 block after them bit-exact",
                   bench.name, both[0].iteration, both[1].iteration)


async def reset_mid_stream(bench, bg, zc, after):
    """Reset while both halves decode, then load in the first cycle after reset and decode bit-exact."""
    bench.load_probability = 1.0
    first = placed(bench.block(bg, zc, et_en=False, max_iter=8, noise=0.8), 0)
    second = placed(bench.block(bg, zc, et_en=False, max_iter=8, noise=0.8), 1,
                    bench.in_iteration(first, 1, GATE_DELAY))
    bench.queue(first)
    bench.queue(second)
    await bench.run_until(bench.in_iteration(second, 3, 50), what="iteration 3 of the block in half B")
    bench.log.info("%s: reset with half A in iteration %d and half B in iteration %d", bench.name, first.iteration,
                   second.iteration)
    await bench.reset_now()

    block = bench.block(*after, max_iter=4, noise=0.7)
    bench.queue(block)
    await bench.step()
    assert bench.beat == 1 or (bench.loading is None and block.load_end is not None), \
        f"{bench.name}: first load beat after reset was not accepted"
    assert (bench.free_seen[0] >> block.half) & 1, \
        f"{bench.name}: load_free of half {HALF_NAMES[block.half]} low in the first cycle after reset"
    bench.queue(bench.block(*after, max_iter=4, noise=0.7))
    await bench.run_until_idle()
    bench.log.info("%s: two blocks after reset bit-exact", bench.name)


async def random_mix(bench, sizes, phases):
    """Random graphs, sizes, early termination, pool, backpressure and half policy on a fixed seed."""
    rng = bench.rng
    for phase in range(phases):
        bench.policy = rng.choice(POLICIES)
        bench.load_probability = rng.uniform(0.3, 1.0)
        bench.hd_ready_probability = rng.uniform(0.2, 1.0)
        bench.hd_stall = ((200, 1500), (50, 400)) if rng.random() < 0.3 else None
        bench.pool_delay = rng.choice(((0, 3), (0, 60), (100, 400)))
        bench.pool_ready_probability = rng.choice((1.0, 0.5))
        # Keep most phases on one graph and size, so that blocks join each other
        keys = [(rng.choice((1, 2)), rng.choice(sizes)) for _ in range(1 if rng.random() < 0.7 else 2)]
        count = rng.randint(2, 6)
        for _ in range(count):
            bg, zc = rng.choice(keys)
            pool_en = rng.random() < 0.4
            max_iter = rng.randrange(1, 9)
            bench.queue(bench.block(bg, zc, shift=rng.randrange(0, 5), offset=rng.randrange(0, 4),
                                    max_iter=max_iter, et_en=rng.random() < 0.6,
                                    noise=rng.uniform(0.9, 1.5) if pool_en else rng.uniform(0.3, 1.3),
                                    fillers=rng.choice((0, rng.randrange(0, 2 * zc))), pool_en=pool_en,
                                    iter_cap=min(31, max_iter + rng.randrange(1, 5)) if pool_en else 0,
                                    credits=rng.randrange(0, 4)))
        bench.log.info("%s: phase %d, %d blocks of %s, policy %s, load %.2f, output %.2f%s, pool delay %s",
                       bench.name, phase, count, " and ".join(f"BG{bg} Zc {zc}" for bg, zc in keys), bench.policy,
                       bench.load_probability, bench.hd_ready_probability,
                       " with stalls" if bench.hd_stall else "", bench.pool_delay)
        if rng.random() < 0.5:
            await bench.run_until_idle(limit=400000)
    await bench.run_until_idle(limit=400000)
    bench.hd_stall = None
    bench.log.info("%s: %d blocks bit-exact, %d joins beside a running block, %d pool requests", bench.name,
                   bench.hd_count, len(bench.joins), bench.pool_request_count)
