"""Shared FIFO and RAM wrapper tests."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402


@cocotb.test()
async def fifo_random_traffic(dut):
    """Push and pop with random valid and ready; data leaves in order."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "fifo_random_traffic")
    rng = random.Random(7)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_data.value = 0
    await reset(dut, clk)
    sent, seen, expected = 0, 0, []
    total = 2000
    while seen < total:
        push = sent < total and rng.random() < 0.6
        dut.s_valid.value = int(push)
        dut.s_data.value = sent
        dut.m_ready.value = int(rng.random() < 0.6)
        await ReadOnly()
        if push and dut.s_ready.value:
            expected.append(sent)
            sent += 1
        if dut.m_valid.value and dut.m_ready.value:
            assert int(dut.m_data.value) == expected.pop(0)
            seen += 1
        await RisingEdge(clk)
    dut._log.info("fifo: %d words in order", seen)


def test_fifo():
    run("fifo", "nrv_fifo", "test_common", sources=["rtl/common/nrv_fifo.v", "rtl/sva/nrv_fifo_sva.sv"],
        parameters={"WIDTH": 16, "DEPTH": 8, "ADDR_W": 3}, test_dir=Path(__file__).parent)


def test_fifo_ram():
    run("fifo_ram", "nrv_fifo_ram", "test_common",
        sources=["rtl/common/nrv_fifo.v", "rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo_ram.v",
                 "rtl/sva/nrv_fifo_sva.sv"],
        parameters={"WIDTH": 16, "DEPTH": 16, "ADDR_W": 4}, test_dir=Path(__file__).parent)
