"""Lookaside top test base"""
import random

import cocotb
from pyuvm import uvm_test

from nrv_model import params as model_params
from tb.clock import reset, start_clock, start_watchdog
from tb.top_env import REG_CAPS, REG_ID, TopEnv
from tb.top_jobs import (JobItem, coded_bits, coded_length, decode_descriptor, encode_descriptor, noisy_llrs, sizes_at,
                         sizes_with_blocks)


class TopTest(uvm_test):
    """Builds the environment, resets the block and runs one scenario under a cycle watchdog."""

    seed = 1
    watchdog_cycles = 150_000
    memory_latency = ((4, 40), (4, 40))
    memory_ready = 0.8
    register_pause = 0.2

    def build_phase(self):
        self.dut = cocotb.top
        self.clk = start_clock(self.dut)
        self.lanes = 0
        self.env = TopEnv("env", self, self.dut, self.clk, self.lanes, self.seed)
        self.rng = random.Random(self.seed * 7919 + 13)
        self.tag = 0

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__
        start_watchdog(self.clk, self.watchdog_cycles, name)
        self.dut.rst_n.value = 0
        await reset(self.dut, self.clk)
        await self.check_identity()
        self.set_traffic(*self.memory_latency, self.memory_ready)
        self.env.registers.set_backpressure(self.register_pause)
        self.env.driver.start_service()
        self.logger.info("%s: start at %d lanes, seed %d", name, self.lanes, self.seed)
        await self.scenario()
        await self.env.settle()
        self.env.scoreboard.final_check()
        memory = self.env.memory.model
        self.logger.info("%s: passed, %d records, %d read and %d write beats, up to %d reads and %d writes in "
                         "flight", name, len(self.env.scoreboard.records), memory.read_beats, memory.write_beats,
                         memory.max_reads_in_flight, memory.max_writes_in_flight)
        self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    async def check_identity(self):
        value = await self.env.registers.read(REG_ID)
        assert value == 0x4E52564C, f"ID reads {value:#x}"
        caps = await self.env.registers.read(REG_CAPS)
        assert caps >> 16 & 1, "CAPS says no encoder"
        assert caps >> 24 & 0xF == 8, f"CAPS ring count {caps >> 24 & 0xF}"

        # Size the model to the lane count of this build
        self.lanes = caps & 0x1FF
        self.env.lanes = self.env.predictor.lanes = self.lanes

    def set_traffic(self, read_latency, write_latency, ready):
        self.env.memory.set_traffic(read_latency, write_latency, ready)

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    # Job builders
    def tb_bytes(self, a):
        return bytes(self.rng.getrandbits(8) for _ in range(a // 8))

    def decode_job(self, ring, bg2, a, g, tb=None, sigma=10.0, amplitude=24.0, name="decode", allowed=None,
                   **fields):
        """A decode job on noisy soft bits of a random TB, placed in memory and predicted by the model."""
        desc = decode_descriptor(self.next_tag(), bg2, a, g, **fields)
        tb = tb if tb is not None else self.tb_bytes(a)
        tbp = model_params.derive(desc, self.lanes, 1)
        if tbp["ERR"]:
            soft = bytes(max(g, 1))
        else:
            bits = coded_bits(desc, tb, self.lanes)

            # Give each code block its own noise level when sigma is a list
            sigmas = sigma if isinstance(sigma, (list, tuple)) else [sigma] * tbp["C"]
            soft, start = b"", 0
            for length, level in zip(tbp["e"], sigmas):
                soft += noisy_llrs(self.rng, bits[start:start + length], amplitude, level)
                start += length
        item = JobItem(name, desc, soft)
        item.tb = tb
        if allowed is not None:
            item.allowed = allowed
        return self.env.place_decode(item, ring)

    def encode_job(self, ring, bg2, a, g, name="encode", **fields):
        desc = encode_descriptor(self.next_tag(), bg2, a, g, **fields)
        item = JobItem(name, desc, self.tb_bytes(a))
        return self.env.place_encode(item, ring)

    def valid_size(self, bg2, low, high, g_rate=1.6, qm=2, multiple_blocks=False, nl=1):
        """A TB size whose parameters derive without error at this lane count, and a G for it."""
        for _ in range(1000):
            a = self.rng.randrange(low, high) // 8 * 8
            tbp = model_params.derive(decode_descriptor(0, bg2, a, 2 * a * qm * nl, qm=qm, nl=nl), self.lanes, 1)
            if tbp["ERR"] or (multiple_blocks and tbp["C"] < 2):
                continue
            g = int(a * g_rate) // (qm * nl * tbp["C"]) * qm * nl * tbp["C"]
            if not model_params.derive(decode_descriptor(0, bg2, a, g, qm=qm, nl=nl), self.lanes, 1)["ERR"]:
                return a, g
        raise AssertionError(f"no valid TB size for BG{2 if bg2 else 1} in {low}..{high}")

    def block_job(self, ring, bg2, zc, rate, name="block", **fields):
        """A single-block decode job at lifting size zc, with a random TB size of that size and G near rate."""
        a = self.rng.choice(sizes_at(bg2, zc, self.lanes))
        item = self.decode_job(ring, bg2, a, coded_length(a, rate, fields.get("qm", 2), fields.get("nl", 1)),
                               name=name, **fields)
        tbp = item.tbp
        assert not tbp["ERR"] and (tbp["ZC"], tbp["C"]) == (zc, 1), f"{item}: derived {tbp}"
        return item

    def split_job(self, ring, bg2, count, rate, name="split", **fields):
        """A decode job whose TB splits into count code blocks, with a random TB size and G near rate."""
        a = self.rng.choice(sizes_with_blocks(bg2, count, self.lanes))
        item = self.decode_job(ring, bg2, a, coded_length(a, rate, fields.get("qm", 2), fields.get("nl", 1)),
                               name=name, **fields)
        tbp = item.tbp
        assert not tbp["ERR"] and tbp["C"] == count, f"{item}: derived {tbp}"
        return item

    def zero_buffers(self, bg2, a, g, **fields):
        """HARQ buffers of zeros for a job of this size, so that its code blocks decode as with new data."""
        tbp = model_params.derive(decode_descriptor(0, bg2, a, g, **fields), self.lanes, 1)
        stride = model_params.harq_stride(tbp["NCB"])
        base = self.env.memory.allocate(tbp["C"] * stride)
        for r in range(tbp["C"]):
            self.env.memory.memory.write(base + r * stride, bytes(tbp["NCB"]))
            self.env.predictor.buffers[base + r * stride] = bytes(tbp["NCB"])
        return base

    async def run_and_wait(self, items):
        await self.env.run_jobs(items)
        await self.env.settle(items)
