"""Lookaside reset of one clock cycle"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nrv_model import decoder
from nrv_model import job as model_job
from nrv_model.graph import ROWS
from tb.top_env import (REG_CAPS, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STAT_CB_FAIL, REG_STAT_CBS,
                        REG_STAT_ERRORS, REG_STAT_ITERS, REG_STAT_JOBS, REG_VERSION, RING_CPL_HEAD, RING_CPL_HI,
                        RING_CPL_LO, RING_CPL_TAIL, RING_CTRL, RING_DESC_HI, RING_DESC_LO, RING_ERR_INFO,
                        RING_ERR_SLOT, RING_HEAD, RING_SIZE, RING_STATUS, RING_TAIL, ring_register)
from top_base import TopTest

DECODE_RING = 0
REG_DEC_STATUS = 0x018
REG_DEC_CTRL = 0x01C
DEC_CTRL_RESET = 0x3
ID_VALUE = 0x4E52564C
VERSION_VALUE = 0x00010300
TABLE_BASE = {1: 0x300, 2: 0x320}
OKAY = 0
CORRECTION_OFF = {1: False, 2: False}
HANDSHAKE_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                     "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_rready", "m_axi_bready")
RING_REGISTERS = {"DESC_LO": RING_DESC_LO, "DESC_HI": RING_DESC_HI, "SIZE": RING_SIZE, "HEAD": RING_HEAD,
                  "TAIL": RING_TAIL, "CPL_LO": RING_CPL_LO, "CPL_HI": RING_CPL_HI, "CPL_HEAD": RING_CPL_HEAD,
                  "CPL_TAIL": RING_CPL_TAIL, "CTRL": RING_CTRL, "STATUS": RING_STATUS, "ERR_SLOT": RING_ERR_SLOT,
                  "ERR_INFO": RING_ERR_INFO}


def table_words(tables):
    return [(TABLE_BASE[bg] + 4 * word, value) for bg in (1, 2)
            for word, value in enumerate(decoder.table_words(bg, tables[bg]))]


class ShortResetTest(TopTest):
    """Reset of exactly one clock edge, with the memory and register agents reset alongside the block."""

    register_pause = 0.0

    async def quiet_registers(self):
        """Stop the record service and let its last register access finish."""
        self.env.driver.stop_service()
        await ClockCycles(self.clk, 40)

    async def one_cycle_reset(self):
        """Hold rst_n low for one rising edge and return the handshake outputs seen high meanwhile."""
        dut = self.dut
        await RisingEdge(self.clk)
        dut.rst_n.value = 0
        await ReadOnly()
        problems = [f"{name} high in the cycle rst_n fell" for name in HANDSHAKE_OUTPUTS
                    if int(getattr(dut, name).value)]

        # Release after the one edge that samples rst_n low
        await RisingEdge(self.clk)
        dut.rst_n.value = 1
        await ReadOnly()
        problems += [f"{name} high after the edge that sampled rst_n low" for name in HANDSHAKE_OUTPUTS
                     if int(getattr(dut, name).value)]
        await RisingEdge(self.clk)
        self.env.scoreboard.reset()
        for problem in problems:
            self.logger.error(problem)
        assert not problems, f"{len(problems)} handshake outputs high around the reset, first: {problems[0]}"

    async def first_cycle_read(self, address, limit=16):
        """Present a read in the first cycle after reset and return its data and the cycles until ARREADY.

        The register agent clears its idle ARVALID at the edge that ends reset, so the address is driven a
        picosecond after that edge. The agent's read-data channel queues every beat it takes, so the beat of
        this read is dropped from that queue, or the agent's next read would return it.
        """
        dut = self.dut
        await Timer(1, "ps")
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        waited = None
        for cycle in range(limit):
            await ReadOnly()
            ready = int(dut.s_axil_arready.value)
            taken = int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value)
            data = int(dut.s_axil_rdata.value) if taken else None
            await RisingEdge(self.clk)
            if ready and waited is None:
                waited = cycle
                dut.s_axil_arvalid.value = 0
            if data is not None:
                await RisingEdge(self.clk)
                self.env.registers.master.read_if.r_channel.clear()
                return data, waited
        raise AssertionError(f"read of {address:#x} in the first cycle after reset got no data in {limit} cycles")

    async def check_reset_values(self, tables=True):
        """Every register of ring 0, the status, statistics and control registers and both tables at reset."""
        read = self.env.registers.read
        want = {f"ring 0 {name}": (ring_register(DECODE_RING, offset), 0) for name, offset in RING_REGISTERS.items()}
        want.update({"ID": (REG_ID, ID_VALUE), "VERSION": (REG_VERSION, VERSION_VALUE),
                     "IRQ_STATUS": (REG_IRQ_STATUS, 0), "IRQ_ENABLE": (REG_IRQ_ENABLE, 0),
                     "DEC_STATUS": (REG_DEC_STATUS, 1), "DEC_CTRL": (REG_DEC_CTRL, DEC_CTRL_RESET),
                     "STAT_JOBS": (REG_STAT_JOBS, 0), "STAT_CBS": (REG_STAT_CBS, 0),
                     "STAT_CB_FAIL": (REG_STAT_CB_FAIL, 0), "STAT_ITERS": (REG_STAT_ITERS, 0),
                     "STAT_ERRORS": (REG_STAT_ERRORS, 0)})
        if tables:
            want.update({f"table word {address:#x}": (address, 0) for address in
                         [TABLE_BASE[bg] + 4 * word for bg in (1, 2) for word in range(6)]})
        wrong = []
        for name, (address, value) in want.items():
            seen = await read(address)
            if seen != value:
                wrong.append(f"{name} reads {seen:#x}, expected {value:#x}")
        caps = await read(REG_CAPS)
        if caps & 0x1FF != self.lanes or caps >> 24 & 0xF != 8 or not caps >> 16 & 1:
            wrong.append(f"CAPS reads {caps:#x}")
        for problem in wrong:
            self.logger.error(problem)
        assert not wrong, f"{len(wrong)} registers not at their reset values, first: {wrong[0]}"
        self.logger.info("%d registers at their reset values after the reset", len(want) + 1)

    async def restart(self):
        """Configure ring 0 from scratch and start the record service again."""
        self.env.rings.clear()
        await self.env.configure_ring(DECODE_RING)
        self.env.driver.start_service()

    async def ring_counts(self):
        read = self.env.registers.read
        return {name: await read(ring_register(DECODE_RING, RING_REGISTERS[name])) & 0xFFFF
                for name in ("HEAD", "TAIL", "CPL_HEAD")}


@pyuvm.test()
class ShortResetAfterJobs(ShortResetTest):
    """A one-cycle reset after ring 0 completed two jobs returns every ring register to reset, and a job on the
    ring programmed again completes as the model says."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        items = [self.decode_job(DECODE_RING, 1, 256, 600, name=f"before{n}") for n in range(2)]
        await self.run_and_wait(items)
        counts = await self.ring_counts()
        self.logger.info("two jobs completed, ring 0 counts %s", counts)
        assert counts == {"HEAD": 2, "TAIL": 2, "CPL_HEAD": 2}, f"ring 0 counts {counts} after two jobs"

        # Reset for one cycle and read HEAD in the first cycle after it
        await self.quiet_registers()
        await self.one_cycle_reset()
        head, waited = await self.first_cycle_read(ring_register(DECODE_RING, RING_HEAD))
        self.logger.info("HEAD read in the first cycle after the reset: %#x, ARREADY after %s cycles", head, waited)
        assert head == 0, f"HEAD reads {head:#x} in the first cycle after the reset"
        await self.check_reset_values()

        # Program the ring again and run one job
        await self.restart()
        item = self.decode_job(DECODE_RING, 0, 1000, 2400, name="after")
        await self.run_and_wait([item])
        counts = await self.ring_counts()
        assert counts == {"HEAD": 1, "TAIL": 1, "CPL_HEAD": 1}, f"ring 0 counts {counts} after one job"
        self.logger.info("job after the reset completed as the model says, ring 0 counts %s", counts)


