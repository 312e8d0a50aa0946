"""Lookaside min1 correction tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model import job as model_job
from tb.top_env import RING_CTRL, RING_TAIL, ring_register
from top_base import TopTest

DECODE_RING, SECOND_RING = 1, 6
REG_DEC_STATUS = 0x018
REG_DEC_CTRL = 0x01C
CTRL_RESET = 0x3
OKAY, SLVERR = 0, 2
STATUS_IN_FLIGHT = 1 << 4


def corrections(value):
    return {1: bool(value & 1), 2: bool(value >> 1 & 1)}


def setting_text(value):
    return ", ".join(f"BG{bg} {'on' if on else 'off'}" for bg, on in corrections(value).items())


def difference(first, second):
    """What the other setting changes in a job's model result: iterations, hard decisions or CRC results."""
    kinds = []
    if any(first["record"][name] != second["record"][name] for name in ("iter_sum", "iter_min", "iter_max")):
        kinds.append("iterations")
    if first["output"] != second["output"]:
        kinds.append("hard decisions")
    if any(first["record"][name] != second["record"][name] for name in ("tb_crc_ok", "fail_count", "fail_map")):
        kinds.append("CRC results")
    return kinds


class CorrectionTest(TopTest):
    """DEC_CTRL access and decode jobs predicted with the correction setting in place."""

    register_pause = 0.0
    watchdog_cycles = 300_000

    def build_phase(self):
        super().build_phase()
        self.setting = CTRL_RESET
        self.sensitive = {}

    async def dec_idle(self):
        return await self.env.registers.read(REG_DEC_STATUS) & 1

    async def wait_idle(self, limit=4000):
        for _ in range(limit):
            if await self.dec_idle():
                return
            await ClockCycles(self.clk, 10)
        raise AssertionError("DEC_STATUS never showed the decode path idle")

    async def check_ctrl(self, when):
        value = await self.env.registers.read(REG_DEC_CTRL) & 0x3
        if value != self.setting:
            self.env.scoreboard.fail(f"{when}: DEC_CTRL reads {value:#x}, expected {self.setting:#x}")

    async def write_ctrl(self, value, resp, when):
        """Write DEC_CTRL, check the response and the value read back, and keep the model's setting in step."""
        response = await self.env.registers.master.write(REG_DEC_CTRL, int(value).to_bytes(4, "little"))
        if int(response.resp) != resp:
            self.env.scoreboard.fail(f"{when}: DEC_CTRL write of {value:#x} answered {int(response.resp)}, "
                                     f"expected {resp}")
        if resp == OKAY:
            self.setting = value
        await self.check_ctrl(when)
        self.logger.info("%s: DEC_CTRL write of %#x answered %d, in place: %s", when, value, int(response.resp),
                         setting_text(self.setting))

    async def set_while_idle(self, value, when):
        assert await self.dec_idle(), f"{when}: DEC_STATUS busy before the DEC_CTRL write"
        await self.write_ctrl(value, OKAY, when)

    async def stop_ring(self, ring):
        await self.env.registers.write(ring_register(ring, RING_CTRL), 0)
        await self.wait_idle()

    def predict(self, item, value):
        soft = np.frombuffer(item.data, dtype=np.uint8)
        return model_job.decode_job(item.desc, soft, item.harq_in, lanes=self.lanes, tables=None,
                                    corrections=corrections(value))

    def corr_job(self, ring, bg2, value, name, size=(200, 1200), sigma=(13.0, 21.0), attempts=40, **fields):
        """A decode job predicted with the setting value, whose result changes when its graph's bit is flipped."""
        flipped = value ^ (2 if bg2 else 1)
        for _ in range(attempts):
            a, g = self.valid_size(bg2, *size, g_rate=self.rng.uniform(1.4, 2.6))
            item = self.decode_job(ring, bg2, a, g, sigma=self.rng.uniform(*sigma), name=name, **fields)
            item.expected = self.predict(item, value)
            kinds = difference(item.expected, self.predict(item, flipped))
            if kinds:
                key = (value, 2 if bg2 else 1)
                self.sensitive[key] = self.sensitive.get(key, 0) + 1
                self.logger.info("%s: BG%d, A %d, G %d, offset %d, %d iterations at most, the other setting "
                                 "changes its %s", name, 2 if bg2 else 1, a, g, item.desc["offset"],
                                 item.desc["max_iter"], " and ".join(kinds))
                return item
        raise AssertionError(f"{name}: no job in {attempts} tries whose result depends on the correction")

    def batch(self, ring, value, label, graphs=(0, 1, 1, 0), **fields):
        """Jobs of both graphs with varied controls, each one sensitive to the correction of its graph."""
        items = []
        for number, bg2 in enumerate(graphs):
            controls = dict(offset=self.rng.randint(0, 3), max_iter=self.rng.randint(4, 12),
                            et_en=int(number != 2), shift=self.rng.choice((0, 1, 1, 2)))
            if number == 2:
                # Run to the maximum, where only the hard decisions can show the setting, so it needs more noise
                controls.update(sigma=(20.0, 28.0))
            if number == 1:
                controls.update(harq_en=1, new_data=1)
            if number == 3:
                # Combine onto a buffer of random earlier LLRs, which the predictor writes before the post
                controls.update(harq_en=1, new_data=0, rv=2)
            controls.update(fields)
            items.append(self.corr_job(ring, bg2, value, f"{label}{number}", **controls))
        return items

    def compared(self, when, items):
        self.logger.info("%s: %d jobs compared with the model, %d scoreboard failures so far", when, len(items),
                         len(self.env.scoreboard.failures))

    def check_sensitive(self, values):
        missing = [(value, bg) for value in values for bg in (1, 2) if not self.sensitive.get((value, bg))]
        assert not missing, f"no job sensitive to the correction for {missing}"


