"""Decoder core tests at 64 lanes"""
import cocotb
import numpy as np

import dec_core_cases as cases
from dec_core_bench import CoreBench, decoder, graph, ring_tag

SMALL_SIZES = (2, 3, 5, 7, 9, 11, 13, 15, 16, 36, 52, 64)


@cocotb.test()
async def sweep(dut):
    """Both graphs over every lifting set with random noise, offsets, shifts and iteration limits."""
    bench = CoreBench(dut, 101, "sweep", watchdog=400000, policy="alternate")
    await bench.start()
    for index, zc in enumerate(SMALL_SIZES):
        for bg in (1, 2):
            rng = bench.rng
            fillers = rng.choice((0, 0, rng.randrange(1, 2 * zc)))
            bench.queue(bench.block(bg, zc, shift=rng.randrange(0, 5), offset=rng.choice((0, 1, 1, 2, 3, 15)),
                                    max_iter=rng.randrange(1, 9), et_en=rng.random() < 0.6,
                                    noise=rng.uniform(0.3, 1.3), fillers=fillers))
    await bench.run_until_idle()
    bench.log.info("sweep: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def fillers_at_shifts(dut):
    """Filler positions load as +31 at shift 0, 3 and 7."""
    bench = CoreBench(dut, 202, "fillers_at_shifts", policy="A")
    await bench.start()
    for shift in (0, 3, 7):
        bench.queue(bench.block(2, 16, shift=shift, fillers=64, noise=0.6, max_iter=6))
        bench.queue(bench.block(1, 8, shift=shift, fillers=40, noise=0.6, max_iter=6, et_en=False))
    await bench.run_until_idle()
    bench.log.info("fillers: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def rounding_at_shifts(dut):
    """LLRs on rounding ties and on the 8-bit edges at every shift, with fillers, against the model."""
    bench = CoreBench(dut, 212, "rounding_at_shifts", policy="B")
    await bench.start()
    for shift in range(8):
        ties = []
        for bg, zc, fillers in ((1, 16, 24), (2, 13, 0)):
            block = bench.block(bg, zc, shift=shift, fillers=fillers, noise=0.8, max_iter=4, ties=0.4)
            ties.append(np.count_nonzero(block.llr % (1 << shift) == (1 << shift) >> 1) if shift else 0)
            bench.queue(block)
        bench.log.info("rounding: shift %d, %s LLRs on a tie", shift, " and ".join(map(str, ties)))
    await bench.run_until_idle()
    bench.log.info("rounding: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def back_to_back(dut):
    """Blocks that change graph and Zc follow each other with early termination off and on."""
    bench = CoreBench(dut, 303, "back_to_back")
    await bench.start()
    bench.load_probability = 1.0
    plan = [(1, 64, False), (2, 52, False), (2, 2, False), (1, 36, True), (2, 64, True), (1, 2, False),
            (2, 13, True), (1, 64, False), (1, 64, False), (2, 64, False)]
    for bg, zc, et_en in plan:
        bench.queue(bench.block(bg, zc, et_en=et_en, max_iter=bench.rng.randrange(2, 6), noise=0.7))
    await bench.run_until_idle()

    # Hold the output back so both result slots fill and the core stalls
    bench.hd_ready_probability = 0.02
    for bg, zc, et_en in plan[:5]:
        bench.queue(bench.block(bg, zc, et_en=et_en, max_iter=2, noise=0.4))
    await bench.run_until_idle(limit=300000)
    bench.log.info("back to back: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def iteration_pool(dut):
    """Unconverged blocks run one more iteration per grant up to the cap."""
    bench = CoreBench(dut, 404, "iteration_pool")
    await bench.start()
    for credits in (0, 1, 3, 10):
        for et_en in (True, False):
            bench.queue(bench.block(2, 24, max_iter=2, iter_cap=6, pool_en=True, credits=credits, noise=1.1,
                                    et_en=et_en))
    bench.queue(bench.block(1, 16, max_iter=2, iter_cap=2, pool_en=True, credits=5, noise=1.2))
    await bench.run_until_idle()
    bench.log.info("pool: %d blocks bit-exact, %d requests answered", bench.hd_count, bench.pool_request_count)
    assert bench.pool_request_count > 0, "no block asked the pool"


@cocotb.test()
async def abort_ring(dut):
    """An abort ends the blocks of its ring and leaves the others alone."""
    bench = CoreBench(dut, 505, "abort_ring")
    await bench.start()
    bench.queue(bench.block(1, 64, tag=ring_tag(5, 1), et_en=False, max_iter=8))
    bench.queue(bench.block(2, 52, tag=ring_tag(2, 2), et_en=False, max_iter=3))
    while not bench.order:
        await bench.step()
    for _ in range(300):
        await bench.step()
    await bench.abort(5)
    await bench.run_until_idle()
    bench.log.info("abort: ring 5 block aborted, ring 2 block bit-exact")


@cocotb.test()
async def reset_mid_decode(dut):
    """Reset while a block decodes, then load a new block in the first cycle after reset."""
    bench = CoreBench(dut, 606, "reset_mid_decode")
    await bench.start()
    bench.queue(bench.block(1, 64, et_en=False, max_iter=8))
    bench.queue(bench.block(2, 32, et_en=False, max_iter=8))
    while not bench.order:
        await bench.step()
    for _ in range(500):
        await bench.step()
    await bench.reset_now()
    bench.load_probability = 1.0
    bench.queue(bench.block(2, 40, max_iter=4))
    await bench.step()
    assert bench.beat == 1, "first load beat after reset was not accepted"
    await bench.run_until_idle()
    bench.log.info("reset: block after reset bit-exact")


@cocotb.test()
async def random_soak(dut):
    """Random blocks with random load gaps and output stalls."""
    bench = CoreBench(dut, 808, "random_soak", watchdog=400000, policy="random")
    await bench.start()
    for _ in range(30):
        rng = bench.rng
        bg = rng.choice((1, 2))
        zc = rng.choice(SMALL_SIZES)
        bench.load_probability = rng.uniform(0.3, 1.0)
        bench.hd_ready_probability = rng.uniform(0.1, 1.0)
        ncb = rng.choice((None, (66 if bg == 1 else 50) * zc - rng.randrange(0, 20 * zc)))
        bench.queue(bench.block(bg, zc, shift=rng.randrange(0, 8), offset=rng.randrange(0, 16) // 4,
                                max_iter=rng.randrange(1, 12), et_en=rng.random() < 0.5,
                                noise=rng.uniform(0.2, 1.5), fillers=rng.choice((0, rng.randrange(0, 3 * zc))),
                                ncb=ncb))
        if rng.random() < 0.5:
            await bench.run_until_idle()
    await bench.run_until_idle()
    bench.log.info("soak: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def offset_tables(dut):
    """Random nonzero offset tables on both graphs, changed between bursts of blocks of mixed graphs."""
    bench = CoreBench(dut, 909, "offset_tables", watchdog=400000)
    await bench.start()
    try:
        for burst in range(3):
            bench.set_tables(*bench.random_tables())
            rng = bench.rng
            for bg, zc in ((1, rng.choice(SMALL_SIZES)), (2, rng.choice(SMALL_SIZES)), (2, 64), (1, 52)):
                bench.queue(bench.block(bg, zc, shift=rng.randrange(0, 4), offset=rng.randrange(0, 8),
                                        max_iter=rng.randrange(2, 9), et_en=rng.random() < 0.6,
                                        noise=rng.uniform(0.5, 1.2), fillers=rng.choice((0, rng.randrange(1, zc + 1)))))
            await bench.run_until_idle()
            bench.log.info("offset tables: burst %d bit-exact, %d blocks so far", burst, bench.hd_count)

        # Alternate the graphs back to back, with tables that differ per graph
        bench.set_tables(*bench.random_tables())
        bench.load_probability = 1.0
        bench.hd_ready_probability = 1.0
        plan = [(1, 64, False), (2, 64, False), (1, 36, True), (2, 52, True), (2, 16, False), (1, 64, True),
                (2, 64, True), (1, 2, False)]
        for bg, zc, et_en in plan:
            bench.queue(bench.block(bg, zc, et_en=et_en, offset=bench.rng.randrange(0, 6), max_iter=4, noise=0.9))
        await bench.run_until_idle()
        bench.log.info("offset tables: %d blocks bit-exact", bench.hd_count)
    finally:
        bench.set_tables()


@cocotb.test()
async def offset_saturation(dut):
    """Layer offsets that saturate at 0 and at 15, and one that takes every message magnitude to zero."""
    bench = CoreBench(dut, 910, "offset_saturation", policy="alternate")
    await bench.start()
    rows = graph.ROWS
    try:
        # Saturate at 0 with job offset 0 and negative entries
        negative = {bg: [bench.rng.randint(-8, -1) for _ in range(rows[bg])] for bg in (1, 2)}
        bench.set_tables(negative[1], negative[2])
        for bg, zc in ((1, 64), (2, 36)):
            block = bench.block(bg, zc, offset=0, max_iter=5, noise=1.0, et_en=False)
            plain = decoder.decode(block.llr, block.filler, bg, zc, block.kprime, 5, block.shift, 0, False)
            assert np.array_equal(plain["hard"], block.expected["hard"]), "model: offset 0 table differs"
            bench.queue(block)
        await bench.run_until_idle()

        # Saturate at 15 with job offset 15 and positive entries, and mixed entries around offset 4
        positive = {bg: [bench.rng.randint(1, 7) for _ in range(rows[bg])] for bg in (1, 2)}
        bench.set_tables(positive[1], positive[2])
        for bg, zc in ((2, 64), (1, 40)):
            bench.queue(bench.block(bg, zc, offset=15, max_iter=4, noise=0.8, shift=0))
            bench.queue(bench.block(bg, zc, offset=9, max_iter=4, noise=1.5, shift=0))
            bench.queue(bench.block(bg, zc, offset=12, max_iter=4, noise=1.5, shift=2))
        await bench.run_until_idle()
        spread = {bg: [(r % 16) - 8 for r in range(rows[bg])] for bg in (1, 2)}
        bench.set_tables(spread[1], spread[2])
        for bg, zc in ((1, 64), (2, 64)):
            bench.queue(bench.block(bg, zc, offset=4, max_iter=6, noise=0.9))
        await bench.run_until_idle()

        # Keep every channel LLR within 15 so an offset of 15 zeroes every message
        bench.set_tables([7] * rows[1], [7] * rows[2])
        for bg, zc, et_en in ((1, 64, False), (2, 64, True), (2, 7, False)):
            block = bench.block(bg, zc, offset=10, max_iter=3, noise=1.0, et_en=et_en, shift=1, channel_limit=15)
            channel = decoder.quantize(block.llr, block.filler, block.shift)
            assert np.abs(channel[~block.filler]).max() <= 15
            hard = (channel < 0).astype(np.uint8)[:block.kprime]
            assert np.array_equal(block.expected["hard"], hard), "model: zero messages changed a decision"
            bench.queue(block)
        await bench.run_until_idle()
        bench.log.info("offset saturation: %d blocks bit-exact", bench.hd_count)
    finally:
        bench.set_tables()


@cocotb.test()
async def min1_correction(dut):
    """Layers on every branch of the min1 correction, at the offset limits, and with it off or mixed per graph."""
    bench = CoreBench(dut, 920, "min1_correction", watchdog=400000, policy="random")
    await bench.start()
    rows = graph.ROWS

    # Take equal minima and every gap at job offsets 0, 2 and 15
    for bg, zc in ((1, 64), (2, 64), (2, 13), (1, 36)):
        bench.queue_counted(bench.block(bg, zc, offset=0, max_iter=6, noise=1.2, et_en=False))
        bench.queue_counted(bench.block(bg, zc, offset=2, max_iter=5, noise=1.2, et_en=bench.rng.random() < 0.5))
        bench.queue_counted(bench.block(bg, zc, offset=15, max_iter=5, noise=1.0, et_en=False, shift=0,
                                        amplitude=16))
    await bench.run_until_idle()
    bench.log.info("min1 correction: job offsets 0, 2 and 15 bit-exact, %d blocks", bench.hd_count)

    # Push layers to 0 and 15 with the tables, then spread them over 0 to 15
    bench.set_tables([-8] * rows[1], [7] * rows[2])
    bench.queue_counted(bench.block(1, 64, offset=5, max_iter=5, noise=1.2, et_en=False))
    bench.queue_counted(bench.block(2, 64, offset=12, max_iter=5, noise=1.0, et_en=False, shift=0, amplitude=16))
    await bench.run_until_idle()
    spread = {bg: [(r % 16) - 8 for r in range(rows[bg])] for bg in (1, 2)}
    bench.set_tables(spread[1], spread[2])
    for bg, zc in ((1, 64), (2, 52)):
        bench.queue_counted(bench.block(bg, zc, offset=8, max_iter=5, noise=1.0, et_en=False, shift=0,
                                        amplitude=16))
    await bench.run_until_idle()
    bench.log.info("min1 correction: tables at the offset limits bit-exact, %d blocks", bench.hd_count)

    # Switch the correction off, then off on one graph only, with the graphs back to back
    bench.set_tables()
    for bg1, bg2 in ((False, False), (True, False), (False, True)):
        bench.set_corrections(bg1, bg2)
        for bg, zc in ((1, 64), (2, 64), (2, 24), (1, 16)):
            bench.queue_counted(bench.block(bg, zc, offset=bench.rng.choice((0, 1, 2, 8)), max_iter=4,
                                            noise=1.2, et_en=False))
        await bench.run_until_idle()
        bench.log.info("min1 correction: BG1 %s, BG2 %s bit-exact, %d blocks", "on" if bg1 else "off",
                       "on" if bg2 else "off", bench.hd_count)
    bench.check_correction_reach()


@cocotb.test()
async def joins_running_stream(dut):
    """Blocks join a running stream beside blocks in their 2nd, 3rd and 5th iteration, at Zc 64 and Zc 2."""
    bench = CoreBench(dut, 1001, "joins_running_stream", watchdog=200000)
    await bench.start()
    for bg, zc, first_join in ((1, 64, 2), (1, 2, 3), (2, 64, 3), (2, 2, 2)):
        await cases.join_chain(bench, bg, zc, first_join)
    bench.log.info("joins: %d blocks bit-exact, %d joins beside a running block", bench.hd_count, len(bench.joins))


@cocotb.test()
async def stream_change_waits(dut):
    """A block of another graph, then of another Zc, waits behind the running stream, early termination off and on."""
    bench = CoreBench(dut, 1002, "stream_change_waits")
    await bench.start()
    await cases.stream_change(bench, (1, 64), (2, 52), et_en=False)
    await cases.stream_change(bench, (2, 36), (2, 18), et_en=True)
    await cases.stream_change(bench, (2, 64), (1, 2), et_en=False)
    bench.log.info("stream change: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def one_half_converges(dut):
    """With early termination on, one half converges early and decodes more blocks while the other runs."""
    bench = CoreBench(dut, 1003, "one_half_converges")
    await bench.start()
    await cases.early_convergence(bench, 1, 64, noisy_half=0)
    await cases.early_convergence(bench, 2, 52, noisy_half=1)
    bench.log.info("early convergence: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def pool_waits(dut):
    """Grants delayed by hundreds of cycles, for one half while the other runs and for both halves at once."""
    bench = CoreBench(dut, 1004, "pool_waits", watchdog=300000)
    await bench.start()
    await cases.pool_one_waits(bench, 1, 64)
    await cases.pool_one_waits(bench, 2, 24)
    await cases.pool_both_wait(bench, 2, 52)
    await cases.pool_both_wait(bench, 1, 16)
    bench.log.info("pool waits: %d blocks bit-exact, %d requests answered", bench.hd_count,
                   bench.pool_request_count)


@cocotb.test()
async def slots_full_backpressure(dut):
    """Both slots of one half full under long output stalls while the other half goes on."""
    bench = CoreBench(dut, 1005, "slots_full_backpressure", watchdog=300000)
    await bench.start()
    await cases.slots_full(bench, 1, 64)
    await cases.slots_full(bench, 2, 7)
    bench.log.info("slots full: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def abort_halves(dut):
    """Abort of one half during its load, in its first and in a later iteration, and of both halves."""
    bench = CoreBench(dut, 1006, "abort_halves", watchdog=300000)
    await bench.start()
    for bg, zc, other in ((1, 64, (2, 40)), (2, 2, (1, 36))):
        for ring, iteration, half in ((5, 0, 0), (5, 0, 1), (5, 1, 0), (4, 3, 1)):
            await cases.abort_one_half(bench, bg, zc, ring, iteration, half)
        await cases.abort_both_halves(bench, bg, zc, other)
    bench.log.info("abort: %d blocks returned", bench.hd_count)


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset while both halves decode, a load in the first cycle after reset, then bit-exact decoding."""
    bench = CoreBench(dut, 1007, "reset_mid_stream")
    await bench.start()
    await cases.reset_mid_stream(bench, 1, 64, after=(2, 40))
    await cases.reset_mid_stream(bench, 2, 13, after=(1, 64))


@cocotb.test()
async def random_mix_1101(dut):
    """Random mix of graphs, sizes, early termination, pool, backpressure and half policy, seed 1101."""
    bench = CoreBench(dut, 1101, "random_mix_1101", watchdog=600000)
    await bench.start()
    await cases.random_mix(bench, SMALL_SIZES, phases=10)


@cocotb.test()
async def random_mix_1102(dut):
    """Random mix of graphs, sizes, early termination, pool, backpressure and half policy, seed 1102."""
    bench = CoreBench(dut, 1102, "random_mix_1102", watchdog=600000)
    await bench.start()
    await cases.random_mix(bench, SMALL_SIZES, phases=10)
