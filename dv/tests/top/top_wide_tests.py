"""Lookaside top tests at the full lane count"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from tb.top_env import CTRL_ABORT, RING_CTRL, STATE_STOPPED, ring_register
from tb.top_jobs import ST_ABORTED, noisy_llrs, py3gpp_encode
from top_base import TopTest
from top_cover_tests import MAX_BURSTS, WRITE_CLIENTS, CoverTest

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 1, 4
BG1, BG2 = 0, 1
TARGET_BITS_PER_CYCLE = 4.0


@pyuvm.test()
class EncodeThenDecodeZc384(TopTest):
    """Encode a BG1 TB at Zc 384, check it against py3gpp, then decode it after adding noise."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(ENCODE_RING, encode=True)
        await env.configure_ring(DECODE_RING)
        a, g = 8424, 12672
        encode = self.encode_job(ENCODE_RING, BG1, a, g)
        assert encode.tbp["ZC"] == 384 and encode.tbp["C"] == 1
        await self.run_and_wait([encode])
        output = env.memory.memory.read(encode.desc["out_addr"], g // 8)
        assert output == py3gpp_encode(encode.desc, encode.data), "encoded TB differs from py3gpp"
        self.logger.info("encode: BG1 Zc 384, %d coded bits equal py3gpp", g)

        # Decode the block's own output with noise
        item = self.decode_job(DECODE_RING, BG1, a, g, tb=encode.data)
        bits = np.unpackbits(np.frombuffer(output, dtype=np.uint8))[:g]
        item.data = noisy_llrs(self.rng, bits, 24.0, 11.0)
        env.memory.memory.write(item.desc["in_addr"], item.data)
        env.predictor.predict_decode(item)
        await self.run_and_wait([item])
        assert item.result["tb_crc_ok"], "TB CRC failed at Zc 384"
        self.logger.info("decode: TB CRC ok after %d iterations", item.result["iter_max"])


@pyuvm.test()
class BackToBackMultiBlock(TopTest):
    """Several multi-block decode jobs on two rings, spread over both cores, completing in order."""

    seed = 2

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(SECOND_RING)
        items = []
        for number in range(6):
            ring = (DECODE_RING, SECOND_RING)[number % 2]
            bg2 = number % 3 != 2
            a, g = self.valid_size(bg2, 4000 if bg2 else 8500, 11000 if bg2 else 20000, 1.5,
                                   multiple_blocks=True)
            pool = dict(pool_en=1, max_iter=4, iter_cap=12, sigma=(4.0, 14.0)) if number in (3, 4) else {}
            item = self.decode_job(ring, bg2, a, g, name=f"multi{number}", harq_en=number % 2, **pool)
            self.logger.info("%s: BG%d A %d, C %d, Zc %d", item.get_name(), 2 if bg2 else 1, a, item.tbp["C"],
                             item.tbp["ZC"])
            items.append(item)
        await self.run_and_wait(items)
        for item in items:
            result = item.result
            self.logger.info("%s: iterations %d to %d, %d blocks failed, TB CRC %d", item.get_name(),
                             result["iter_min"], result["iter_max"], result["fail_count"], result["tb_crc_ok"])
        blocks = sum(item.result["C"] for item in items)
        self.logger.info("%d jobs with %d code blocks completed once each, in order per ring", len(items), blocks)


@pyuvm.test()
class Throughput(TopTest):
    """Both cores fed back to back with BG1 Zc 384, 8 iterations, no early termination, HARQ on."""

    seed = 3
    memory_latency = ((20, 20), (20, 20))
    memory_ready = 1.0
    register_pause = 0.0
    watchdog_cycles = 600_000
    memory_name = "memory of 20 cycles"
    jobs = 18

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING, size_log2=4)
        await env.configure_ring(SECOND_RING, size_log2=4)
        a, g = 8424, 12672
        items = []
        for number in range(self.jobs):
            ring = (DECODE_RING, SECOND_RING)[number % 2]
            items.append(self.decode_job(ring, BG1, a, g, name=f"rate{number}", et_en=0, max_iter=8, harq_en=1,
                                         new_data=0, sigma=11.0))
        start = env.memory.model.cycle
        await self.run_and_wait(items)
        done = sorted(item.result_cycle for item in items)
        total = done[-1] - start
        blocks = sum(item.result["C"] for item in items)

        # Measure from the first pair of records to leave out the pipeline fill
        steady_bits = a * (len(items) - 2)
        steady = steady_bits / (done[-1] - done[1])
        self.logger.info("throughput, %s: %d code blocks in %d cycles, %.0f cycles per code block",
                         self.memory_name, blocks, total, total / blocks)
        self.logger.info("throughput, %s: %.2f decoded bits per cycle over all jobs, %.2f over the last %d jobs "
                         "(%.2f Gb/s at 450 MHz), target %.1f", self.memory_name, a * len(items) / total, steady,
                         len(items) - 2, steady * 0.45, TARGET_BITS_PER_CYCLE)
        assert steady >= TARGET_BITS_PER_CYCLE, \
            f"{steady:.2f} decoded bits per cycle in steady state, target {TARGET_BITS_PER_CYCLE}"