@pyuvm.test()
class CorrectionSettings(CorrectionTest):
    """Jobs of both graphs under every DEC_CTRL setting, each written while the decode path is idle."""

    async def scenario(self):
        env = self.env

        # Check reset values
        assert await self.dec_idle(), "DEC_STATUS busy after reset"
        await self.check_ctrl("after reset")

        # Decode with the correction on after reset
        await env.configure_ring(DECODE_RING)
        items = self.batch(DECODE_RING, self.setting, "reset")
        await self.run_and_wait(items)
        self.compared(setting_text(self.setting), items)

        # Switch both graphs off, then each alone
        for value in (0x0, 0x1, 0x2):
            await self.stop_ring(DECODE_RING)
            await self.set_while_idle(value, "ring stopped")
            await env.enable_ring(DECODE_RING)
            items = self.batch(DECODE_RING, value, f"ctrl{value}-")
            await self.run_and_wait(items)
            self.compared(setting_text(value), items)

        # Post to the stopped ring, write DEC_CTRL, and decode with it once the ring is enabled
        await self.stop_ring(DECODE_RING)
        items = self.batch(DECODE_RING, CTRL_RESET, "posted-stopped", graphs=(1, 0))
        for item in items:
            await env.driver.post(item)
        assert await self.dec_idle(), "DEC_STATUS busy with descriptors posted to a stopped ring"
        await self.set_while_idle(CTRL_RESET, "descriptors posted to the stopped ring")
        await env.enable_ring(DECODE_RING)
        await env.settle(items)
        self.compared("descriptors posted before the DEC_CTRL write, ring enabled after it", items)

        self.check_sensitive((0x0, 0x1, 0x2, 0x3))
        counts = sorted(self.sensitive.items())
        self.logger.info("jobs sensitive to the correction, by setting and graph: %s",
                         ", ".join(f"{value:#x} BG{bg} {count}" for (value, bg), count in counts))
        await env.scoreboard.check_counters()


@pyuvm.test()
class CorrectionWriteRefused(CorrectionTest):
    """A DEC_CTRL write while the decode path holds a job is refused and changes no result."""

    async def scenario(self):
        env = self.env
        await self.set_while_idle(0x2, "before the jobs")
        await env.configure_ring(SECOND_RING)

        # Refuse a write with the ring running and empty
        await self.write_ctrl(0x1, SLVERR, "ring running, no job")

        # Post long jobs of both graphs, each sensitive to the bit of its graph
        items = []
        for number, bg2 in enumerate((0, 1, 1, 0)):
            items.append(self.corr_job(SECOND_RING, bg2, self.setting, f"long{number}", sigma=(18.0, 26.0), et_en=1,
                                       max_iter=self.rng.randint(18, 31), offset=self.rng.randint(0, 3)))
        await env.run_jobs(items)
        last_byte = items[1].desc["in_addr"] + len(items[1].data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 20)
        await ClockCycles(self.clk, 200)
        assert not all(item.completed for item in items[:2]), "the first jobs completed before the write"

        # Write while the cores decode, then with every descriptor taken, the ring stopped and jobs in flight
        assert not await self.dec_idle(), "DEC_STATUS idle while jobs decode"
        await self.write_ctrl(0x1, SLVERR, "cores decoding")
        await self.write_ctrl(0x0, SLVERR, "cores decoding")
        while await env.registers.read(ring_register(SECOND_RING, RING_TAIL)) & 0xFFFF != len(items):
            await ClockCycles(self.clk, 20)
        await env.registers.write(ring_register(SECOND_RING, RING_CTRL), 0)
        assert await env.ring_status(SECOND_RING) & STATUS_IN_FLIGHT, "no job in flight after the ring stopped"
        await self.write_ctrl(0x3, SLVERR, "ring stopped, jobs in flight")
        await env.settle(items)
        self.compared(f"DEC_CTRL {self.setting:#x} after the refused writes", items)

        # Write once the last record is out and decode with the new setting
        await self.wait_idle()
        await self.set_while_idle(0x1, "after the jobs")
        await env.enable_ring(SECOND_RING)
        after = self.batch(SECOND_RING, self.setting, "after", graphs=(1, 0))
        await self.run_and_wait(after)
        self.compared(setting_text(self.setting), after)
        self.check_sensitive((0x1, 0x2))
