"""Decoder core tests at 384 lanes"""
import cocotb

import dec_core_cases as cases
from dec_core_bench import CoreBench, graph


@cocotb.test()
async def full_size(dut):
    """Largest blocks of both graphs, then a BG1 to BG2 change at Zc 384 to 52 and Zc 2 in 384 lanes."""
    bench = CoreBench(dut, 707, "full_size", watchdog=300000)
    await bench.start()
    bench.hd_ready_probability = 1.0
    throughput = bench.block(1, 384, et_en=False, max_iter=8, noise=0.5)
    bench.queue(throughput)
    await bench.run_until_idle()
    cycles = throughput.done_cycle - throughput.load_end
    bench.log.info("full size: BG1 Zc 384, 8 iterations in %d cycles (%.1f per iteration)", cycles, cycles / 8)
    assert cycles <= 3800, f"BG1 Zc 384 took {cycles} cycles, above 3800"

    bench.hd_ready_probability = 0.6
    bench.queue(bench.block(1, 384, et_en=False, max_iter=2, noise=0.7, fillers=100))
    bench.queue(bench.block(2, 52, et_en=False, max_iter=3, noise=0.7))
    bench.queue(bench.block(2, 384, et_en=True, max_iter=5, noise=0.6, shift=3))
    bench.queue(bench.block(1, 2, et_en=True, max_iter=4, noise=0.5))
    await bench.run_until_idle()
    bench.log.info("full size: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def offset_tables_full_size(dut):
    """Random offset tables on both graphs at Zc 384, with graph changes back to back."""
    bench = CoreBench(dut, 717, "offset_tables_full_size", watchdog=300000)
    await bench.start()
    try:
        bench.set_tables(*bench.random_tables())
        bench.hd_ready_probability = 1.0
        bench.load_probability = 1.0
        throughput = bench.block(1, 384, et_en=False, max_iter=8, noise=0.6, offset=2)
        bench.queue(throughput)
        await bench.run_until_idle()
        cycles = throughput.done_cycle - throughput.load_end
        bench.log.info("offset tables: BG1 Zc 384, 8 iterations in %d cycles with a table", cycles)
        assert cycles <= 3800, f"BG1 Zc 384 with a table took {cycles} cycles, above 3800"

        bench.queue(bench.block(2, 384, et_en=True, max_iter=5, noise=0.8, offset=3))
        bench.queue(bench.block(1, 384, et_en=True, max_iter=4, noise=0.8, offset=1))
        bench.queue(bench.block(2, 208, et_en=False, max_iter=3, noise=0.7, offset=0))
        bench.queue(bench.block(1, 2, et_en=True, max_iter=4, noise=0.7, offset=6))
        await bench.run_until_idle()
        bench.log.info("offset tables full size: %d blocks bit-exact", bench.hd_count)
    finally:
        bench.set_tables()


@cocotb.test()
async def min1_correction_full_size(dut):
    """The min1 correction at Zc 384 on both graphs, at the offset limits and off on one graph."""
    bench = CoreBench(dut, 727, "min1_correction_full_size", watchdog=300000)
    await bench.start()
    bench.hd_ready_probability = 1.0

    # Take every gap at job offsets 0 and 15
    bench.queue_counted(bench.block(1, 384, offset=0, max_iter=3, noise=1.2, et_en=False))
    bench.queue_counted(bench.block(2, 384, offset=15, max_iter=3, noise=1.0, et_en=False, shift=0, amplitude=16))
    await bench.run_until_idle()
    bench.log.info("min1 correction full size: job offsets 0 and 15 bit-exact")

    # Spread the layer offsets over 0 to 15 with a table
    bench.set_tables(bg2=[(r % 16) - 8 for r in range(graph.ROWS[2])])
    bench.queue_counted(bench.block(2, 384, offset=8, max_iter=3, noise=1.0, et_en=False, shift=0, amplitude=16))
    await bench.run_until_idle()
    bench.set_tables()
    bench.log.info("min1 correction full size: BG2 table at the offset limits bit-exact")

    # Switch the correction off on BG1 only, with the graphs back to back
    bench.set_corrections(False, True)
    bench.queue_counted(bench.block(1, 384, offset=2, max_iter=3, noise=1.2, et_en=False))
    bench.queue_counted(bench.block(2, 384, offset=2, max_iter=3, noise=1.2, et_en=True))
    await bench.run_until_idle()
    bench.log.info("min1 correction full size: BG1 off, BG2 on bit-exact, %d blocks", bench.hd_count)
    bench.check_correction_reach()


@cocotb.test()
async def joins_full_size(dut):
    """Blocks join a running stream beside blocks in later iterations at Zc 384 and Zc 2 in 384 lanes."""
    bench = CoreBench(dut, 1201, "joins_full_size", watchdog=200000)
    await bench.start()
    bench.hd_ready_probability = 1.0
    # A full-size load takes longer than an iteration, so the first join at Zc 384 comes at stream iteration 3
    await cases.join_chain(bench, 1, 384, 3)
    await cases.join_chain(bench, 1, 2, 2)
    bench.log.info("joins full size: %d blocks bit-exact, %d joins beside a running block", bench.hd_count,
                   len(bench.joins))


@cocotb.test()
async def halves_full_size(dut):
    """A stream change with a block waiting behind it, and one half waiting for grants while the other runs, at Zc 384."""
    bench = CoreBench(dut, 1202, "halves_full_size", watchdog=200000)
    await bench.start()
    bench.hd_ready_probability = 1.0
    await cases.stream_change(bench, (2, 384), (1, 384), et_en=False)
    await cases.pool_one_waits(bench, 2, 384)
    bench.log.info("halves full size: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def abort_full_size(dut):
    """Abort of one half during its load and in a later iteration, then of both halves, at Zc 384."""
    bench = CoreBench(dut, 1203, "abort_full_size", watchdog=200000)
    await bench.start()
    bench.hd_ready_probability = 1.0
    await cases.abort_one_half(bench, 1, 384, 5, 0, half=1)
    await cases.abort_one_half(bench, 1, 384, 4, 3, half=0)
    await cases.abort_both_halves(bench, 1, 384, other=(2, 52))
    bench.log.info("abort full size: %d blocks returned", bench.hd_count)


@cocotb.test()
async def stalls_full_size(dut):
    """Early convergence in one half, full hard-decision slots under output stalls and a reset in mid-stream,
    at Zc 384."""
    bench = CoreBench(dut, 1204, "stalls_full_size", watchdog=200000)
    await bench.start()
    await cases.early_convergence(bench, 2, 384, noisy_half=0)
    await cases.slots_full(bench, 2, 384)
    await cases.reset_mid_stream(bench, 1, 384, after=(2, 384))
    bench.log.info("stalls full size: %d blocks bit-exact", bench.hd_count)


@cocotb.test()
async def random_mix_full_size(dut):
    """Random mix of graphs, sizes up to 384, early termination, pool, backpressure and half policy, seed 1205."""
    bench = CoreBench(dut, 1205, "random_mix_full_size", watchdog=300000)
    await bench.start()
    await cases.random_mix(bench, (384, 208, 52, 2), phases=3)
