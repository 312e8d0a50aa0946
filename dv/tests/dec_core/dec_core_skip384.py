"""Layer skipping tests at 384 lanes"""
import cocotb

import dec_core_skip_cases as skip
from dec_core_bench import CoreBench


@cocotb.test()
async def skip_cycles_bg2(dut):
    """BG2 R 1/5 at Zc 384 at its budget point, early termination off: cycles per code block with and without
    skipping, measured and reported."""
    bench = CoreBench(dut, 3102, "skip_cycles_bg2", watchdog=200000)
    await bench.start()
    skip.set_budget_tables(bench)
    await skip.budget_compare(bench, 2, False, 3102, 4)
    bench.set_tables()


@cocotb.test()
async def skip_cycles_et_on(dut):
    """BG1 R 1/3 at Zc 384 at its budget point, early termination on: cycles per code block with and without
    skipping, measured and reported."""
    bench = CoreBench(dut, 3103, "skip_cycles_et_on", watchdog=200000)
    await bench.start()
    skip.set_budget_tables(bench)
    await skip.budget_compare(bench, 1, True, 3103, 4)
    bench.set_tables()