@pyuvm.test()
class ShortResetTables(ShortResetTest):
    """A one-cycle reset while the decode path holds jobs returns both offset tables and DEC_CTRL to reset, and
    a job whose result the old tables would change decodes as the model says with the reset values."""

    async def scenario(self):
        env = self.env

        # Write the twelve table words, all nonzero, and clear DEC_CTRL
        while True:
            tables = {bg: [self.rng.randint(-8, 7) for _ in range(ROWS[bg])] for bg in (1, 2)}
            words = table_words(tables)
            if all(value for _, value in words):
                break
        for address, value in words + [(REG_DEC_CTRL, 0)]:
            response = await env.registers.master.write(address, value.to_bytes(4, "little"))
            assert int(response.resp) == OKAY, f"write of {address:#x} while idle answered {int(response.resp)}"
        seen = [await env.registers.read(address) for address, _ in words]
        assert seen == [value for _, value in words], f"tables read {[hex(v) for v in seen]}"
        self.logger.info("twelve table words written: %s", [hex(value) for _, value in words])

        # Post long jobs predicted with those tables, and wait until the first one's soft bits were read
        await env.configure_ring(DECODE_RING)
        items = [self.block_job(DECODE_RING, 0, 64, 0.5, name=f"cut{n}", et_en=0, max_iter=16) for n in range(3)]
        for item in items:
            item.expected = model_job.decode_job(item.desc, np.frombuffer(item.data, dtype=np.uint8), None,
                                                 lanes=self.lanes, tables=tables, corrections=CORRECTION_OFF)
        await env.run_jobs(items[:2])
        last_byte = items[0].desc["in_addr"] + len(items[0].data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 20)
        await ClockCycles(self.clk, 600)
        await self.quiet_registers()
        idle = await env.registers.read(REG_DEC_STATUS) & 1
        assert not idle, "DEC_STATUS shows the decode path idle with two jobs posted"

        # Post the third job and reset while its reads are in flight
        await env.run_jobs(items[2:])
        for _ in range(2000):
            reads, writes = env.memory.model.in_flight()
            if reads:
                break
            await RisingEdge(self.clk)
        self.logger.info("before the reset: %d jobs completed, DEC_STATUS idle %d, %d reads and %d writes in flight",
                         sum(item.completed for item in items), idle, reads, writes)
        assert reads, "no read in flight after the third job was posted"

        # Reset for one cycle, read a table word in the first cycle after it, then every register
        await self.one_cycle_reset()
        word, waited = await self.first_cycle_read(TABLE_BASE[1])
        self.logger.info("OFFSET_BG1_0 read in the first cycle after the reset: %#x, ARREADY after %s cycles", word,
                         waited)
        assert word == 0, f"OFFSET_BG1_0 reads {word:#x} in the first cycle after the reset"
        await self.check_reset_values()

        # Decode a job whose result depends on the tables, predicted with the reset values
        await self.restart()
        for _ in range(30):
            item = self.block_job(DECODE_RING, 0, 64, 0.6, name="after", sigma=self.rng.uniform(9.0, 14.0))
            old = model_job.decode_job(item.desc, np.frombuffer(item.data, dtype=np.uint8), None, lanes=self.lanes,
                                       tables=tables, corrections=CORRECTION_OFF)
            if (old["record"], old["output"]) != (item.expected["record"], item.expected["output"]):
                break
        else:
            raise AssertionError("no job in 30 tries whose result depends on the tables")
        await self.run_and_wait([item])
        self.logger.info("job after the reset decoded as the model says with the tables at zero, %d iterations",
                         item.result["iter_max"])
