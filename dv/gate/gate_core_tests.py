"""Decoder core tests shared by the reduced-lane RTL and its layout netlist"""
import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv", ROOT / "dv" / "model", ROOT / "dv" / "tests" / "dec_core"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from dec_core_bench import HALF_NAMES, CoreBench  # noqa: E402
from tb.clock import start_clock  # noqa: E402

HANDSHAKE_OUTPUTS = ("s_load_ready", "pool_req_valid", "done_valid", "m_hd_valid")
CONTROL_OUTPUTS = (*HANDSHAKE_OUTPUTS, "load_free", "hd_free", "core_idle", "stream_bg2", "stream_zc")
# s_load_ready is selected by s_load_half, so the half counts as a control input here
CONTROL_INPUTS = ("s_load_valid", "s_load_half", "abort_valid", "pool_grant_valid", "pool_req_ready", "m_hd_ready")
RESET_CYCLES = 4
IDLE_CYCLES = 40
LANES = int(os.environ.get("NRV_GATE_LANES", "16"))
NETLIST = os.environ.get("NRV_GATE_NETLIST") == "1"

# Cycles of one stream iteration at any Zc, as the microarchitecture gives them
ITERATION_CYCLES = {1: 336, 2: 229}

# Cycles from the end of a load to about the first write of its stream iteration
START_CYCLES = 40

SKIPPED = ("the write order and write count of every iteration, the bench's join and stream-change records and the "
           "parity check of converged blocks are skipped, because they read the scheduler's write-back and the "
           "datapath's posterior nets inside the netlists")


async def start_bench(dut, seed, name, watchdog):
    """Start a core bench out of reset, with the control outputs watched for unknowns."""
    bench = CoreBench(dut, seed, name, watchdog=watchdog, watch=not NETLIST)
    if NETLIST:
        bench.log.info("%s: netlist run, %s. Every block is checked bit-exact against the model by its hard "
                       "decisions, its done tag, iterations and convergence, m_hd_result and m_hd_half", name,
                       SKIPPED)
    await bench.start()
    cocotb.start_soon(watch_controls(dut, bench.clk, bench))
    return bench


def placed(bench, block, half, after=None, delay=0):
    """Load a block into one half, holding its last beat until some cycles after a port event of another block."""
    block.want_half = half
    if after is not None:
        block.release = lambda: after() is not None and bench.cycle >= after() + delay
    return block


def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


async def watch_controls(dut, clk, bench):
    """Fail the bench on any control output that is not 0 or 1 after reset."""
    while True:
        await RisingEdge(clk)
        await ReadOnly()
        bad = unknown(dut, CONTROL_OUTPUTS)
        if bad and int(dut.rst_n.value) == 1:
            bench.fail(f"control outputs unknown: {', '.join(bad)}")


def check_join(bench, lead, joiner):
    """Show at the ports that a block joined the running stream of another one in a later stream iteration.

    The lead block starts the stream and the joiner is loaded into the other half while the lead decodes.
    Both run with early termination off, so when their done pulses fall in one stream iteration the joiner
    started at stream iteration lead iterations - joiner iterations + 1.
    """
    join = lead.max_iter - joiner.max_iter + 1
    gap = joiner.done_cycle - lead.done_cycle
    bench.log.info("%s: BG%d Zc %d block loaded into half %s in cycles %d to %d beside the block of half %s, "
                   "loaded at %d and done at %d. Done pulses %d cycles apart, so it joined at stream iteration %d",
                   bench.name, joiner.bg, joiner.zc, HALF_NAMES[joiner.half], joiner.load_start, joiner.load_end,
                   HALF_NAMES[lead.half], lead.load_end, lead.done_cycle, gap, join)
    if joiner.half == lead.half or not lead.load_end < joiner.load_end < lead.done_cycle:
        bench.fail(f"{joiner.describe()} was not loaded into the other half while {lead.describe()} decoded")
    if abs(gap) >= ITERATION_CYCLES[lead.bg] // 2:
        bench.fail(f"{joiner.describe()} finished {gap} cycles after {lead.describe()}, not in its last iteration")
    if NETLIST:
        return join
    if joiner not in bench.joins or joiner.partner is not lead or joiner.partner_iteration != join:
        bench.fail(f"the bench saw {joiner.describe()} join beside iteration {joiner.partner_iteration}, "
                   f"expected iteration {join} of {lead.describe()}")
    bench.log.info("%s: the bench saw the join at stream iteration %d, own iterations of the lead from cycle %s",
                   bench.name, joiner.partner_iteration, sorted(lead.iteration_start.values()))
    return join


def check_waited(bench, old, new):
    """Show at the ports that a block of another graph or Zc waited for the running stream to end.

    The new block is loaded into the free half while the old one decodes. Its done pulse must come after the
    old block's one by at least all of its iterations but the first, because a new stream may start reading
    while the old one drains.
    """
    gap = new.done_cycle - old.done_cycle
    bound = (new.max_iter - 1) * ITERATION_CYCLES[new.bg]
    bench.log.info("%s: BG%d Zc %d block loaded into half %s at %d while BG%d Zc %d decoded in half %s until %d, "
                   "done %d cycles after it (at least %d)", bench.name, new.bg, new.zc, HALF_NAMES[new.half],
                   new.load_end, old.bg, old.zc, HALF_NAMES[old.half], old.done_cycle, gap, bound)
    if (new.bg, new.zc) == (old.bg, old.zc):
        bench.fail(f"{new.describe()} has the graph and Zc of {old.describe()}")
    if new.half == old.half or not new.load_end < old.done_cycle:
        bench.fail(f"{new.describe()} was not loaded into the other half while {old.describe()} decoded")
    if gap <= bound:
        bench.fail(f"{new.describe()} finished {gap} cycles after {old.describe()}, too early to have waited")
    if NETLIST:
        return
    bench.log.info("%s: the bench saw the old stream write until cycle %d and the new block write from %d",
                   bench.name, old.last_write, new.first_write)
    if not new.first_write > old.last_write:
        bench.fail(f"{new.describe()} wrote at cycle {new.first_write}, before {old.describe()} ended at "
                   f"{old.last_write}")


