"""Layer skipping tests at 64 lanes"""
import cocotb

import dec_core_skip_cases as skip
from dec_core_bench import CoreBench

MID_ZC = 36


@cocotb.test()
async def skip_first_case(dut):
    """BG1 Zc 8 at skip_thr 1 in both halves, early termination off and on."""
    bench = CoreBench(dut, 3001, "skip_first_case", policy="alternate")
    await bench.start()
    await skip.thresholds(bench, 1, 8, (1, 1), (False, True))


@cocotb.test()
async def skip_thresholds(dut):
    """Both graphs at Zc 2 and 36, skip_thr 0, 1, 4 and 31, early termination off and on."""
    bench = CoreBench(dut, 3002, "skip_thresholds", watchdog=400000, policy="alternate")
    await bench.start()
    for index, (bg, zc) in enumerate(((1, 2), (2, 2), (1, MID_ZC), (2, MID_ZC))):
        ets = (False, True) if index % 2 else (True, False)
        await skip.thresholds(bench, bg, zc, (0, 1, 4, 31), ets + ets)


@cocotb.test()
async def skip_beside_partner(dut):
    """One half skips layers that its partner at skip_thr 0 processes and writes."""
    bench = CoreBench(dut, 3003, "skip_beside_partner", watchdog=300000)
    await bench.start()
    await skip.beside_partner(bench, 1, MID_ZC, skipping_half=0)
    await skip.beside_partner(bench, 2, 8, skipping_half=1)


@cocotb.test()
async def skip_left_out(dut):
    """Both halves in step skip layers, and the left_out pulses match the layers both skip."""
    bench = CoreBench(dut, 3004, "skip_left_out", watchdog=300000)
    await bench.start()
    await skip.left_out_in_step(bench, 1, MID_ZC, carrier=(2, 8), noise=(0.8, 0.9, 1.0))
    await skip.left_out_in_step(bench, 2, 16, carrier=(1, 2), noise=(0.8, 0.9, 1.0))


@cocotb.test()
async def skip_every_middle_layer(dut):
    """Two reliable blocks in step at early termination off leave every middle layer out of iterations 4, 6
    and 8."""
    bench = CoreBench(dut, 3005, "skip_every_middle_layer", watchdog=300000)
    await bench.start()
    await skip.left_out_in_step(bench, 1, 8, carrier=(2, 2), noise=(0.3,), every=True)
    await skip.left_out_in_step(bench, 2, MID_ZC, carrier=(1, 2), noise=(0.3,), every=True)


@cocotb.test()
async def skip_join_parity(dut):
    """Blocks that finish their load while a skipping partner is in an odd and in an even iteration."""
    bench = CoreBench(dut, 3006, "skip_join_parity", watchdog=300000)
    await bench.start()
    await skip.join_parity(bench, 1, 8)
    await skip.join_parity(bench, 2, MID_ZC)


@cocotb.test()
async def skip_masked_halves(dut):
    """A stream change, a pool wait and full hard-decision slots beside a skipping partner."""
    bench = CoreBench(dut, 3007, "skip_masked_halves", watchdog=400000)
    await bench.start()
    await skip.masked_partner(bench, 1, 8)
    await skip.masked_partner(bench, 2, 16)


@cocotb.test()
async def skip_abort_and_pause(dut):
    """Abort of a skipping block, and a stream iteration paused with both halves waiting, then restarted."""
    bench = CoreBench(dut, 3008, "skip_abort_and_pause", watchdog=400000)
    await bench.start()
    await skip.abort_skipping(bench, 1, 8)
    await skip.pause_restart(bench, 2, 16)
    await skip.pause_restart(bench, 1, 8)
