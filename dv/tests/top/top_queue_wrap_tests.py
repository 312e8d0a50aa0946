"""Lookaside ring index wrap test"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model import job as model_job
from tb.top_env import CTRL_FLUSH, RING_CPL_HEAD, RING_CPL_TAIL, RING_HEAD, RING_TAIL, ring_register
from tb.top_jobs import ST_FLUSHED
from top_queue_base import QueueTest


@pyuvm.test()
class IndexWrap(QueueTest):
    """Two flushes of 32,760 descriptors carry HEAD, TAIL and CPL_HEAD to the top of their 16-bit range, and
    decode jobs then run across the wrap."""

    seed = 17
    watchdog_cycles = 3_000_000
    RING = 3
    SIZE_LOG2 = 15

    async def scenario(self):
        env = self.env
        memory = env.memory.memory
        size = 1 << self.SIZE_LOG2
        ring = await env.configure_ring(self.RING, size_log2=self.SIZE_LOG2)
        await self.ctrl(self.RING, 0)

        # Keep the bulk records away from the scoreboard and check them here
        del env.rings[self.RING]
        self.next_index = 0
        self.bulk_failures = []
        env.memory.model.write_listeners.append(lambda burst, cycle: self.bulk_record(ring, burst))
        for slot in range(size):
            word = slot | model_job.OP_DECODE << 16 | (0xF1 << 56 | slot) << 384
            memory.write(ring.desc_base + 64 * slot, model_job.to_bytes(word))
        self.set_traffic((1, 4), (1, 4), 1.0)

        # Flush two ring-fulls so that every index reaches 0xFFF8
        cpl_tail = 0
        for head in (size - 8, 2 * size - 8):
            await env.registers.write(ring_register(self.RING, RING_HEAD), head & 0xFFFF)
            await self.ctrl(self.RING, CTRL_FLUSH)
            start = env.memory.model.cycle
            while self.next_index != head:
                await ClockCycles(self.clk, 5000)
                self.logger.info("flushed up to index %d", self.next_index)
                assert not self.bulk_failures, self.bulk_failures[0]
            cpl_tail = head
            await env.registers.write(ring_register(self.RING, RING_CPL_TAIL), cpl_tail & 0xFFFF)
            self.logger.info("flush to %d took %d cycles", head, env.memory.model.cycle - start)
        for offset, expected in ((RING_TAIL, cpl_tail), (RING_CPL_HEAD, cpl_tail)):
            value = await self.register(self.RING, offset)
            assert value == cpl_tail & 0xFFFF, f"register {offset:#x} reads {value:#x}, expected {expected:#x}"

        # Run decode jobs across the wrap under the scoreboard
        env.memory.model.write_listeners.pop()
        ring.head = ring.cpl_tail = cpl_tail
        env.rings[self.RING] = ring
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await env.enable_ring(self.RING)
        items = [self.short_job(self.RING, f"wrap{n}") for n in range(16)]
        await self.run_and_wait(items)
        assert items[0].index == 0xFFF8 and items[-1].index == 0x0007
        for offset in (RING_TAIL, RING_CPL_HEAD):
            value = await self.register(self.RING, offset)
            assert value == 0x0008, f"register {offset:#x} reads {value:#x} after the wrap, expected 0x8"
        self.logger.info("HEAD, TAIL and CPL_HEAD wrapped through 0xFFFF with jobs in flight")

    def bulk_record(self, ring, burst):
        address = burst["addr"]
        if not ring.cpl_base <= address < ring.cpl_base + 64 * ring.size:
            return
        for beat, (word, _) in enumerate(burst["data"]):
            fields = model_job.unpack_record(word)
            index = self.next_index & 0xFFFF
            slot = (address - ring.cpl_base) // 64 + beat
            wanted = {"status": ST_FLUSHED, "desc_index": index, "tag": index % ring.size, "ring": self.RING,
                      "cookie": 0xF1 << 56 | index % ring.size}
            wrong = {name: fields[name] for name, value in wanted.items() if fields[name] != value}
            if wrong or slot != index % ring.size or burst["resp"]:
                self.bulk_failures.append(f"flushed record in slot {slot} for index {index}: {wrong}")
            self.next_index += 1