@cocotb.test()
async def reset_from_x(dut):
    """Valid and ready outputs are low in reset and every control output is known after it."""
    clk = start_clock(dut)

    # Hold reset with the valids low and every data input left unknown
    dut.rst_n.value = 0
    for name in CONTROL_INPUTS:
        getattr(dut, name).value = 0
    for cycle in range(RESET_CYCLES):
        await RisingEdge(clk)
        await ReadOnly()
        dut._log.info("reset_from_x: reset cycle %d, unknown outputs: %s", cycle,
                      ", ".join(unknown(dut, CONTROL_OUTPUTS)) or "none")
    for name in HANDSHAKE_OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable and int(value) == 0, f"{name} is {value} at the end of reset"
    assert not unknown(dut, CONTROL_OUTPUTS), "a control output is unknown at the end of reset"

    # Release reset and check that the outputs stay known while idle
    await RisingEdge(clk)
    dut.rst_n.value = 1
    for cycle in range(IDLE_CYCLES):
        await RisingEdge(clk)
        await ReadOnly()
        bad = unknown(dut, CONTROL_OUTPUTS)
        assert not bad, f"cycle {cycle} after reset: unknown {', '.join(bad)}"
    dut._log.info("reset_from_x: every control output known in the %d cycles after reset", IDLE_CYCLES)


@cocotb.test()
async def blocks(dut):
    """Blocks that change graph, Zc, shift and fillers, back to back and with output stalls."""
    bench = await start_bench(dut, 909, "gate_blocks", watchdog=60000)

    # Queue blocks up to the lane count of the build
    plan = [(1, 16, False, 0, 0), (2, 13, False, 3, 20), (2, 2, True, 0, 0), (1, 9, True, 7, 30)]
    for bg, zc, et_en, shift, fillers in plan:
        if zc <= LANES:
            bench.queue(bench.block(bg, zc, et_en=et_en, shift=shift, fillers=fillers, max_iter=3, noise=0.7))
    await bench.run_until_idle(limit=40000)

    # Hold the output back so both result slots fill
    bench.hd_ready_probability = 0.05
    bench.load_probability = 1.0
    for bg, zc, et_en, shift, fillers in plan[:2]:
        if zc <= LANES:
            bench.queue(bench.block(bg, zc, et_en=et_en, shift=shift, fillers=fillers, max_iter=2, noise=0.4))
    await bench.run_until_idle(limit=40000)
    bench.log.info("gate_blocks: %d blocks bit-exact in %d cycles", bench.hd_count, bench.cycle)


@cocotb.test()
async def joins(dut):
    """Blocks join a running stream in stream iteration 2 and later, on both graphs."""
    bench = await start_bench(dut, 910, "gate_joins", watchdog=20000)
    bench.load_probability = 1.0

    # Load the joiner in the middle of the stream iteration before its join
    seen = []
    for bg, zc, lead_iters, join_iters in ((2, min(16, LANES), 4, 2), (1, min(5, LANES), 3, 2)):
        lead = placed(bench, bench.block(bg, zc, et_en=False, max_iter=lead_iters, noise=0.8), 0)
        join = lead_iters - join_iters + 1
        delay = START_CYCLES + (2 * join - 3) * ITERATION_CYCLES[bg] // 2
        joiner = placed(bench, bench.block(bg, zc, et_en=False, max_iter=join_iters, noise=0.8), 1,
                        lambda lead=lead: lead.load_end, delay)
        bench.queue(lead)
        bench.queue(joiner)
        await bench.run_until_idle(limit=8000)
        seen.append(check_join(bench, lead, joiner))
    bench.check()
    assert min(seen) >= 2, f"gate_joins: joins at stream iterations {seen}"
    bench.log.info("gate_joins: %d blocks bit-exact, joins at stream iterations %s, in %d cycles", bench.hd_count,
                   seen, bench.cycle)


@cocotb.test()
async def stream_changes(dut):
    """A block of another graph, then one of another Zc, waits in the free half for the running stream to end."""
    bench = await start_bench(dut, 911, "gate_stream_changes", watchdog=20000)
    bench.load_probability = 1.0

    # Change the graph while half A decodes, then the Zc while half B decodes
    old = placed(bench, bench.block(1, min(16, LANES), et_en=False, max_iter=3, noise=0.8), 0)
    graph_change = placed(bench, bench.block(2, min(16, LANES), et_en=False, max_iter=2, noise=0.8), 1,
                          lambda: old.load_end, START_CYCLES + ITERATION_CYCLES[1] // 2)
    size_change = placed(bench, bench.block(2, min(10, LANES), et_en=False, max_iter=2, noise=0.7), 0,
                         lambda: old.done_cycle, START_CYCLES + ITERATION_CYCLES[2] // 2)
    for block in (old, graph_change, size_change):
        bench.queue(block)
    await bench.run_until_idle(limit=8000)
    check_waited(bench, old, graph_change)
    check_waited(bench, graph_change, size_change)
    bench.check()
    bench.log.info("gate_stream_changes: %d blocks bit-exact, 2 stream changes with a waiting block, in %d cycles",
                   bench.hd_count, bench.cycle)
