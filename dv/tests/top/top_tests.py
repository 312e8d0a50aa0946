"""Lookaside top tests at a reduced lane count"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nrv_model import job as model_job
from tb.axi_mem import DECERR, SLVERR
from tb.top_env import (CTRL_ABORT, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STAT_ERRORS, REG_STAT_JOBS,
                        RING_CPL_HEAD, RING_CTRL, RING_ERR_INFO, RING_ERR_SLOT, RING_TAIL, STATE_ERROR, STATE_STOPPED,
                        ring_register)
from tb.top_jobs import PH_HARQ_RD, ST_ABORTED, ST_OK, ST_PARAM_ERR, ST_RD_ERR, noisy_llrs, py3gpp_encode
from top_base import TopTest

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 1, 4


@pyuvm.test()
class EncodeThenDecode(TopTest):
    """Encode a BG2 TB, check it against py3gpp, then decode it after adding noise."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(ENCODE_RING, encode=True)
        await env.configure_ring(DECODE_RING)

        # Encode and compare with py3gpp
        encode = self.encode_job(ENCODE_RING, 1, 256, 600)
        await self.run_and_wait([encode])
        output = env.memory.memory.read(encode.desc["out_addr"], 75)
        reference = py3gpp_encode(encode.desc, encode.data)
        assert output == reference, "encoded TB differs from py3gpp"
        self.logger.info("encode: Zc %d, %d coded bits equal py3gpp", encode.tbp["ZC"], encode.desc["G"])

        # Decode the coded bits with noise at two LLR shifts
        bits = np.unpackbits(np.frombuffer(output, dtype=np.uint8))[:600]
        for shift in (0, 3):
            item = self.decode_job(DECODE_RING, 1, 256, 600, tb=encode.data, shift=shift)
            item.data = noisy_llrs(self.rng, bits, 24.0, 10.0)
            env.memory.memory.write(item.desc["in_addr"], item.data)
            env.predictor.predict_decode(item)
            await self.run_and_wait([item])
            record = item.result
            assert record["tb_crc_ok"] and model_job.bytes_to_bits(item.expected["output"], 256).tolist() == \
                model_job.bytes_to_bits(encode.data, 256).tolist(), "decoded TB is not the encoded one"
            self.logger.info("decode shift %d: TB CRC ok after %d iterations", shift, record["iter_max"])


