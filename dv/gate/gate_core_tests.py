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

from dec_core_bench import CoreBench  # noqa: E402
from tb.clock import start_clock  # noqa: E402

HANDSHAKE_OUTPUTS = ("s_load_ready", "pool_req_valid", "done_valid", "m_hd_valid")
CONTROL_OUTPUTS = (*HANDSHAKE_OUTPUTS, "load_free")
CONTROL_INPUTS = ("s_load_valid", "abort_valid", "pool_grant_valid", "pool_req_ready", "m_hd_ready")
RESET_CYCLES = 4
IDLE_CYCLES = 40
LANES = int(os.environ.get("NRV_GATE_LANES", "16"))
NETLIST = os.environ.get("NRV_GATE_NETLIST") == "1"


class NetlistBench(CoreBench):
    """Core bench that reads only the ports of the routed units."""

    def watch_writes(self):
        pass

    def check_parity(self, block, slot, iters):
        pass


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
    bench = (NetlistBench if NETLIST else CoreBench)(dut, 909, "gate_blocks", watchdog=60000)
    if NETLIST:
        bench.log.info("gate_blocks: the posterior writes are inside the datapath netlist, so every block is "
                       "checked by its hard decisions and status against the model")
    await bench.start()
    cocotb.start_soon(watch_controls(dut, bench.clk, bench))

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
