"""Clock, reset and cycle watchdog shared by every testbench."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

CLOCK_NS = 2.222


class WatchdogExpired(Exception):
    """Raised when a test runs past its cycle budget."""


async def _watchdog(clk, cycles, name):
    await ClockCycles(clk, cycles)
    raise WatchdogExpired(f"{name}: cycle watchdog expired after {cycles} cycles")


def start_clock(dut, clk_name="clk"):
    clk = getattr(dut, clk_name)
    cocotb.start_soon(Clock(clk, CLOCK_NS, unit="ns").start())
    return clk


def start_watchdog(clk, cycles, name="test"):
    """Fail the running test once it has used more than the given number of cycles."""
    return cocotb.start_soon(_watchdog(clk, cycles, name))


async def reset(dut, clk, cycles=8, rst_name="rst_n"):
    rst = getattr(dut, rst_name)
    rst.value = 0
    await ClockCycles(clk, cycles)
    rst.value = 1
    await RisingEdge(clk)