@pyuvm.test()
class HarqRetransmission(TopTest):
    """Two HARQ processes, each with a second redundancy version combined into the first."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        a, g = 256, 360

        # Combine rv 2 and rv 0 into a full buffer
        tb = self.tb_bytes(a)
        first = self.decode_job(DECODE_RING, 1, a, g, tb=tb, sigma=22.0, harq_en=1, new_data=1, rv=0)
        await self.run_and_wait([first])
        harq = first.desc["harq_addr"]
        for rv in (2, 0):
            item = self.decode_job(DECODE_RING, 1, a, g, tb=tb, sigma=22.0, harq_en=1, new_data=0, rv=rv,
                                   harq_addr=harq)
            await self.run_and_wait([item])
            self.logger.info("rv %d: HARQ buffer equals the model, %d iterations, TB CRC %d", rv,
                             item.result["iter_max"], item.result["tb_crc_ok"])

        # Wrap rv 3 around a limited Ncb, onto a buffer of random earlier LLRs
        tb = self.tb_bytes(a)
        limited = dict(lbrm_en=1, tbs_lbrm=200, harq_en=1)
        item = self.decode_job(DECODE_RING, 1, a, 500, tb=tb, rv=3, new_data=0, **limited)
        self.logger.info("limited buffer: Ncb %d of N %d, k0 %d", item.tbp["NCB"], item.tbp["N"], item.tbp["K0"])
        await self.run_and_wait([item])
        item = self.decode_job(DECODE_RING, 1, a, 500, tb=tb, rv=1, new_data=0, harq_addr=item.desc["harq_addr"],
                               **limited)
        await self.run_and_wait([item])


@pyuvm.test()
class RandomTraffic(TopTest):
    """Random decode and encode jobs on three rings under heavy memory latency and backpressure."""

    seed = 4
    watchdog_cycles = 400_000
    memory_latency = ((1, 120), (1, 120))
    memory_ready = 0.5
    register_pause = 0.5

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING, priority=2)
        await env.configure_ring(SECOND_RING, priority=2)
        await env.configure_ring(ENCODE_RING, encode=True)
        batches = {DECODE_RING: [], SECOND_RING: [], ENCODE_RING: []}
        for number in range(36):
            ring = self.rng.choice(list(batches))
            bg2 = self.rng.random() < 0.5
            qm = self.rng.choice((1, 2, 4, 6, 8))
            nl = self.rng.choice((1, 1, 2, 4))
            a, g = self.valid_size(bg2, 24, 1400 if bg2 else 1300, self.rng.uniform(1.3, 3.0), qm, nl=nl)
            if ring == ENCODE_RING:
                item = self.encode_job(ring, bg2, a, g, qm=qm, nl=nl, rv=self.rng.randrange(4))
            else:
                item = self.decode_job(ring, bg2, a, g, qm=qm, nl=nl, rv=self.rng.randrange(4),
                                       sigma=self.rng.uniform(6.0, 20.0), harq_en=int(self.rng.random() < 0.5),
                                       et_en=int(self.rng.random() < 0.7), max_iter=self.rng.randint(2, 10),
                                       shift=self.rng.randrange(8), offset=self.rng.randrange(3),
                                       name=f"random{number}")
            batches[ring].append(item)

        # Post every ring at once and let the memory stall them all
        tasks = [cocotb.start_soon(self.post_slowly(items)) for items in batches.values()]
        for task in tasks:
            await task
        items = [item for items in batches.values() for item in items]
        await env.settle(items)

        # Read the counters once CPL_HEAD covers every record, because a job counts only after its B response
        for ring in env.rings.values():
            while await env.registers.read(ring_register(ring.number, RING_CPL_HEAD)) & 0xFFFF != ring.head & 0xFFFF:
                await ClockCycles(self.clk, 1)
        jobs = await env.registers.read(REG_STAT_JOBS)
        errors = await env.registers.read(REG_STAT_ERRORS)
        if (jobs, errors) != (len(items), 0):
            env.scoreboard.fail(f"STAT_JOBS {jobs} and STAT_ERRORS {errors} after {len(items)} good jobs")
        self.logger.info("random traffic: %d jobs completed in order", len(items))

    async def post_slowly(self, items):
        for item in items:
            await self.env.driver.post(item)
            await ClockCycles(self.clk, self.rng.randrange(1, 400))


@pyuvm.test()
class ParameterErrorBehindLongJob(TopTest):
    """A parameter-error job completes after the long job ahead of it on the same ring."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        long_job = self.decode_job(DECODE_RING, 0, 1000, 3000, et_en=0, max_iter=12, name="long")
        bad = self.decode_job(DECODE_RING, 1, 20, 600, name="bad-A", allowed={ST_PARAM_ERR: 0})
        qm = self.decode_job(DECODE_RING, 1, 256, 600, qm=3, name="bad-Qm", allowed={ST_PARAM_ERR: 0})
        good = self.decode_job(DECODE_RING, 1, 256, 600, name="good")
        await self.run_and_wait([long_job, bad, qm, good])
        assert long_job.result_cycle < bad.result_cycle < qm.result_cycle < good.result_cycle
        self.logger.info("parameter errors completed %d cycles after the long job",
                         bad.result_cycle - long_job.result_cycle)


