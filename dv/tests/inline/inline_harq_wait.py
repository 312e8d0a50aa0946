"""Inline TLAST beats and the HARQ write responses of their commands"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import job
from tb import inline_stim
from tb.axi_mem import SLVERR
from tb.clock import start_watchdog
from tb.inline_env import REG_CAPS, InlineEnv, unpack_sideband
from tb.inline_stim import (command, command_word, compare, derive, expect_decode, expect_dma_error, harq_stride,
                            transmit)

HARQ_BASE = 0x40000


class WriteMonitor:
    """Cycle of every HARQ write response by burst address, and of every TLAST beat when first presented."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.open = []
        self.responses = []
        self.tlast = {}
        self.snapshots = {}
        self.ranges = {}
        cocotb.start_soon(self._run())

    def watch(self, desc):
        low = desc["harq_addr"]
        self.ranges[desc["tag"]] = (low, low + derive(desc)["C"] * harq_stride(desc))

    def last_response(self, tag):
        low, high = self.ranges[tag]
        cycles = [cycle for address, cycle in self.responses if low <= address < high]
        return max(cycles) if cycles else None

    async def _run(self):
        dut = self.env.dut
        presented = False
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.open = []
                presented = False
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.open.append(int(dut.m_axi_awaddr.value))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.append((self.open.pop(0), self.cycle))
            shown = int(dut.m_axis_dec_tvalid.value) and int(dut.m_axis_dec_tlast.value)
            if shown and not presented:
                # Take the buffer as software would on seeing the status
                tag = unpack_sideband(int(dut.m_axis_dec_tuser.value))["tag"]
                self.tlast[tag] = self.cycle
                if tag in self.ranges:
                    low, high = self.ranges[tag]
                    self.snapshots[tag] = self.env.harq_buffer(low, high - low)
            presented = shown and not int(dut.m_axis_dec_tready.value)


@cocotb.test()
async def responses_held(dut):
    """Back-to-back HARQ commands with write responses held for thousands of cycles, one write-back failing."""
    # Hold every response longer than a code block takes to decode, reads as well as writes
    env = InlineEnv(dut, seed=71, dec_ready=0.5)
    env.memory.latency = (2500, 4000)
    start_watchdog(env.clk, 600_000, "responses_held")
    rng = np.random.default_rng(71)

    # Take the lane count of the build from CAPS
    await env.reset()
    lanes = await env.axil.read(REG_CAPS) & 0x1FF
    inline_stim.LANES = lanes
    monitor = WriteMonitor(env)
    env.memory.memory[HARQ_BASE:HARQ_BASE + 0x20000] = rng.integers(-128, 128, 0x20000).astype(np.int8).tobytes()

    # Single-block commands, and TBs of two and three code blocks where the lanes allow
    sizes = [(1, 560, 1800, 4), (0, 1000, 2400, 4), (1, 200, 1200, 2), (0, 1320, 3600, 6), (0, 800, 2400, 6),
             (1, 480, 1800, 2)]
    if lanes >= 384:
        sizes[1:1] = [(0, 8456, 12000, 4), (1, 7704, 15000, 6)]
    failing = 2
    tag = 0x0B00
    address = HARQ_BASE
    commands = []
    expected = []
    for index, (bg2, a, g, qm) in enumerate(sizes):
        desc = command(tag + index, a, g, bg2=bg2, Qm=qm, harq_en=1, new_data=index % 2, rv=2 * (index % 2),
                       harq_addr=address)
        _, soft = transmit(desc, rng, 20.0, 9.0)
        blocks = derive(desc)["C"]
        stride = harq_stride(desc)
        held = {block: env.harq_buffer(address + block * stride, derive(desc)["NCB"]) for block in range(blocks)}
        if index == failing:
            env.memory.add_error(address, address + blocks * stride, SLVERR, reads=False, writes=True, count=1)
            expected.append(expect_dma_error(desc, soft, job.PH_HARQ_WR, SLVERR, None if desc["new_data"] else held))
        else:
            expected.append(expect_decode(desc, soft, None if desc["new_data"] else held))
        commands.append((desc, soft))
        monitor.watch(desc)
        dut._log.info("tag %d: A %d, C %d, HARQ at %#x%s", desc["tag"], a, blocks, address,
                      ", write-back fails" if index == failing else "")
        address += blocks * stride + 4096

    # Push every command and stream its TB right behind the one before
    for desc, soft in commands:
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
    dut._log.info("pushed %d commands with their TBs", len(commands))
    await env.sink.wait_for(len(expected), 400_000)
    await env.quiesce()
    problems = compare(expected, env.sink.done, env.log) + env.memory.errors + env.sink.errors

    # Every response of a command comes before its TLAST beat, and its buffers are final by then
    gaps = []
    for index, want in enumerate(expected):
        current = tag + index
        last = monitor.last_response(current)
        if last is None:
            problems.append(f"tag {current}: no HARQ write response seen")
            continue
        if monitor.tlast[current] <= last:
            problems.append(f"tag {current}: TLAST presented in cycle {monitor.tlast[current]}, write response "
                            f"in cycle {last}")
        gaps.append(monitor.tlast[current] - last)
        if index != failing:
            stride = harq_stride(commands[index][0])
            for block, buffer in want["harq"].items():
                seen = monitor.snapshots[current][block * stride:block * stride + len(buffer)]
                if seen != buffer:
                    problems.append(f"tag {current}: HARQ buffer of code block {block} at TLAST differs from the "
                                    "model")
    dut._log.info("last write response to TLAST: %d to %d cycles over %d commands", min(gaps), max(gaps), len(gaps))
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
