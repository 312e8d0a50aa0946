"""Inline capabilities and ring registers"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import job
from tb.clock import start_watchdog
from tb.inline_env import REG_CAPS, REG_CMD_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, InlineEnv
from tb.inline_stim import LANES, command, command_word, expect_decode, transmit

RING = 0
RING_DESC_LO, RING_DESC_HI, RING_SIZE, RING_HEAD = 0x00, 0x04, 0x08, 0x0C
RING_CPL_LO, RING_CPL_HI, RING_CTRL = 0x14, 0x18, 0x24
CTRL_ENABLE = 1
DESC_BASE = 0x10000
CPL_BASE = 0x11000
IN_BASE = 0x12000
OUT_BASE = 0x14000
QUIET_CYCLES = 1500


def ring_register(ring, offset):
    return 0x100 + 0x40 * ring + offset


class ManagerWatch:
    """Counts the cycles in which the AXI4 manager presents a read or write address."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.writes = []
        self.cycle = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.m_axi_arvalid.value):
                self.reads.append((self.cycle, int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_awvalid.value):
                self.writes.append((self.cycle, int(dut.m_axi_awaddr.value)))


@cocotb.test()
async def caps_without_rings(dut):
    """CAPS of the inline build shows no rings, and a ring programmed and enabled as in the lookaside build
    issues no descriptor fetch, while a command still decodes."""
    env = InlineEnv(dut, seed=95)
    start_watchdog(env.clk, 60_000, "caps_without_rings")
    rng = np.random.default_rng(95)
    await env.start(LANES)

    # Check every CAPS field of this build
    caps = await env.axil.read(REG_CAPS)
    fields = {"lane count": (caps & 0x1FF, LANES), "encoder present": (caps >> 16 & 1, 0),
              "inline variant": (caps >> 17 & 1, 1), "number of rings": (caps >> 24 & 0xF, 0)}
    for name, (seen, want) in fields.items():
        dut._log.info("CAPS %s: %d, expected %d", name, seen, want)
    problems = [f"CAPS {caps:#010x}: {name} {seen}, expected {want}" for name, (seen, want) in fields.items()
                if seen != want]

    # Place a valid decode descriptor where ring 0 would fetch it
    watch = ManagerWatch(env)
    desc = command(0x0300, 1000, 2400, Qm=4, in_addr=IN_BASE, out_addr=OUT_BASE)
    env.memory.memory[DESC_BASE:DESC_BASE + 64] = job.to_bytes(job.pack_descriptor(desc))

    # Program ring 0 as software would in the lookaside build and enable it
    await env.axil.write(REG_IRQ_ENABLE, 0x0101)
    for offset, value in ((RING_DESC_LO, DESC_BASE), (RING_DESC_HI, 0), (RING_CPL_LO, CPL_BASE), (RING_CPL_HI, 0),
                          (RING_SIZE, 2), (RING_HEAD, 1), (RING_CTRL, CTRL_ENABLE)):
        await env.axil.write(ring_register(RING, offset), value)
    start = watch.cycle
    dut._log.info("ring 0 programmed and enabled with one descriptor posted, watching for %d cycles", QUIET_CYCLES)

    # Wait and check that nothing was fetched or written
    await env.cycles(QUIET_CYCLES)
    reads = [entry for entry in watch.reads if entry[0] > start]
    writes = [entry for entry in watch.writes if entry[0] > start]
    irq = int(dut.irq.value)
    status = await env.axil.read(REG_IRQ_STATUS)
    queued = await env.axil.read(REG_CMD_STATUS)
    dut._log.info("after %d cycles: %d read and %d write addresses presented, irq %d, IRQ_STATUS %#x, CMD_STATUS %#x",
                  QUIET_CYCLES, len(reads), len(writes), irq, status, queued)
    if reads:
        problems.append(f"AXI read at {reads[0][1]:#x} presented {reads[0][0] - start} cycles after the ring was "
                        "enabled")
    if writes:
        problems.append(f"AXI write at {writes[0][1]:#x} presented {writes[0][0] - start} cycles after the ring was "
                        "enabled")
    if irq or status:
        problems.append(f"irq {irq}, IRQ_STATUS {status:#x} with no command run")
    if queued:
        problems.append(f"CMD_STATUS {queued:#x} after the ring writes")
    if env.sink.done:
        problems.append("an output TLAST beat appeared with no command pushed")
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

    # Decode one command to show the ring writes left the command path alone
    after = command(0x0301, 560, 1800, bg2=1, Qm=4)
    _, soft = transmit(after, rng)
    await env.push(command_word(after))
    env.source.send(after["tag"], soft)
    await env.check([expect_decode(after, soft)])
    dut._log.info("command after the ring writes decoded as the model says")