@pyuvm.test()
class HarqFetchError(TopTest):
    """An error on a HARQ fetch fails that job only, and the next job on the ring completes."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        failing = self.decode_job(DECODE_RING, 1, 256, 600, harq_en=1, new_data=0, name="harq-error",
                                  allowed={ST_RD_ERR: PH_HARQ_RD})
        tbp = failing.tbp
        harq = failing.desc["harq_addr"]
        env.memory.model.add_error(harq, harq + tbp["NCB"], SLVERR, writes=False)
        following = self.decode_job(DECODE_RING, 1, 256, 600, harq_en=1, new_data=0, name="next")
        plain = self.decode_job(DECODE_RING, 0, 800, 2000, name="plain")
        await self.run_and_wait([failing, following, plain])
        self.logger.info("HARQ fetch error reported with phase %d, next jobs ok", failing.result["phase"])


@pyuvm.test()
class AbortWhileDecoding(TopTest):
    """Abort a ring while its TB is in a decoder core, then enable it again for a good job."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        long_job = self.decode_job(DECODE_RING, 0, 1000, 3000, et_en=0, max_iter=31, name="long",
                                   allowed={ST_ABORTED: 0})
        behind = self.decode_job(DECODE_RING, 1, 256, 600, name="behind", allowed={ST_ABORTED: 0, ST_OK: 0})
        await env.run_jobs([long_job, behind])

        # Wait until the soft bits have been read, so that the code block is decoding
        last_byte = long_job.desc["in_addr"] + len(long_job.data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 50)
        await ClockCycles(self.clk, 600)
        self.logger.info("abort ring %d", DECODE_RING)
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), CTRL_ABORT)
        await env.settle([long_job])
        status = await env.ring_status(DECODE_RING)
        while status & 0x10:
            status = await env.ring_status(DECODE_RING)
        assert status & 3 == STATE_STOPPED, f"ring state {status & 3} after abort"
        self.logger.info("aborted job completed in order, ring stopped")

        # Enable the ring again and run a good job
        await env.enable_ring(DECODE_RING)
        good = self.decode_job(DECODE_RING, 1, 256, 600, name="after-abort")
        await env.run_jobs([good])
        await env.settle([behind, good])
        self.logger.info("job behind the aborted one completed with status %d", behind.result["status"])


@pyuvm.test()
class CompletionWriteError(TopTest):
    """A record write fails with a second job in flight; re-enabling writes both records, no job runs twice."""

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(DECODE_RING)
        first = self.decode_job(DECODE_RING, 1, 256, 600, harq_en=1, new_data=0, name="first")
        second = self.decode_job(DECODE_RING, 0, 1000, 3000, et_en=0, max_iter=10, harq_en=1, new_data=0,
                                 name="second")
        slot = ring.cpl_address(ring.head)
        error = env.memory.model.add_error(slot, slot + 64, DECERR, reads=False, count=1)
        await env.run_jobs([first, second])
        while not error.hits:
            await ClockCycles(self.clk, 20)
        self.logger.info("record write of index %d failed", first.index)

        # Wait for the error state and post a third job that must wait
        status = await env.ring_status(DECODE_RING)
        while status & 3 != STATE_ERROR:
            status = await env.ring_status(DECODE_RING)
        assert status >> 8 & 0xF == 2, f"error cause {status >> 8 & 0xF}"
        err_slot = await env.registers.read(ring_register(DECODE_RING, RING_ERR_SLOT))
        err_info = await env.registers.read(ring_register(DECODE_RING, RING_ERR_INFO))
        if err_slot & 0xFFFF != first.index:
            env.scoreboard.fail(f"ERR_SLOT reads {err_slot:#x}, expected {first.index}")
        # ERR_INFO gives the response of the failed record write
        if err_info & 3 != 3:
            env.scoreboard.fail(f"ERR_INFO reads {err_info & 3} after a DECERR on the record write, expected 3")
        third = self.decode_job(DECODE_RING, 1, 256, 600, name="third")
        await env.run_jobs([third])
        await ClockCycles(self.clk, 6000)
        tail = await env.registers.read(ring_register(DECODE_RING, RING_TAIL))
        assert tail & 0xFFFF == third.index, f"TAIL {tail} moved in the error state"
        assert not (first.completed or second.completed or third.completed), "record written in the error state"
        assert DECODE_RING in env.driver.error_irqs, "no error interrupt for the ring"

        # Enable again so that the held records land in order and fetching resumes at the third job
        await env.enable_ring(DECODE_RING)
        await env.settle([first, second, third])
        fetches = [addr for _, addr, _, _ in env.memory.model.read_log
                   if ring.desc_base <= addr < ring.desc_base + 64 * ring.size]
        for item in (first, second, third):
            count = sum(addr <= ring.desc_address(item.index) < addr + 64 for addr in fetches)
            assert count == 1, f"{item} descriptor fetched {count} times"
        self.logger.info("records written after re-enable, descriptors fetched once each")


