"""Lookaside queue test base"""
import random

import cocotb
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge, Timer
from pyuvm import uvm_sequencer

from tb.clock import start_clock
from tb.top_env import (REG_IRQ_STATUS, RING_CPL_HEAD, RING_CPL_TAIL, RING_CTRL, MemoryAgent, RegisterAgent,
                        RingDriver, Scoreboard, TopEnv, ring_register)
from tb.top_jobs import HarqPredictor
from top_base import TopTest

REG_STAT_BASE = 0x020
STAT_NAMES = ("jobs", "cbs", "cb_fail", "iters", "errors")
STATE_MASK = 3
STATUS_BUSY = 1 << 4
EMPTY_FIELDS = ("C", "fail_count", "fail_map", "tb_crc_ok", "iter_sum", "iter_min", "iter_max", "phase")


class QueueDriver(RingDriver):
    """Ring driver that can leave chosen completion rings unconsumed."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent, env)
        self.held = set()

    async def consume(self, ring):
        env = self.env
        cpl_head = await env.registers.read(ring_register(ring.number, RING_CPL_HEAD)) & 0xFFFF
        while ring.cpl_tail & 0xFFFF != cpl_head:
            index = ring.cpl_tail & 0xFFFF
            raw = env.memory.memory.read(ring.cpl_address(index), 64)
            self.record_port.write((ring.number, index, raw))
            ring.cpl_tail += 1
        if ring.items:
            await env.registers.write(ring_register(ring.number, RING_CPL_TAIL), ring.cpl_tail & 0xFFFF)

    async def service(self):
        env = self.env
        irq = env.dut.irq
        while True:
            if not irq.value:
                await First(RisingEdge(irq), Timer(4000, "ns"))
            status = await env.registers.read(REG_IRQ_STATUS)
            if status:
                await env.registers.write(REG_IRQ_STATUS, status)
            self.error_irqs |= {ring for ring in range(8) if status >> (8 + ring) & 1}
            for ring in list(env.rings.values()):
                if ring.number not in self.held:
                    await self.consume(ring)
            self.changed.set()
            await RisingEdge(env.clk)


class QueueEnv(TopEnv):
    memory_agent = MemoryAgent

    def build_phase(self):
        self.registers = RegisterAgent("registers", self, self.dut, self.clk, random.Random(self.rng.random()))
        self.memory = self.memory_agent("memory", self, self.dut, self.clk, random.Random(self.rng.random()))
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = QueueDriver("driver", self, self)
        self.scoreboard = Scoreboard("scoreboard", self, self)
        self.predictor = HarqPredictor(self.lanes, random.Random(self.rng.random()))


class QueueTest(TopTest):
    """Top test with ring control helpers and a monitor of write addresses."""
    env_class = QueueEnv

    def build_phase(self):
        self.dut = cocotb.top
        self.clk = start_clock(self.dut)
        self.lanes = 0
        self.env = self.env_class("env", self, self.dut, self.clk, self.lanes, self.seed)
        self.rng = random.Random(self.seed * 7919 + 13)
        self.tag = 0
        self.write_addresses = []
        self.irq_rises = []
        self.irq_falls = []
        self.register_writes = []

    async def ctrl(self, ring, value):
        await self.env.registers.write(ring_register(ring, RING_CTRL), value)

    async def register(self, ring, offset):
        return await self.env.registers.read(ring_register(ring, offset)) & 0xFFFF

    async def wait_stopped(self, ring, limit=200_000):
        """Wait until the ring has left the running state with no job in flight."""
        for _ in range(limit // 50):
            status = await self.env.ring_status(ring)
            if status & STATE_MASK != 1 and not status & STATUS_BUSY:
                return status
            await ClockCycles(self.clk, 50)
        raise AssertionError(f"ring {ring} still busy after {limit} cycles")

    def start_monitors(self):
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        irq = 0
        addresses = []
        data = []
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            cycle = self.env.memory.model.cycle
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                self.write_addresses.append((cycle, int(dut.m_axi_awaddr.value)))
            if int(dut.irq.value) != irq:
                (self.irq_falls if irq else self.irq_rises).append(cycle)
            irq = int(dut.irq.value)

            # Log each register write in the cycle its later half is accepted
            if dut.s_axil_awvalid.value and dut.s_axil_awready.value:
                addresses.append(int(dut.s_axil_awaddr.value))
            if dut.s_axil_wvalid.value and dut.s_axil_wready.value:
                data.append(int(dut.s_axil_wdata.value))
            while addresses and data:
                self.register_writes.append((cycle, addresses.pop(0), data.pop(0)))

    def register_write_cycle(self, address, after=0):
        """Cycle in which the first write to address since the given cycle was accepted, or None."""
        return next((cycle for cycle, target, _ in self.register_writes if cycle > after and target == address),
                    None)

    async def wait_write(self, low, high, after=0, limit=200_000):
        """Wait for a write burst whose address lies in [low, high) and return its cycle."""
        for _ in range(limit):
            for cycle, address in self.write_addresses:
                if cycle > after and low <= address < high:
                    return cycle
            await RisingEdge(self.clk)
        raise AssertionError(f"no write to {low:#x} within {limit} cycles")

    async def wait_read(self, low, high, after=0, limit=200_000):
        """Wait for a read burst that touches [low, high) and return its cycle."""
        for _ in range(limit // 10):
            for cycle, address, beats, _ in self.env.memory.model.read_log:
                if cycle > after and address < high and low < address + 64 * beats:
                    return cycle
            await ClockCycles(self.clk, 10)
        raise AssertionError(f"no read of {low:#x} within {limit} cycles")

    def descriptor_fetches(self, after=0):
        """(ring, index) of each descriptor read since the given cycle, in issue order."""
        out = []
        for cycle, address, _, _ in self.env.memory.model.read_log:
            if cycle <= after:
                continue
            for ring in self.env.rings.values():
                if ring.desc_base <= address < ring.desc_base + 64 * ring.size:
                    out.append((ring.number, (address - ring.desc_base) // 64))
        return out

    def check_empty_record(self, item):
        """A flushed or early-aborted job reports nothing but its identity."""
        for name in EMPTY_FIELDS:
            if item.result[name]:
                self.env.scoreboard.fail(f"{item}: status {item.result['status']} with {name} "
                                         f"{item.result[name]:#x}")

    def long_job(self, ring, name, max_iter=31, allowed=None):
        """A single-block BG1 job that keeps a core busy for max_iter full iterations."""
        return self.decode_job(ring, 0, 1000, 3000, et_en=0, max_iter=max_iter, name=name, allowed=allowed)

    def short_job(self, ring, name, allowed=None, **fields):
        return self.decode_job(ring, 1, 256, 600, name=name, allowed=allowed, **fields)

    async def read_statistics(self):
        values = {}
        for number, name in enumerate(STAT_NAMES):
            values[name] = await self.env.registers.read(REG_STAT_BASE + 4 * number)
        return values
