"""Lookaside ring, flush, abort, interrupt and statistics tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model.queues import Statistics, pick_order
from tb.axi_mem import SLVERR
from tb.top_env import (CTRL_ABORT, CTRL_ENABLE, CTRL_FLUSH, REG_IRQ_ENABLE, REG_IRQ_STATUS, RING_CPL_HEAD, RING_TAIL,
                        STATE_ERROR)
from tb.top_jobs import (PH_HARQ_RD, PH_HARQ_WR, PH_OUT_WR, ST_ABORTED, ST_FLUSHED, ST_OK, ST_PARAM_ERR, ST_RD_ERR,
                         ST_WR_ERR)
from top_queue_base import STATE_MASK, QueueTest


@pyuvm.test()
class PickOrder(QueueTest):
    """Eight rings at four priorities: descriptors are taken highest priority first, rotating within a level."""

    seed = 11
    watchdog_cycles = 250_000
    PRIORITY = {0: 7, 1: 7, 2: 7, 3: 5, 4: 5, 5: 2, 6: 0, 7: 0}
    COUNT = {0: 3, 1: 2, 2: 3, 3: 3, 4: 2, 5: 2}
    BLOCKERS = 7

    async def scenario(self):
        env = self.env
        for ring, priority in self.PRIORITY.items():
            await env.configure_ring(ring, size_log2=4, priority=priority)
        a, g = self.valid_size(0, 900, 1300, 1.6)

        # Fill the decode path from the two lowest-priority rings until it stops taking jobs
        blockers = []
        for number in range(self.BLOCKERS):
            for ring in (6, 7):
                item = self.decode_job(ring, 0, a, g, et_en=0, max_iter=4, name=f"blocker{ring}.{number}")
                blockers.append(item)
        await env.run_jobs(blockers)
        tails, still = None, 0
        for _ in range(2000):
            await ClockCycles(self.clk, 50)
            now = [await self.register(ring, RING_TAIL) for ring in (6, 7)]
            still = still + 1 if now == tails else 0
            tails = now
            if still >= 8 or sum(now) == 2 * self.BLOCKERS:
                break
        assert sum(tails) < 2 * self.BLOCKERS, "the decode path took every blocker, so no pick can be observed"
        self.logger.info("decode path full with %s blockers taken", tails)

        # Post the other rings while they are stopped, then enable them in priority order
        contenders = []
        for ring in sorted(self.COUNT):
            await self.ctrl(ring, 0)
        for ring, count in sorted(self.COUNT.items()):
            for number in range(count):
                contenders.append(self.decode_job(ring, 0, a, g, et_en=0, max_iter=4, name=f"ring{ring}.{number}"))
        await env.run_jobs(contenders)
        mark = env.memory.model.cycle
        taken = self.descriptor_fetches()
        pending = {ring: self.BLOCKERS - sum(number == ring for number, _ in taken) for ring in (6, 7)}
        last_blocker = taken[-1][0]
        for ring in sorted(self.COUNT):
            await env.enable_ring(ring, self.PRIORITY[ring])
        self.logger.info("contenders enabled in %d cycles, blockers left %s, ring %d served last",
                         env.memory.model.cycle - mark, pending, last_blocker)
        self.set_traffic((1, 60), (1, 60), 0.6)
        await env.settle(blockers + contenders)

        # Compare the fetch order with the model's pick order
        pending.update(self.COUNT)
        expected = pick_order(pending, self.PRIORITY, {0: last_blocker})
        seen = [ring for ring, _ in self.descriptor_fetches(mark)]
        self.logger.info("fetch order %s", seen)
        if seen != expected:
            first = next(i for i, (x, y) in enumerate(zip(seen + [None] * len(expected), expected)) if x != y)
            env.scoreboard.fail(f"fetch {first} went to ring {seen[first] if first < len(seen) else None}, "
                                f"model ring {expected[first]}: seen {seen}, model {expected}")
        self.logger.info("%d picks follow the model's order", len(seen))


@pyuvm.test()
class FlushRing(QueueTest):
    """Flush of a stopped ring, of a running ring together with its stop, and a flush ignored with enable."""

    seed = 12
    watchdog_cycles = 300_000

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(0, size_log2=4)
        await self.ctrl(0, 0)

        # Flush descriptors posted to a stopped ring
        flushed = [self.short_job(0, f"stopped{n}", allowed={ST_FLUSHED: 0}) for n in range(5)]
        await env.run_jobs(flushed)
        await ClockCycles(self.clk, 800)
        assert await self.register(0, RING_TAIL) == 0, "a stopped ring took a descriptor"
        assert not any(item.completed for item in flushed), "a stopped ring completed a job"
        await self.ctrl(0, CTRL_FLUSH)
        await env.settle(flushed)
        for item in flushed:
            self.check_empty_record(item)
        assert await self.register(0, RING_TAIL) == ring.head & 0xFFFF, "TAIL short of HEAD after the flush"
        self.logger.info("flush of a stopped ring: %d records with status flushed", len(flushed))

        # A flush written together with enable is ignored
        await env.enable_ring(0)
        running = [self.short_job(0, f"running{n}") for n in range(3)]
        await env.run_jobs(running)
        await self.ctrl(0, CTRL_ENABLE | CTRL_FLUSH)
        await env.settle(running)
        self.logger.info("flush with enable set was ignored")

        # Flush a running ring with the write that stops it
        allowed = {ST_OK: 0, ST_FLUSHED: 0}
        busy = [self.short_job(0, f"busy{n}", allowed=allowed) for n in range(12)]
        await env.run_jobs(busy)
        await self.wait_read(busy[0].desc["in_addr"], busy[0].desc["in_addr"] + len(busy[0].data))
        await self.ctrl(0, CTRL_FLUSH)
        await env.settle(busy)
        statuses = [item.result["status"] for item in busy]
        first_flushed = statuses.index(ST_FLUSHED) if ST_FLUSHED in statuses else len(statuses)
        if statuses != [ST_OK] * first_flushed + [ST_FLUSHED] * (len(statuses) - first_flushed):
            env.scoreboard.fail(f"statuses {statuses}: the jobs taken must complete ok and the rest flushed")
        if not 1 <= first_flushed <= 8:
            env.scoreboard.fail(f"{first_flushed} jobs completed ok, expected 1 to 8 taken before the flush")
        for item in busy[first_flushed:]:
            self.check_empty_record(item)
        status = await self.wait_stopped(0)
        assert status & STATE_MASK != 1, "the ring still runs after the flush"
        self.logger.info("running ring flushed: %d jobs ran, %d flushed", first_flushed, len(busy) - first_flushed)

        # The ring runs normally again
        await env.enable_ring(0)
        await self.run_and_wait([self.short_job(0, "good")])


# Known issue: the flush also takes descriptors posted after its CTRL write, which the specification keeps
# posted (case sent to the job queue owner). The test stays in and is expected to fail until it is fixed.
@pyuvm.test(expect_fail=True)
class FlushPostRace(QueueTest):
    """Descriptors posted right behind a flush stay posted and run once the ring is enabled."""

    seed = 18
    watchdog_cycles = 100_000

    async def scenario(self):
        env = self.env
        await env.configure_ring(0, size_log2=4)
        await self.ctrl(0, 0)
        flushed = [self.short_job(0, f"before{n}", allowed={ST_FLUSHED: 0}) for n in range(3)]
        later = [self.short_job(0, f"after{n}", allowed={ST_OK: 0, ST_FLUSHED: 0}) for n in range(2)]
        await env.run_jobs(flushed)
        await self.ctrl(0, CTRL_FLUSH)
        await env.run_jobs(later)
        await env.settle(flushed)
        await ClockCycles(self.clk, 2000)
        tail = await self.register(0, RING_TAIL)
        if any(item.completed for item in later) or tail != later[0].index:
            env.scoreboard.fail(f"TAIL {tail} and statuses {[item.result and item.result['status'] for item in later]}"
                                f" after the flush, expected TAIL {later[0].index} and both jobs still posted")
        await env.enable_ring(0)
        await env.settle(later)
        self.logger.info("descriptors posted after the flush ran normally once the ring was enabled")


@pyuvm.test()
class AbortPhases(QueueTest):
    """Abort one ring with its jobs in each phase while a second ring keeps decoding."""

    seed = 13
    watchdog_cycles = 600_000
    VICTIM, BYSTANDER = 0, 1

    async def scenario(self):
        env = self.env
        self.victim = await env.configure_ring(self.VICTIM, size_log2=4)
        await env.configure_ring(self.BYSTANDER, size_log2=4)
        self.start_monitors()
        self.bystanders = []
        await self.phase_descriptor_fetch()
        await self.phase_soft_read()
        await self.phase_rate_recovery()
        await self.phase_cores()
        await self.phase_output_write()
        await self.phase_record_write()
        await env.settle(self.bystanders)
        self.logger.info("%d bystander jobs completed and matched the model", len(self.bystanders))

    async def keep_busy(self, count=3):
        """Post medium jobs on the bystander ring."""
        items = [self.decode_job(self.BYSTANDER, 0, 640, 1600, name=f"bystander{len(self.bystanders) + n}")
                 for n in range(count)]
        self.bystanders += items
        cocotb.start_soon(self.env.run_jobs(items))

    async def abort(self, items, name):
        """Abort the victim ring, check each job completes aborted, then enable the ring again."""
        env = self.env
        await self.ctrl(self.VICTIM, CTRL_ABORT)
        await self.wait_stopped(self.VICTIM)
        await env.enable_ring(self.VICTIM)
        await env.settle(items)
        for item in items:
            if item.result["status"] == ST_ABORTED and item.result["C"] == 0:
                self.check_empty_record(item)
        self.logger.info("abort %s: %s", name, [item.result["status"] for item in items])

    async def phase_descriptor_fetch(self):
        """The fetch is in flight: the job was never taken, so it runs after the ring is enabled again."""
        env = self.env
        env.memory.set_traffic((1500, 1500), (4, 40), 1.0)
        item = self.short_job(self.VICTIM, "in-fetch")
        await env.run_jobs([item])
        mark = env.memory.model.cycle
        ring = self.victim
        await self.wait_read(ring.desc_address(item.index), ring.desc_address(item.index) + 64, after=mark - 200)
        await self.ctrl(self.VICTIM, CTRL_ABORT)
        await self.wait_stopped(self.VICTIM)
        assert await self.register(self.VICTIM, RING_TAIL) == item.index, "TAIL moved past a fetch cut by abort"
        assert not item.completed, "a job whose fetch was cut by abort completed"
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await env.enable_ring(self.VICTIM)
        await env.settle([item])
        self.logger.info("abort during the descriptor fetch: job not taken, ran after enable")

    async def phase_soft_read(self):
        env = self.env
        await self.keep_busy()
        env.memory.set_traffic((300, 300), (4, 40), 0.8)
        item = self.decode_job(self.VICTIM, 0, 1000, 3000, name="in-soft-read", allowed={ST_ABORTED: 0})
        await env.run_jobs([item])
        await self.wait_read(item.desc["in_addr"], item.desc["in_addr"] + 1)
        await self.abort([item], "during the soft-bit read")
        self.set_traffic(*self.memory_latency, self.memory_ready)

    async def phase_rate_recovery(self):
        """A large E keeps rate recovery running for the whole soft-bit read."""
        env = self.env
        await self.keep_busy()
        item = self.decode_job(self.VICTIM, 0, 1000, 40_000, name="in-rate-recovery", allowed={ST_ABORTED: 0})
        behind = self.short_job(self.VICTIM, "behind-recovery", allowed={ST_ABORTED: 0, ST_OK: 0})
        await env.run_jobs([item, behind])
        low = item.desc["in_addr"] + len(item.data) // 2
        await self.wait_read(low, low + 64)
        await self.abort([item, behind], "during rate recovery")

    async def phase_cores(self):
        """One job decoding on each core and a third waiting behind them."""
        env = self.env
        await env.settle(self.bystanders)
        items = [self.long_job(self.VICTIM, f"on-core{n}", allowed={ST_ABORTED: 0}) for n in range(2)]
        items.append(self.short_job(self.VICTIM, "waiting", allowed={ST_ABORTED: 0}))
        await env.run_jobs(items)
        last = items[1].desc["in_addr"] + len(items[1].data) - 1
        await self.wait_read(last, last + 1)
        await ClockCycles(self.clk, 1500)
        await self.keep_busy()
        await self.abort(items, "with a job on each core and one waiting")

    async def phase_output_write(self):
        """The output write has its address accepted and waits for its response."""
        env = self.env
        await self.keep_busy(2)
        env.memory.set_traffic((4, 40), (1500, 1500), 0.8)
        item = self.short_job(self.VICTIM, "in-output-write", allowed={ST_ABORTED: 0})
        await env.run_jobs([item])
        out = item.desc["out_addr"]
        await self.wait_write(out - out % 64, out + item.out_length)
        await self.abort([item], "during the output write")
        self.set_traffic(*self.memory_latency, self.memory_ready)

    async def phase_record_write(self):
        """The record write is in flight, so the job keeps its status."""
        env = self.env
        env.memory.set_traffic((4, 40), (1500, 1500), 0.8)
        item = self.short_job(self.VICTIM, "in-record-write")
        await env.run_jobs([item])
        slot = self.victim.cpl_address(item.index)
        await self.wait_write(slot, slot + 64)
        await self.ctrl(self.VICTIM, CTRL_ABORT)
        await env.settle([item])
        await self.wait_stopped(self.VICTIM)
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await env.enable_ring(self.VICTIM)
        self.logger.info("abort during the record write left status %d", item.result["status"])


@pyuvm.test()
class InterruptMasking(QueueTest):
    """IRQ_ENABLE masks the line but not the status, and a W1C in the cycle a record sets its bit loses."""

    seed = 14
    register_pause = 0.0
    watchdog_cycles = 300_000

    async def scenario(self):
        env = self.env
        driver = env.driver
        driver.stop_service()
        await env.configure_ring(0)
        await env.configure_ring(1)
        self.start_monitors()
        write = env.registers.write
        read = env.registers.read

        # A masked ring sets its status bit but not the line
        await write(REG_IRQ_ENABLE, 0x0002)
        await self.run_and_wait([self.short_job(0, "masked")])
        await driver.consume(env.rings[0])
        await ClockCycles(self.clk, 20)
        assert await read(REG_IRQ_STATUS) & 0x1, "record of ring 0 did not set IRQ_STATUS"
        assert not self.dut.irq.value, "irq raised by a masked status bit"

        # Enabling the bit raises the line, clearing it drops the line
        await write(REG_IRQ_ENABLE, 0x0003)
        await ClockCycles(self.clk, 4)
        assert self.dut.irq.value, "irq low with an enabled status bit set"
        await write(REG_IRQ_STATUS, 0x1)
        await ClockCycles(self.clk, 4)
        assert not self.dut.irq.value and not await read(REG_IRQ_STATUS) & 0x1, "W1C did not clear ring 0"

        # Masking a set bit drops the line and keeps the bit
        await self.run_and_wait([self.short_job(1, "unmasked")])
        await driver.consume(env.rings[1])
        await ClockCycles(self.clk, 20)
        assert self.dut.irq.value, "irq low after a record on an enabled ring"
        await write(REG_IRQ_ENABLE, 0)
        await ClockCycles(self.clk, 4)
        assert not self.dut.irq.value, "irq high with every bit masked"
        assert await read(REG_IRQ_STATUS) & 0x2, "masking cleared the status bit"
        await write(REG_IRQ_STATUS, 0xFFFF)

        # An error bit is masked on its own
        bad = await env.configure_ring(2)
        await write(REG_IRQ_ENABLE, 0x0007)
        env.memory.model.add_error(bad.desc_address(0), bad.desc_address(0) + 64, SLVERR, writes=False, count=1)
        item = self.short_job(2, "fetch-error")
        await env.run_jobs([item])
        for _ in range(200):
            if (await env.ring_status(2)) & STATE_MASK == STATE_ERROR:
                break
            await ClockCycles(self.clk, 20)
        await ClockCycles(self.clk, 10)
        status = await read(REG_IRQ_STATUS)
        assert status >> 10 & 1, f"IRQ_STATUS {status:#x} without the error bit of ring 2"
        assert not self.dut.irq.value, "irq raised by a masked error bit"
        await write(REG_IRQ_STATUS, 1 << 10)
        await env.enable_ring(2)
        await env.settle([item])
        await driver.consume(bad)
        await write(REG_IRQ_STATUS, 0xFFFF)
        self.logger.info("IRQ_ENABLE masks completion and error bits")

        # Sweep a W1C of ring 0 across the cycle its record sets the bit
        await write(REG_IRQ_ENABLE, 0x0001)
        env.memory.set_traffic((4, 4), (40, 40), 1.0)
        ring = env.rings[0]
        lost = []
        for offset in range(30, 60):
            item = self.short_job(0, f"race{offset}")
            await env.run_jobs([item])
            slot = ring.cpl_address(item.index)
            address_cycle = await self.wait_write(slot, slot + 64)
            await ClockCycles(self.clk, max(1, offset - (env.memory.model.cycle - address_cycle)))
            await write(REG_IRQ_STATUS, 0x1)
            await env.settle([item])
            await ClockCycles(self.clk, 30)
            rises = [cycle for cycle in self.irq_rises if cycle >= item.result_cycle]
            if not rises:
                lost.append(offset)
            await write(REG_IRQ_STATUS, 0x1)
            await driver.consume(ring)
            await ClockCycles(self.clk, 5)
        if lost:
            env.scoreboard.fail(f"the record's interrupt was lost for W1C offsets {lost}")
        self.logger.info("W1C swept over 30 cycles around the record response, no interrupt lost")
        self.set_traffic(*self.memory_latency, self.memory_ready)
        driver.start_service()


@pyuvm.test()
class CompletionRingFull(QueueTest):
    """Software leaves a completion ring full: the ring holds its records, then resumes when they are consumed,
    and no ring holds more than eight jobs without a record."""

    seed = 15
    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        driver = env.driver
        await env.configure_ring(1, size_log2=2)
        await env.configure_ring(0, size_log2=4)

        # Fill the small ring's completion slots and leave them unconsumed
        driver.held.add(1)
        first = [self.short_job(1, f"fill{n}") for n in range(4)]
        more = [self.short_job(1, f"more{n}") for n in range(3)]
        await env.run_jobs(first)
        posting = cocotb.start_soon(env.run_jobs(more))
        await env.settle(first)
        await ClockCycles(self.clk, 3000)
        cpl_head = await self.register(1, RING_CPL_HEAD)
        assert cpl_head == 4 and await self.register(1, RING_TAIL) == 4, f"CPL_HEAD {cpl_head} with a full ring"
        assert not any(item.completed for item in more), "a job ran while its completion ring was full"
        self.logger.info("completion ring full: CPL_HEAD %d, software posts nothing more", cpl_head)
        driver.held.discard(1)
        await posting
        await env.settle(more)
        self.logger.info("ring resumed after its records were consumed")

        # Twelve long jobs on one ring: TAIL never runs more than eight ahead of CPL_HEAD
        items = [self.long_job(0, f"deep{n}", max_iter=4) for n in range(12)]
        await env.run_jobs(items)
        most = 0
        while any(not item.completed for item in items):
            tail = await self.register(0, RING_TAIL)
            cpl_head = await self.register(0, RING_CPL_HEAD)
            most = max(most, (tail - cpl_head) & 0xFFFF)
            await ClockCycles(self.clk, 200)
        assert most <= 8, f"{most} jobs taken without a record on one ring"
        self.logger.info("at most %d jobs taken without a record", most)


@pyuvm.test()
class StatisticsCounters(QueueTest):
    """Every statistics counter after traffic with good jobs, parameter errors, DMA errors, an abort, a flush and
    blocks that do not converge."""

    seed = 16
    watchdog_cycles = 500_000

    async def scenario(self):
        env = self.env
        stats = Statistics()
        start = await self.read_statistics()
        assert not any(start.values()), f"statistics not zero after reset: {start}"
        await env.configure_ring(0, size_log2=4, priority=1)
        await env.configure_ring(1, size_log2=4)
        await env.configure_ring(4, encode=True)
        memory = env.memory.model
        items = []

        # Mixed jobs on two decode rings and one encode ring
        for number in range(18):
            ring = (0, 1)[number % 2]
            kind = self.rng.choice(("good", "good", "weak", "param", "harq-fetch", "harq-write", "output"))
            bg2 = self.rng.random() < 0.5
            a, g = self.valid_size(bg2, 200, 1200, self.rng.uniform(1.3, 2.5))
            name = f"{kind}{number}"
            if kind == "good":
                item = self.decode_job(ring, bg2, a, g, name=name, max_iter=self.rng.randint(3, 10))
            elif kind == "weak":
                item = self.decode_job(ring, bg2, a, g, name=name, sigma=40.0, max_iter=self.rng.randint(1, 4),
                                       et_en=int(self.rng.random() < 0.5))
            elif kind == "param":
                item = self.decode_job(ring, bg2, a, g + 1, qm=1, nl=2, name=name, allowed={ST_PARAM_ERR: 0})
            elif kind == "harq-fetch":
                item = self.decode_job(ring, bg2, a, g, name=name, harq_en=1, new_data=0, et_en=0, max_iter=5,
                                       allowed={ST_RD_ERR: PH_HARQ_RD})
                harq = item.desc["harq_addr"]
                memory.add_error(harq, harq + item.tbp["NCB"], SLVERR, writes=False)
            elif kind == "harq-write":
                item = self.decode_job(ring, bg2, a, g, name=name, harq_en=1, new_data=1,
                                       allowed={ST_WR_ERR: PH_HARQ_WR})
                harq = item.desc["harq_addr"]
                memory.add_error(harq, harq + item.tbp["NCB"], SLVERR, reads=False)
            else:
                item = self.decode_job(ring, bg2, a, g, name=name, allowed={ST_WR_ERR: PH_OUT_WR})
                out = item.desc["out_addr"]
                memory.add_error(out, out + item.out_length, SLVERR, reads=False)
            item.kind = kind
            items.append(item)
        for number in range(4):
            item = self.encode_job(4, 1, 256, 600, name=f"encode{number}")
            item.kind = "encode"
            items.append(item)
        await env.run_jobs(items)
        await env.settle(items)

        # An abort with both cores busy, and a flush
        await env.configure_ring(2, size_log2=4)
        aborted = [self.long_job(2, f"aborted{n}", allowed={ST_ABORTED: 0}) for n in range(3)]
        await env.run_jobs(aborted)
        last = aborted[1].desc["in_addr"] + len(aborted[1].data) - 1
        await self.wait_read(last, last + 1)
        await ClockCycles(self.clk, 1000)
        await self.ctrl(2, CTRL_ABORT)
        await env.settle(aborted)
        await self.wait_stopped(2)
        flushed = [self.short_job(2, f"flushed{n}", allowed={ST_FLUSHED: 0}) for n in range(2)]
        await env.run_jobs(flushed)
        await self.ctrl(2, CTRL_FLUSH)
        await env.settle(flushed)

        # Expected counters from the model
        for item in items:
            status = item.result["status"]
            expected = item.expected
            if item.kind == "encode" or item.kind == "param":
                stats.job(status)
            elif item.kind == "harq-fetch":
                desc = item.desc
                stats.job(status, maybe_blocks=[(desc["max_iter"], None)] * item.tbp["C"])
            elif item.kind == "harq-write":
                stats.job(status, maybe_blocks=stats.decoded(expected))
            else:
                stats.job(status, blocks=stats.decoded(expected))
        for item in aborted + flushed:
            stats.job(item.result["status"])
        measured = await self.read_statistics()
        self.logger.info("statistics %s, model from %s to %s", measured, stats.low, stats.high)
        for problem in stats.mismatches(measured):
            env.scoreboard.fail(problem)
        kinds = sorted({item.kind for item in items})
        self.logger.info("statistics match the model after %d jobs of kinds %s", len(items) + 5, kinds)

