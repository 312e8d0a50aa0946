"""Lookaside cover-point tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import pyuvm
from cocotb.triggers import ClockCycles
from pyuvm import uvm_component

from nrv_model import job as model_job
from tb.axi_mem import AxiMemoryAgent, AxiMemoryConfig
from tb.top_env import (CTRL_ABORT, CTRL_FLUSH, MEMORY_FILL, RING_CPL_HEAD, RING_HEAD, RING_TAIL, MemoryAgent,
                        ring_register)
from tb.top_jobs import ST_ABORTED, ST_FLUSHED, ST_OK
from top_queue_base import QueueEnv, QueueTest

AXI_IDS = 16
MAX_BURSTS = 16
READ_CLIENTS = ("descriptor fetch", "soft bits", "HARQ fetch", "TB read")
WRITE_CLIENTS = ("HARQ write-back", "decoded TB", "coded bits", "completion record")


class ClientMemory(AxiMemoryAgent):
    """AXI4 memory with a latency per AXI ID and write responses that pass each other between IDs.

    It counts the bursts in flight per ID, from the address handshake to the last read beat or the write
    response, and notes a violation when more than 16 reads or 16 writes are outstanding.
    """

    def __init__(self, *args, **kwargs):
        self.read_latency_of = {}
        self.write_latency_of = {}
        self.reads_open = [0] * AXI_IDS
        self.writes_open = [0] * AXI_IDS
        self.most_reads = [0] * AXI_IDS
        self.most_writes = [0] * AXI_IDS
        self.most_total_reads = 0
        self.most_total_writes = 0
        self.total_reads_split = self.total_writes_split = [0] * 4
        super().__init__(*args, **kwargs)

    def _clear(self):
        super()._clear()
        self.reads_open = [0] * AXI_IDS
        self.writes_open = [0] * AXI_IDS

    def reset_peaks(self):
        self.most_reads = [0] * AXI_IDS
        self.most_writes = [0] * AXI_IDS
        self.most_total_reads = 0
        self.most_total_writes = 0
        self.total_reads_split = self.total_writes_split = [0] * 4

    def _drive(self):
        # Move the oldest due response of any ID to the front, keeping the order within each ID
        if self.response is None:
            seen = set()
            for index, burst in enumerate(self.responses):
                if burst["id"] in seen:
                    continue
                seen.add(burst["id"])
                if burst["due"] <= self.cycle:
                    if index:
                        del self.responses[index]
                        self.responses.appendleft(burst)
                    break
        super()._drive()

    def _sample(self):
        signal = self._signal
        reads, responses = len(self.reads), len(self.responses)
        address_read = bool(signal("arvalid").value and signal("arready").value)
        last_read = bool(signal("rvalid").value and signal("rready").value and signal("rlast").value)
        address_write = bool(signal("awvalid").value and signal("awready").value)
        response = bool(signal("bvalid").value and signal("bready").value)
        super()._sample()

        # Replace the latency of a new burst by the one of its ID
        if len(self.reads) > reads:
            entry = self.reads[-1]
            if entry["id"] in self.read_latency_of:
                entry["due"] = self.cycle + self._latency(self.read_latency_of[entry["id"]])
        if len(self.responses) > responses:
            entry = self.responses[-1]
            if entry["id"] in self.write_latency_of:
                entry["due"] = self.cycle + self._latency(self.write_latency_of[entry["id"]])

        # Count bursts in flight per ID
        if address_read:
            self.reads_open[int(signal("arid").value)] += 1
        if last_read:
            self.reads_open[int(signal("rid").value)] -= 1
        if address_write:
            self.writes_open[int(signal("awid").value)] += 1
        if response:
            self.writes_open[int(signal("bid").value)] -= 1
        self.most_reads = [max(a, b) for a, b in zip(self.most_reads, self.reads_open)]
        self.most_writes = [max(a, b) for a, b in zip(self.most_writes, self.writes_open)]
        if sum(self.reads_open) > self.most_total_reads:
            self.most_total_reads = sum(self.reads_open)
            self.total_reads_split = self.reads_open[:4]
        if sum(self.writes_open) > self.most_total_writes:
            self.most_total_writes = sum(self.writes_open)
            self.total_writes_split = self.writes_open[:4]
        if sum(self.reads_open) > MAX_BURSTS or sum(self.writes_open) > MAX_BURSTS:
            self.violations.append(f"cycle {self.cycle}: {sum(self.reads_open)} reads and "
                                   f"{sum(self.writes_open)} writes in flight")


class ClientMemoryAgent(MemoryAgent):
    def __init__(self, name, parent, dut, clk, rng, base=0x1_0000_0000):
        uvm_component.__init__(self, name, parent)
        self.model = ClientMemory(dut, clk, rng=rng, config=AxiMemoryConfig())
        self.memory = self.model.memory
        self.memory.fill = MEMORY_FILL
        self.rng = rng
        self.next_free = base


class CoverEnv(QueueEnv):
    memory_agent = ClientMemoryAgent


class CoverTest(QueueTest):
    """Queue test on the memory with a latency per client."""
    env_class = CoverEnv

    @property
    def memory(self):
        return self.env.memory.model

    async def post_unchecked(self, item):
        """Post a descriptor as the ring driver does, but without waiting for a free completion slot."""
        env = self.env
        ring = env.rings[item.ring]
        item.index = ring.head & 0xFFFF
        ring.items[item.index] = item
        env.scoreboard.expect(item)
        env.memory.memory.write(ring.desc_address(item.index),
                                model_job.to_bytes(model_job.pack_descriptor(item.desc)))
        ring.head += 1
        await env.registers.write(ring_register(ring.number, RING_HEAD), ring.head & 0xFFFF)
        env.logger.info("posted %s past the free completion slots", item)

    def log_peaks(self, when):
        memory = self.memory
        reads = ", ".join(f"{name} {memory.most_reads[c]}" for c, name in enumerate(READ_CLIENTS))
        writes = ", ".join(f"{name} {memory.most_writes[c]}" for c, name in enumerate(WRITE_CLIENTS))
        self.logger.info("%s: read bursts in flight: %s", when, reads)
        self.logger.info("%s: write bursts in flight: %s", when, writes)
        self.logger.info("%s: at most %d reads %s and %d writes %s in flight over all clients, by client", when,
                         memory.most_total_reads, memory.total_reads_split, memory.most_total_writes,
                         memory.total_writes_split)


@pyuvm.test()
class CompletionSlotHeld(CoverTest):
    """A descriptor posted while its completion slot still holds an unread record waits for CPL_TAIL."""

    seed = 21
    RING = 2

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(self.RING, size_log2=1)
        env.driver.held.add(self.RING)

        # Fill both completion slots and leave the records unread
        first = [self.short_job(self.RING, f"slot{n}") for n in range(2)]
        await env.run_jobs(first)
        await env.settle(first)
        await ClockCycles(self.clk, 200)
        assert await self.register(self.RING, RING_CPL_HEAD) == 2, "CPL_HEAD after two records"

        # Post into the descriptor slot of the first job. Software must not post past CPL_TAIL plus the ring
        # size, but that descriptor was fetched long ago, so only the held completion slot is at stake here.
        extra = self.short_job(self.RING, "behind-full-ring")
        mark = self.memory.cycle
        await self.post_unchecked(extra)
        await ClockCycles(self.clk, 3000)
        tail = await self.register(self.RING, RING_TAIL)
        fetched = [index for number, index in self.descriptor_fetches(after=mark) if number == self.RING]
        assert tail == 2, f"TAIL {tail} while the completion ring is full"
        assert not fetched, f"descriptor slots {fetched} fetched while the completion ring is full"
        assert not extra.completed, "a job ran while its completion slot held an unread record"
        held = model_job.unpack_record(int.from_bytes(env.memory.memory.read(ring.cpl_address(0), 64), "little"))
        assert held["desc_index"] == 0 and held["tag"] == first[0].desc["tag"], "unread record overwritten"
        self.logger.info("descriptor 2 waits: TAIL 2, no fetch in 3000 cycles, record 0 intact")

        # Free the slots, after which the job runs and its record lands in slot 0
        env.driver.held.discard(self.RING)
        await env.settle([extra])
        assert extra.result["status"] == ST_OK
        self.logger.info("descriptor 2 ran after CPL_TAIL moved, record at slot %d", extra.index % ring.size)


@pyuvm.test()
class AbortTiming(CoverTest):
    """Abort a ring at every delay through the life of a job, alone and queued behind long rate recoveries."""

    seed = 22
    watchdog_cycles = 2_500_000
    memory_latency = ((20, 20), (20, 20))
    memory_ready = 1.0
    register_pause = 0.0
    VICTIM, BYSTANDER = 0, 1

    async def scenario(self):
        env = self.env
        await env.configure_ring(self.VICTIM, size_log2=4, priority=7)
        await env.configure_ring(self.BYSTANDER, size_log2=4)
        self.outcomes = {}

        # Time one job without abort
        probe = self.victim_job("probe")
        mark = self.memory.cycle
        await env.run_jobs([probe])
        await env.settle([probe])
        events = self.timeline(probe, mark)
        self.logger.info("job timeline after HEAD, in cycles: %s", events)

        # Sweep finely over the fetch and the parameter stage, then coarsely to the record
        fine = range(max(events["fetch"] - 8, 0), events["soft read"] + 24)
        coarse = range(fine.stop, events["record"] + 40, 32)
        for delay in list(fine) + list(coarse):
            await self.abort_at(delay, [self.victim_job(f"alone{delay}")])
        self.logger.info("alone: %s", self.summary())

        # Queue the job behind a code block whose rate recovery runs for many hundred cycles
        self.outcomes = {}
        for delay in range(0, 1400, 28):
            bystander = self.decode_job(self.BYSTANDER, 0, 1000, 40_000, name=f"bystander{delay}")
            await env.run_jobs([bystander])
            victim = self.victim_job(f"queued{delay}", harq_en=1, new_data=0)
            await self.abort_at(delay, [victim], also=[bystander])
        self.logger.info("queued: %s", self.summary())

        # Take the job behind three code blocks of the other ring, so that its command waits for rate recovery
        self.outcomes = {}
        for delay in range(0, 2000, 40):
            ahead = [self.decode_job(self.BYSTANDER, 0, 1000, 20_000, name=f"ahead{delay}.{n}") for n in range(3)]
            await env.run_jobs(ahead)
            await self.wait_taken(self.BYSTANDER)
            await self.abort_at(delay, [self.victim_job(f"deep{delay}")], also=ahead)
        self.logger.info("behind three code blocks: %s", self.summary())

    async def wait_taken(self, number):
        ring = self.env.rings[number]
        while await self.register(number, RING_TAIL) != ring.head & 0xFFFF:
            await ClockCycles(self.clk, 4)

    def victim_job(self, name, **fields):
        return self.short_job(self.VICTIM, name, allowed={ST_OK: 0, ST_ABORTED: 0}, **fields)

    def timeline(self, item, mark):
        """Cycles from the HEAD write to the descriptor fetch, the soft-bit read and the record."""
        ring = self.env.rings[item.ring]
        slot = ring.desc_address(item.index)
        log = self.memory.read_log
        fetch = next(cycle for cycle, address, _, _ in log if cycle > mark and address == slot)
        soft = next(cycle for cycle, address, beats, _ in log
                    if cycle > mark and address <= item.desc["in_addr"] < address + 64 * beats)
        return {"fetch": fetch - mark, "soft read": soft - mark, "record": item.result_cycle - mark}

    async def abort_at(self, delay, items, also=()):
        env = self.env
        await env.run_jobs(items)
        await ClockCycles(self.clk, delay)
        await self.ctrl(self.VICTIM, CTRL_ABORT)
        await self.wait_stopped(self.VICTIM)
        await env.enable_ring(self.VICTIM, priority=7)
        await env.settle(list(items) + list(also))
        for item in items:
            status = item.result["status"]
            self.outcomes.setdefault(status, []).append(delay)
            if status == ST_ABORTED and item.result["C"] == 0:
                self.check_empty_record(item)

    def summary(self):
        names = {ST_OK: "ok", ST_ABORTED: "aborted"}
        return ", ".join(f"{names[status]} at {len(delays)} delays ({min(delays)} to {max(delays)})"
                         for status, delays in sorted(self.outcomes.items()))


@pyuvm.test()
class ClientLatency(CoverTest):
    """Hold the responses of one DMA client at a time and let its bursts pile up, with every result checked."""

    seed = 23
    watchdog_cycles = 600_000
    memory_latency = ((4, 20), (4, 20))
    memory_ready = 1.0
    register_pause = 0.0
    HOLD = (2500, 2500)

    async def scenario(self):
        await self.completion_records()
        await self.decode_writes()
        await self.encode_traffic()
        await self.decode_reads()
        await self.descriptor_fetches_all_rings()
        await self.engine_writes()
        await self.engine_reads()

    async def completion_records(self):
        """Flush three stopped rings of eight descriptors while record writes wait for their responses."""
        env = self.env
        memory = self.memory
        rings = (0, 1, 2)
        for number in rings:
            await env.configure_ring(number, size_log2=3)
            await self.ctrl(number, 0)
        items = [self.short_job(number, f"flushed{number}.{n}", allowed={ST_FLUSHED: 0})
                 for number in rings for n in range(8)]
        await env.run_jobs(items)
        memory.reset_peaks()
        memory.write_latency_of[3] = self.HOLD
        for number in rings:
            await self.ctrl(number, CTRL_FLUSH)
        await ClockCycles(self.clk, 1500)
        heads = [await self.register(number, RING_CPL_HEAD) for number in rings]
        assert not any(heads), f"CPL_HEAD {heads} moved before any record had its response"
        await env.settle(items)
        for item in items:
            self.check_empty_record(item)
        del memory.write_latency_of[3]
        self.log_peaks("24 flushed records")
        for number in rings:
            await self.ctrl(number, 0)

    async def decode_writes(self):
        """HARQ write-backs and decoded TBs of back-to-back jobs, each with its responses held in turn."""
        env = self.env
        memory = self.memory
        await env.enable_ring(0)
        for client, name in ((0, "HARQ write-back"), (1, "decoded TB")):
            memory.reset_peaks()
            memory.write_latency_of[client] = self.HOLD
            items = [self.decode_job(0, 0, 1392, 4224, name=f"writes{client}.{n}", harq_en=1, new_data=1)
                     for n in range(6)]
            await self.run_and_wait(items)
            del memory.write_latency_of[client]
            self.log_peaks(f"six BG1 Zc 64 jobs, {name} responses held")

    async def encode_traffic(self):
        """Coded-bit writes and TB reads of encode jobs with the largest E of a 64-lane build (16 Ncb)."""
        env = self.env
        memory = self.memory
        await env.configure_ring(4, encode=True)
        memory.reset_peaks()
        memory.write_latency_of[2] = self.HOLD
        memory.read_latency_of[3] = (600, 600)
        items = [self.encode_job(4, 0, 1392, 67_584, name=f"encode{n}") for n in range(3)]
        await self.run_and_wait(items)
        memory.write_latency_of.clear()
        memory.read_latency_of.clear()
        self.log_peaks("three BG1 Zc 64 encode jobs of 67,584 coded bits, TB reads and coded-bit responses held")

    async def decode_reads(self):
        """Soft-bit reads and HARQ fetches of back-to-back BG1 Zc 64 jobs with a long read latency."""
        memory = self.memory
        memory.reset_peaks()
        memory.read_latency_of[1] = memory.read_latency_of[2] = (600, 600)
        items = [self.decode_job(0, 0, 1392, 8448, name=f"reads{n}", harq_en=1, new_data=0) for n in range(6)]
        await self.run_and_wait(items)
        memory.read_latency_of.clear()
        self.log_peaks("six jobs with soft-bit reads and HARQ fetches delayed")

    async def descriptor_fetches_all_rings(self):
        """One descriptor on each of the eight rings, posted together, with a long fetch latency."""
        env = self.env
        memory = self.memory
        for number in range(8):
            if number in env.rings:
                await env.enable_ring(number)
            else:
                await env.configure_ring(number, size_log2=3)
        memory.reset_peaks()
        memory.read_latency_of[0] = (800, 800)
        items = [self.encode_job(4, 1, 256, 600, name="fetch4") if number == 4 else
                 self.short_job(number, f"fetch{number}") for number in range(8)]
        await self.run_and_wait(items)
        memory.read_latency_of.clear()
        self.log_peaks("one descriptor on each ring, fetches delayed")

    async def engine_writes(self):
        """Decode and encode jobs together with every write response held, so that the engine fills its 16 writes."""
        env = self.env
        memory = self.memory
        memory.reset_peaks()
        memory.config.write_latency = self.HOLD
        items = [self.decode_job(0, 0, 1392, 4224, name=f"all-writes{n}", harq_en=1, new_data=1) for n in range(4)]
        items[1:1] = [self.encode_job(4, 0, 1392, 67_584, name=f"all-writes-encode{n}") for n in range(2)]
        await self.run_and_wait(items)
        memory.config.write_latency = self.memory_latency[1]
        self.log_peaks("decode and encode jobs, every write response held")
        assert memory.most_total_writes == MAX_BURSTS, \
            f"at most {memory.most_total_writes} write bursts in flight, the engine allows {MAX_BURSTS}"

    def relocate(self, item, offset):
        """Move the input of a job to the given offset in a 1 KB block, which sets how its read splits into bursts."""
        memory = self.env.memory
        item.desc["in_addr"] = memory.allocate(len(item.data) + 2048, align=1024) + offset
        memory.memory.write(item.desc["in_addr"], item.data)
        return item

    async def engine_reads(self):
        """A HARQ fetch, the next job's soft bits, a TB read, job fetches and flush fetches in flight together."""
        env = self.env
        memory = self.memory
        flushed = (3, 5, 6, 7)
        for number in flushed + (1,):
            await self.ctrl(number, 0)
        env.rings[1].encode = True
        await env.enable_ring(1)
        targets = [self.short_job(number, f"flush-read{number}.{n}", allowed={ST_FLUSHED: 0})
                   for number in flushed for n in range(2)]
        await env.run_jobs(targets)
        memory.reset_peaks()
        memory.read_latency_of.update({1: (1500, 1500), 2: (2500, 2500), 3: (3000, 3000)})

        # Start the next soft-bit read and a TB read while the first job waits for its HARQ fetch. A read of
        # at most 64 beats that starts in the last beat of a 1 KB block takes five bursts of the landing space.
        harq = env.memory.allocate(4096 + 2048, align=1024) + 960
        first = self.decode_job(0, 0, 1280, 3960, name="all-reads0", harq_en=1, new_data=0, harq_addr=harq)
        await env.run_jobs([first])
        await self.wait_read(harq, harq + 64)
        encode = self.relocate(self.encode_job(4, 0, 1392, 4224, name="all-reads-encode"), 1024 - 54)
        second = self.relocate(self.decode_job(0, 0, 1280, 3960, name="all-reads1"), 960 + 5)
        await env.run_jobs([encode, second])
        await self.wait_read(second.desc["in_addr"], second.desc["in_addr"] + 1)

        # Add slow descriptor fetches of both paths and of four flushes
        memory.read_latency_of[0] = (1500, 1500)
        fetched = [self.encode_job(number, 1, 256, 600, name=f"all-reads-fetch{number}") for number in (1, 4)]
        fetched.append(self.short_job(2, "all-reads-fetch2"))
        await env.run_jobs(fetched)
        for number in flushed:
            await self.ctrl(number, CTRL_FLUSH)
        await env.settle([first, encode, second] + fetched + targets)
        memory.read_latency_of.clear()
        for item in targets:
            self.check_empty_record(item)
        self.log_peaks("reads of every client delayed together")
        assert memory.most_total_reads == MAX_BURSTS, \
            f"at most {memory.most_total_reads} read bursts in flight, the engine allows {MAX_BURSTS}"
