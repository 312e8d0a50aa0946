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

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 1, 4
BG1, BG2 = 0, 1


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

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(SECOND_RING)
        a, g = 8424, 12672
        items = []
        for number in range(6):
            ring = (DECODE_RING, SECOND_RING)[number % 2]
            items.append(self.decode_job(ring, BG1, a, g, name=f"rate{number}", et_en=0, max_iter=8, harq_en=1,
                                         new_data=0, sigma=11.0))
        start = env.memory.model.cycle
        await self.run_and_wait(items)
        first = min(item.result_cycle for item in items[:2])
        last = max(item.result_cycle for item in items)
        total = last - start
        blocks = sum(item.result["C"] for item in items)

        # Measure the rate after the first pair to leave out the pipeline fill
        steady_bits = a * (len(items) - 2)
        steady = last - first
        self.logger.info("throughput: %d code blocks in %d cycles, %.0f cycles per code block", blocks, total,
                         total / blocks)
        self.logger.info("throughput: %.2f decoded bits per cycle over all jobs, %.2f in steady state "
                         "(%.2f Gb/s at 450 MHz), target 4.0", a * len(items) / total, steady_bits / steady,
                         steady_bits / steady * 0.45)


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
