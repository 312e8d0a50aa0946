"""Layer skipping cycle budget at 384 lanes"""
import json

import cocotb

import dec_core_skip_cases as skip
from dec_core_bench import CoreBench
from nrv_sim import BUILD

# Figures for the test runner, which holds the budget
FIGURES = BUILD / "skip_budget_bg1.json"


@cocotb.test()
async def skip_budget_bg1(dut):
    """BG1 R 1/3 at Zc 384 at its budget point, early termination off, 8 iterations, blocks back to back in both
    halves: cycles per code block at skip_thr 4 and at skip_thr 0, bit-exact with the model."""
    FIGURES.unlink(missing_ok=True)
    bench = CoreBench(dut, 3101, "skip_budget_bg1", watchdog=300000)
    await bench.start()
    skip.set_budget_tables(bench)
    saving, share = await skip.budget_compare(bench, 1, False, 3101, 6)
    bench.set_tables()
    FIGURES.write_text(json.dumps({"saving": saving, "skipped_edges": share}))
