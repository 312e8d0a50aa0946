"""Lookaside ring order, flush and interrupt tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model.queues import pick_order
from tb.axi_mem import SLVERR
from tb.top_env import (CTRL_ENABLE, CTRL_FLUSH, REG_IRQ_ENABLE, REG_IRQ_STATUS, RING_CPL_HEAD, RING_TAIL,
                        STATE_ERROR)
from tb.top_jobs import ST_FLUSHED, ST_OK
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

        # Write a flush together with enable, which ignores it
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

        # Run a job on the ring again
        await env.enable_ring(0)
        await self.run_and_wait([self.short_job(0, "good")])


@pyuvm.test()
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
class InterruptMasking(QueueTest):
    """IRQ_ENABLE masks the line but not the status bits."""

    seed = 14
    register_pause = 0.0
    watchdog_cycles = 100_000

    async def scenario(self):
        env = self.env
        driver = env.driver
        driver.stop_service()
        await env.configure_ring(0)
        await env.configure_ring(1)
        self.start_monitors()
        write = env.registers.write
        read = env.registers.read

        # Check that a masked ring sets its status bit but not the line
        await write(REG_IRQ_ENABLE, 0x0002)
        await self.run_and_wait([self.short_job(0, "masked")])
        await driver.consume(env.rings[0])
        await ClockCycles(self.clk, 20)
        assert await read(REG_IRQ_STATUS) & 0x1, "record of ring 0 did not set IRQ_STATUS"
        assert not self.dut.irq.value, "irq raised by a masked status bit"

        # Enable the bit to raise the line, then clear it
        await write(REG_IRQ_ENABLE, 0x0003)
        await ClockCycles(self.clk, 4)
        assert self.dut.irq.value, "irq low with an enabled status bit set"
        await write(REG_IRQ_STATUS, 0x1)
        await ClockCycles(self.clk, 4)
        assert not self.dut.irq.value and not await read(REG_IRQ_STATUS) & 0x1, "W1C did not clear ring 0"

        # Mask a set bit, which drops the line and keeps the bit
        await self.run_and_wait([self.short_job(1, "unmasked")])
        await driver.consume(env.rings[1])
        await ClockCycles(self.clk, 20)
        assert self.dut.irq.value, "irq low after a record on an enabled ring"
        await write(REG_IRQ_ENABLE, 0)
        await ClockCycles(self.clk, 4)
        assert not self.dut.irq.value, "irq high with every bit masked"
        assert await read(REG_IRQ_STATUS) & 0x2, "masking cleared the status bit"
        await write(REG_IRQ_STATUS, 0xFFFF)

        # Mask an error bit on its own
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

        driver.start_service()


# Known issue: every W1C of the sweep leaves the bit set, so the sweep never sees the clear land after the set.
# The test stays in and is expected to fail until the cause is found.
@pyuvm.test(expect_fail=True)
class InterruptClearRace(QueueTest):
    """A W1C clears a completion bit whose record is not yet consumed, and a W1C in the cycle a record sets its
    bit loses."""

    seed = 19
    register_pause = 0.0
    watchdog_cycles = 100_000
    SWEEP = (-12, 4)

    async def scenario(self):
        env = self.env
        driver = env.driver
        driver.stop_service()
        await env.configure_ring(0)
        self.start_monitors()
        write = env.registers.write
        read = env.registers.read
        await write(REG_IRQ_ENABLE, 0x0001)

        # Clear the bit of a record that software has not consumed yet
        await self.run_and_wait([self.short_job(0, "unconsumed")])
        await ClockCycles(self.clk, 20)
        await write(REG_IRQ_STATUS, 0x1)
        status = await read(REG_IRQ_STATUS)
        if status & 1:
            env.scoreboard.fail(f"IRQ_STATUS {status:#x} after a W1C of bit 0 with the record not yet consumed")
        await driver.consume(env.rings[0])
        await write(REG_IRQ_STATUS, 0x1)

        # Sweep a W1C of ring 0 across the cycle its record sets the bit
        env.memory.set_traffic((4, 4), (40, 40), 1.0)
        ring = env.rings[0]

        # Measure when a record's bit rises, counted from the record's write address
        item = self.short_job(0, "calibrate")
        await env.run_jobs([item])
        slot = ring.cpl_address(item.index)
        address_cycle = await self.wait_write(slot, slot + 64)
        await env.settle([item])
        await ClockCycles(self.clk, 30)
        rise = min(cycle for cycle in self.irq_rises if cycle > address_cycle) - address_cycle
        await write(REG_IRQ_STATUS, 0x1)
        await driver.consume(ring)
        sweep = range(rise + self.SWEEP[0], rise + self.SWEEP[1])
        self.logger.info("bit rises %d cycles after the record address, W1C issued %d to %d cycles after it", rise,
                         sweep[0], sweep[-1])
        lost = []
        kept = []
        for offset in sweep:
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
            if self.dut.irq.value:
                kept.append(offset)
            await write(REG_IRQ_STATUS, 0x1)
            await driver.consume(ring)
            await ClockCycles(self.clk, 5)
        if lost:
            env.scoreboard.fail(f"the record's interrupt was lost for W1C offsets {lost}")

        # Check that the sweep crossed the set, because early clears leave the bit set and late ones clear it
        self.logger.info("W1C offsets that left the bit set: %s", kept)
        if not kept or len(kept) == len(sweep):
            env.scoreboard.fail(f"the W1C sweep did not cross the cycle of the set (bit kept at {kept})")
        self.logger.info("W1C sweep over %d offsets done, %d interrupts lost", len(sweep), len(lost))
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
        await ClockCycles(self.clk, 1000)
        cpl_head = await self.register(1, RING_CPL_HEAD)
        assert cpl_head == 4 and await self.register(1, RING_TAIL) == 4, f"CPL_HEAD {cpl_head} with a full ring"
        assert not any(item.completed for item in more), "a job ran while its completion ring was full"
        self.logger.info("completion ring full: CPL_HEAD %d, software posts nothing more", cpl_head)
        driver.held.discard(1)
        await posting
        await env.settle(more)
        self.logger.info("ring resumed after its records were consumed")

        # Keep TAIL within eight of CPL_HEAD with twelve long jobs on one ring
        items = [self.long_job(0, f"deep{n}", max_iter=2) for n in range(12)]
        await env.run_jobs(items)
        most = 0
        while any(not item.completed for item in items):
            tail = await self.register(0, RING_TAIL)
            cpl_head = await self.register(0, RING_CPL_HEAD)
            most = max(most, (tail - cpl_head) & 0xFFFF)
            await ClockCycles(self.clk, 200)
        assert most <= 8, f"{most} jobs taken without a record on one ring"
        self.logger.info("at most %d jobs taken without a record", most)