@pyuvm.test()
class ThroughputDdr(Throughput):
    """The same jobs on a memory with DDR-like read latency and the backpressure of the other top tests."""

    seed = 6
    memory_latency = ((100, 200), (4, 40))
    memory_ready = 0.8
    memory_name = "DDR-like memory"


@pyuvm.test()
class ClientWrites(CoverTest):
    """Hold the write responses of one client at a time until its bursts alone fill the engine's 16 writes."""

    seed = 24
    watchdog_cycles = 400_000
    memory_latency = ((4, 20), (4, 20))
    memory_ready = 1.0
    register_pause = 0.0

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(ENCODE_RING, encode=True)

        # One HARQ write-back of Ncb = 25,344 bytes takes 25 bursts
        harq = [self.decode_job(DECODE_RING, BG1, 8424, 12672, name="harq-writes", harq_en=1, new_data=1)]
        await self.hold_client(0, harq, 2500)

        # Reassembly writes the output of a job while the one ahead waits for its responses in the completion
        # stage, so two TBs of over 8 KB (nine bursts each) are needed
        a, g = self.valid_size(False, 66_000, 70_000, 1.5, multiple_blocks=True)
        outputs = [self.decode_job(DECODE_RING, BG1, a, g, name=f"tb-writes{n}", sigma=6.0) for n in range(2)]
        self.logger.info("decoded-TB jobs: A %d, G %d, C %d", a, g, outputs[0].tbp["C"])
        await self.hold_client(1, outputs, 11_000)

        # Six times Ncb of coded bits, 19,008 bytes from one encode job
        coded = [self.encode_job(ENCODE_RING, BG1, 8424, 6 * 25344, name="coded-writes")]
        await self.hold_client(2, coded, 4000)

    async def hold_client(self, client, items, cycles):
        memory = self.memory
        memory.reset_peaks()
        memory.write_latency_of[client] = (cycles, cycles)
        await self.run_and_wait(items)
        del memory.write_latency_of[client]
        name = WRITE_CLIENTS[client]
        self.log_peaks(f"{name} responses held for {cycles} cycles")
        assert memory.most_writes[client] == MAX_BURSTS, \
            f"{name}: at most {memory.most_writes[client]} write bursts in flight, the engine allows {MAX_BURSTS}"


@pyuvm.test()
class AbortOnBothCores(TopTest):
    """Abort a ring while the two code blocks of its TB are decoding on both cores."""

    seed = 5

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        long_job = self.decode_job(DECODE_RING, BG1, 9192, 14000, et_en=0, max_iter=25, name="split",
                                   allowed={ST_ABORTED: 0})
        assert long_job.tbp["C"] == 2
        await env.run_jobs([long_job])

        # Abort once both code blocks have been read and the second has had time to start
        last_byte = long_job.desc["in_addr"] + len(long_job.data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 50)
        await ClockCycles(self.clk, 1500)
        self.logger.info("abort ring %d with both code blocks decoding", DECODE_RING)
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), CTRL_ABORT)
        await env.settle([long_job])
        status = await env.ring_status(DECODE_RING)
        while status & 0x10:
            status = await env.ring_status(DECODE_RING)
        assert status & 3 == STATE_STOPPED, f"ring state {status & 3} after abort"

        # Enable the ring again and run a good multi-block job
        await env.enable_ring(DECODE_RING)
        good = self.decode_job(DECODE_RING, BG1, 9192, 14000, name="after-abort")
        await self.run_and_wait([good])
        self.logger.info("abort on both cores completed in order, next job ok")