@pyuvm.test()
class ResetInTraffic(TopTest):
    """Reset with jobs in flight, a register access in the first cycle after reset, then a good job."""

    register_pause = 0.0

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(ENCODE_RING, encode=True)
        jobs = [self.decode_job(DECODE_RING, 0, 1000, 3000, et_en=0, max_iter=8, name="cut"),
                self.encode_job(ENCODE_RING, 0, 1200, 4000, name="cut-encode")]
        await env.run_jobs(jobs)
        await ClockCycles(self.clk, 1500)

        # Reset with the memory and register agents
        self.logger.info("reset in traffic")
        env.driver.stop_service()
        self.dut.rst_n.value = 0
        await ClockCycles(self.clk, 1)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                     "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_rready", "m_axi_bready"):
            assert not getattr(self.dut, name).value, f"{name} high during reset"
        await ClockCycles(self.clk, 6)
        self.dut.rst_n.value = 1
        await RisingEdge(self.clk)
        env.scoreboard.reset()

        # Access the register port in the first cycle after reset
        await self.first_cycle_read(REG_ID, 0x4E52564C)
        await self.pulse_reset()
        await self.first_cycle_write(REG_IRQ_ENABLE, 0x0101)
        await self.first_cycle_read(REG_IRQ_ENABLE, 0x0101)
        await self.pulse_reset()
        await self.first_cycle_read(ring_register(DECODE_RING, RING_CPL_HEAD), 0)
        await self.first_cycle_read(REG_IRQ_STATUS, 0)
        await self.pulse_reset()

        # Configure from scratch and run good jobs
        env.rings.clear()
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(ENCODE_RING, encode=True)
        env.driver.start_service()
        items = [self.decode_job(DECODE_RING, 1, 256, 600, name="after-reset"),
                 self.encode_job(ENCODE_RING, 1, 256, 600, name="encode-after-reset")]
        await self.run_and_wait(items)

    async def pulse_reset(self):
        self.dut.rst_n.value = 0
        await ClockCycles(self.clk, 3)
        self.dut.rst_n.value = 1
        await RisingEdge(self.clk)

    async def handshake(self, valid, ready, limit=8):
        """Hold valid until ready is seen and return the cycles it took."""
        for cycles in range(limit):
            await ReadOnly()
            if ready.value:
                await RisingEdge(self.clk)
                valid.value = 0
                return cycles
            await RisingEdge(self.clk)
        raise AssertionError(f"{ready._name} not given within {limit} cycles after reset")

    async def response(self, valid, limit=16):
        for _ in range(limit):
            await ReadOnly()
            if valid.value:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"no {valid._name} after reset")

    async def first_cycle_read(self, address, expected):
        """Drive a read in the first cycle after reset and check its data.

        The register agent keeps RREADY high, and its idle sources clear their VALID at the edge that ends
        reset, so the address is driven a picosecond after that edge.
        """
        dut = self.dut
        await Timer(1, "ps")
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        cycles = await self.handshake(dut.s_axil_arvalid, dut.s_axil_arready)
        await self.response(dut.s_axil_rvalid)
        value = int(dut.s_axil_rdata.value)
        assert value == expected, f"register {address:#x} reads {value:#x}, expected {expected:#x}"
        await RisingEdge(self.clk)
        self.logger.info("read of %#x accepted after %d wait cycles, data %#x", address, cycles, value)

    async def first_cycle_write(self, address, value):
        """Drive a write in the first cycle after reset and wait for its response."""
        dut = self.dut
        await Timer(1, "ps")
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        aw_task = cocotb.start_soon(self.handshake(dut.s_axil_awvalid, dut.s_axil_awready))
        w_cycles = await self.handshake(dut.s_axil_wvalid, dut.s_axil_wready)
        aw_cycles = await aw_task
        await self.response(dut.s_axil_bvalid)
        await RisingEdge(self.clk)
        self.logger.info("write of %#x accepted after %d and %d wait cycles", address, aw_cycles, w_cycles)
