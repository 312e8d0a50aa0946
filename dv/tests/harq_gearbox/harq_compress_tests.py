"""HARQ compressor tests"""
import cocotb

import gearbox_cases as cases

KIND = "compress"


@cocotb.test()
async def last_entry_sweep(dut):
    """Last entry ending at every bit position of a beat."""
    await cases.last_entry_sweep(dut, KIND)


@cocotb.test()
async def edge_sizes(dut):
    """Zc 2, a limited buffer and Ncb 25,344."""
    await cases.edge_sizes(dut, KIND)


@cocotb.test()
async def full_rate(dut):
    """One group in a cycle with the DMA client always ready."""
    await cases.full_rate(dut, KIND)


@cocotb.test()
async def backpressure(dut):
    """Random gaps in the combined groups and random DMA ready."""
    await cases.backpressure(dut, KIND)


@cocotb.test()
async def back_to_back(dut):
    """Mixed formats and sizes, two requests in flight."""
    await cases.back_to_back(dut, KIND)


@cocotb.test()
async def every_value(dut):
    """Every combined value -127..127."""
    await cases.every_value(dut, KIND)


@cocotb.test()
async def reset_mid_transfer(dut):
    """Reset with a partly filled gearbox, then an exact transfer."""
    await cases.reset_mid_transfer(dut, KIND)
