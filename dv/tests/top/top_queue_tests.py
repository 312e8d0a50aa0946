"""Lookaside ring order, flush and interrupt tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, First

from nrv_model import job as model_job
from nrv_model.queues import pick_order
from tb.axi_mem import SLVERR
from tb.top_env import (CTRL_ABORT, CTRL_ENABLE, CTRL_FLUSH, REG_IRQ_ENABLE, REG_IRQ_STATUS, RING_CPL_HEAD,
                        RING_ERR_SLOT, RING_HEAD, RING_TAIL, STATE_ERROR, STATE_RUNNING, ring_register)
from tb.top_jobs import ST_ABORTED, ST_FLUSHED, ST_OK
from top_queue_base import STATE_MASK, QueueTest

RECORD_LIMIT = 8
CAUSE_CPL_WRITE = 2


def runs(statuses):
    """Collapse a list of statuses into its runs, such as [OK, FLUSHED, OK]."""
    out = []
    for status in statuses:
        if not out or out[-1] != status:
            out.append(status)
    return out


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
class HeadWriteRace(QueueTest):
    """HEAD writes accepted in the cycles around a pick: every descriptor is taken once and in order, and a HEAD
    write accepted three or more cycles before a pick takes part in it by priority."""

    seed = 22
    register_pause = 0.0
    watchdog_cycles = 300_000
    LOW, HIGH = 0, 1
    PRIORITY = {LOW: 0, HIGH: 7}
    BURST = 3
    SPAN = range(-5, 3)

    async def scenario(self):
        env = self.env
        for ring, priority in self.PRIORITY.items():
            await env.configure_ring(ring, size_log2=4, priority=priority)
        self.set_traffic((4, 4), (4, 4), 1.0)
        self.start_monitors()

        # Measure the delay from an accepted HEAD write to the descriptor read on an idle block
        item = self.stage(self.job(self.LOW, "calibrate"))
        mark = env.memory.model.cycle
        await self.head_write(self.LOW)
        await env.settle([item])
        self.read_delay = self.fetch_cycle(item, mark) - self.head_cycle(self.LOW, mark)
        self.issue_delay = self.head_cycle(self.LOW, mark) - mark
        self.logger.info("descriptor read %d cycles after its HEAD write, HEAD write accepted %d cycles after its "
                         "call", self.read_delay, self.issue_delay)

        # Find the picks of a burst of descriptors posted with one HEAD write
        items = [self.stage(self.job(self.LOW, f"burst{n}")) for n in range(self.BURST)]
        mark = env.memory.model.cycle
        await self.head_write(self.LOW)
        await env.settle(items)
        written = self.head_cycle(self.LOW, mark)
        picks = [self.pick_cycle(item, mark) - written for item in items]
        self.logger.info("picks of a burst at %s cycles after its HEAD write", picks)

        # Aim a second HEAD write at the cycles around each later pick of the burst
        self.near = set()
        for second in (self.HIGH, self.LOW):
            for target in sorted({pick + step for pick in picks[1:] for step in self.SPAN}):
                await self.race(second, target)
        missing = {-2, -1} - self.near
        if missing:
            env.scoreboard.fail(f"no HEAD write of the other ring landed {sorted(missing)} cycles from a pick")
        self.logger.info("HEAD writes of the other ring landed %s cycles from a pick", sorted(self.near))

    def job(self, ring, name):
        """A small decode job with a fixed decode time, so that the picks repeat from burst to burst."""
        return self.decode_job(ring, 1, 256, 600, et_en=0, max_iter=4, name=name)

    def stage(self, item):
        """Place a descriptor in its ring and expect it, leaving the HEAD write to the caller."""
        env = self.env
        ring = env.rings[item.ring]
        item.index = ring.head & 0xFFFF
        ring.items[item.index] = item
        env.scoreboard.expect(item)
        env.memory.memory.write(ring.desc_address(item.index),
                                model_job.to_bytes(model_job.pack_descriptor(item.desc)))
        ring.head += 1
        return item

    async def head_write(self, number):
        ring = self.env.rings[number]
        await self.env.registers.write(ring_register(number, RING_HEAD), ring.head & 0xFFFF)

    def head_cycle(self, number, after):
        return self.register_write_cycle(ring_register(number, RING_HEAD), after=after)

    def fetch_cycle(self, item, after):
        address = self.env.rings[item.ring].desc_address(item.index)
        return next(cycle for cycle, low, beats, _ in self.env.memory.model.read_log
                    if cycle > after and low <= address < low + 64 * beats)

    def pick_cycle(self, item, after):
        """Cycle of the pick of a descriptor, taken as the earliest that the rule allows for a lone HEAD write.

        A later real pick moves every pick by the same amount and only weakens the priority check.
        """
        return self.fetch_cycle(item, after) - self.read_delay + 2

    async def race(self, second, target):
        env = self.env
        items = [self.stage(self.job(self.LOW, f"burst{n}")) for n in range(self.BURST)]
        other = self.stage(self.job(second, "other"))
        mark = env.memory.model.cycle

        # Issue the burst's HEAD write, then the second one to land target cycles later
        writing = cocotb.start_soon(self.head_write(self.LOW))
        await ClockCycles(self.clk, max(1, target))
        await self.head_write(second)
        await writing
        await env.settle(items + [other])
        heads = [cycle for cycle, address, _ in self.register_writes
                 if cycle > mark and address == ring_register(self.LOW, RING_HEAD)]
        first_write = heads[0]
        other_write = heads[1] if second == self.LOW else self.head_cycle(second, mark)

        # Check every pick of the low ring against a visible descriptor of the high ring
        picks = sorted((self.pick_cycle(item, mark), item.get_name()) for item in items + [other])
        order = [name for _, name in picks]
        for pick, name in picks if second == self.HIGH else ():
            self.near.add(other_write - pick)
            if name == "other":
                break
            if pick - other_write >= 3:
                env.scoreboard.fail(f"pick {pick - first_write} cycles after the burst went to ring {self.LOW} "
                                    f"although ring {self.HIGH} was written {pick - other_write} cycles before")
        self.logger.info("%s HEAD write %d cycles after the burst's, picks at %s: %s",
                         "high ring" if second == self.HIGH else "same ring", other_write - first_write,
                         [pick - first_write for pick, _ in picks], order)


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
class FlushCancel(QueueTest):
    """An enable or an abort written while a flush runs cancels the rest of it, and a later stop flushes
    nothing."""

    seed = 20
    watchdog_cycles = 300_000
    SLOW_WRITES = (600, 600)

    async def scenario(self):
        env = self.env
        await env.configure_ring(0, size_log2=4)
        await self.enable_during_flush()
        await self.abort_during_flush()
        await self.enable_before_pending_flush()

    async def start_slow_flush(self, name, count):
        """Post count descriptors to the stopped ring and flush them with slow record writes."""
        env = self.env
        await self.ctrl(0, 0)
        await self.wait_stopped(0)
        items = [self.short_job(0, f"{name}{n}", allowed={ST_OK: 0, ST_FLUSHED: 0, ST_ABORTED: 0})
                 for n in range(count)]
        await env.run_jobs(items)
        start = await self.register(0, RING_TAIL)

        # Slow the record writes, so that the flush stops at the record limit of the ring
        env.memory.set_traffic((4, 40), self.SLOW_WRITES, 1.0)
        await self.ctrl(0, CTRL_FLUSH)
        tail, steady = start, 0
        for _ in range(400):
            await ClockCycles(self.clk, 10)
            now = await self.register(0, RING_TAIL)
            steady = steady + 1 if now == tail else 0
            tail = now
            if tail != start and steady >= 10:
                break
        reached = (tail - start) & 0xFFFF
        assert 0 < reached < count, f"flush of {count} descriptors at {reached} when it was to be cancelled"
        return items, reached

    async def enable_during_flush(self):
        env = self.env
        items, reached = await self.start_slow_flush("flush-enable", 14)
        await env.enable_ring(0)
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await env.settle(items)
        statuses = [item.result["status"] for item in items]
        if runs(statuses) != [ST_FLUSHED, ST_OK]:
            env.scoreboard.fail(f"statuses {statuses} after an enable cut a flush, expected flushed then ok")
        for item in items:
            if item.result["status"] == ST_FLUSHED:
                self.check_empty_record(item)
        self.logger.info("enable during a flush at %d of %d: %d flushed, the rest ran", reached, len(items),
                         statuses.count(ST_FLUSHED))

    async def abort_during_flush(self):
        env = self.env
        items, reached = await self.start_slow_flush("flush-abort", 14)
        await self.ctrl(0, CTRL_ABORT)
        self.set_traffic(*self.memory_latency, self.memory_ready)
        status = await self.wait_stopped(0)
        await ClockCycles(self.clk, 200)
        ended = [item for item in items if item.completed]
        tail = await self.register(0, RING_TAIL)
        if status & STATE_MASK == STATE_RUNNING or tail != (items[0].index + len(ended)) & 0xFFFF:
            env.scoreboard.fail(f"STATUS {status:#x} and TAIL {tail} after the abort with {len(ended)} records, "
                                f"expected a stopped ring with TAIL just past them")
        if ended != items[:len(ended)] or not 0 < len(ended) < len(items):
            env.scoreboard.fail(f"{len(ended)} of {len(items)} descriptors ended after an abort cut the flush")

        # Descriptors read by the flush before the abort may end flushed or aborted
        statuses = [item.result["status"] for item in ended]
        if runs(statuses) not in ([ST_FLUSHED], [ST_ABORTED], [ST_FLUSHED, ST_ABORTED]):
            env.scoreboard.fail(f"statuses {statuses} before the abort took effect")
        for item in ended:
            self.check_empty_record(item)

        # Enable, which runs the descriptors that the flush did not reach
        await env.enable_ring(0)
        await env.settle(items)
        late = [item.result["status"] for item in items[len(ended):]]
        if any(status != ST_OK for status in late):
            env.scoreboard.fail(f"statuses {late} of the descriptors posted past the cut flush")
        self.logger.info("abort during a flush at %d of %d: statuses %s, %d ran after enable", reached,
                         len(items), statuses, len(late))

    async def enable_before_pending_flush(self):
        """A flush written to a running ring waits behind its jobs, an enable cancels it, and a stop later on must
        not resume it."""
        env = self.env
        await env.enable_ring(0)
        allowed = {ST_OK: 0, ST_FLUSHED: 0}
        items = [self.long_job(0, f"pending{n}", max_iter=8, allowed=allowed) for n in range(3)]
        items += [self.short_job(0, f"behind{n}", allowed=allowed) for n in range(9)]
        await env.run_jobs(items)
        await self.wait_read(items[0].desc["in_addr"], items[0].desc["in_addr"] + 64)
        await self.ctrl(0, CTRL_FLUSH)
        await ClockCycles(self.clk, 100)
        await env.enable_ring(0)
        await env.settle(items)
        statuses = [item.result["status"] for item in items]
        if runs(statuses) not in ([ST_OK], [ST_OK, ST_FLUSHED, ST_OK]):
            env.scoreboard.fail(f"statuses {statuses} after an enable cut a pending flush")
        self.logger.info("enable cut a pending flush, statuses %s", statuses)

        # Stop the ring with descriptors still posted, which must stay posted
        later = [self.short_job(0, f"stop{n}") for n in range(12)]
        await env.run_jobs(later)
        await self.ctrl(0, 0)
        await self.wait_stopped(0)
        await ClockCycles(self.clk, 3000)
        ended = [item for item in later if item.completed]
        head = await self.register(0, RING_HEAD)
        tail = await self.register(0, RING_TAIL)
        if ended != later[:len(ended)] or tail != (later[0].index + len(ended)) & 0xFFFF:
            env.scoreboard.fail(f"{len(ended)} jobs ended after a stop, TAIL {tail} HEAD {head}")
        if len(ended) == len(later):
            env.scoreboard.fail("every job ran before the stop took effect, so the stop was not tested")
        await env.enable_ring(0)
        await env.settle(later)
        self.logger.info("stop after the cut flush: %d jobs ran, %d stayed posted and ran after enable",
                         len(ended), len(later) - len(ended))


@pyuvm.test()
class ErrorRingFlush(QueueTest):
    """A flush of a ring in the error state that holds eight records makes no progress and blocks no other ring,
    and enabling the ring cancels it."""

    seed = 21
    watchdog_cycles = 300_000
    SLOW_WRITES = (2500, 2500)

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(0, size_log2=4)
        await env.configure_ring(1, size_log2=4)

        # Fail the first record write after the ring has taken eight jobs
        env.memory.set_traffic((4, 40), self.SLOW_WRITES, 1.0)
        slot = ring.cpl_address(ring.head)
        error = env.memory.model.add_error(slot, slot + 64, reads=False, count=1)
        held = [self.short_job(0, f"held{n}") for n in range(RECORD_LIMIT)]
        posted = [self.short_job(0, f"posted{n}") for n in range(4)]
        await env.run_jobs(held + posted)
        for _ in range(4000):
            status = await env.ring_status(0)
            if status & STATE_MASK == STATE_ERROR:
                break
            await ClockCycles(self.clk, 20)
        assert status & STATE_MASK == STATE_ERROR and error.hits == 1, f"ring 0 STATUS {status:#x}"
        self.set_traffic(*self.memory_latency, self.memory_ready)
        err_slot = await self.register(0, RING_ERR_SLOT)
        if (status >> 8 & 0xF, err_slot) != (CAUSE_CPL_WRITE, held[0].index):
            env.scoreboard.fail(f"STATUS {status:#x} ERR_SLOT {err_slot} after the record write error")
        await ClockCycles(self.clk, 2000)
        tail = await self.register(0, RING_TAIL)
        cpl_head = await self.register(0, RING_CPL_HEAD)
        assert (tail - cpl_head) & 0xFFFF == RECORD_LIMIT, \
            f"the ring holds {(tail - cpl_head) & 0xFFFF} records in the error state, the test needs eight"
        self.logger.info("ring 0 in the error state with %d records held, TAIL %d", RECORD_LIMIT, tail)

        # Flush the ring, and run jobs on a second ring while the flush is stuck
        mark = env.memory.model.cycle
        done = [item for item in held + posted if item.completed]
        await self.ctrl(0, CTRL_FLUSH)
        others = [self.short_job(1, f"other{n}") for n in range(6)]
        running = cocotb.start_soon(self.run_and_wait(others))
        await First(running, ClockCycles(self.clk, 30_000))
        if not running.done():
            env.scoreboard.fail("jobs of ring 1 stopped while the flush of ring 0 was held")
            await running
        await ClockCycles(self.clk, 1000)
        status = await env.ring_status(0)
        now = await self.register(0, RING_TAIL)
        fetched = [index for number, index in self.descriptor_fetches(mark) if number == 0]
        if now != tail or status & STATE_MASK != STATE_ERROR or \
                any(item.completed for item in held + posted if item not in done):
            env.scoreboard.fail(f"flush of a full ring in the error state moved: TAIL {tail} to {now}, "
                                f"STATUS {status:#x}")
        self.logger.info("flush made no progress while ring 1 ran %d jobs, %d descriptor reads of ring 0",
                         len(others), len(fetched))

        # Enable, which cancels the flush and writes the failed and held records
        self.allow_rewrite(0, held[0].index, done)
        await env.enable_ring(0)
        await env.settle(held + posted)
        statuses = [item.result["status"] for item in held + posted]
        if any(status != ST_OK for status in statuses):
            env.scoreboard.fail(f"statuses {statuses} after the enable that cancelled the flush")
        self.logger.info("enable cancelled the flush: %d held records written, %d posted jobs ran", len(held),
                         len(posted))

    def allow_rewrite(self, ring, failed, written):
        """Accept a second, identical write of each record that landed behind the failed one.

        Records are issued without waiting for the B response of the record before, so a later record can land
        before the failed write puts the ring in the error state. The block writes it again after the enable.
        CPL_HEAD never covered it in between, so software sees the records in order either way.
        """
        scoreboard = self.env.scoreboard
        record_written = scoreboard.record_written
        repeated = {(ring, item.index): item for item in written}
        scoreboard.last_index[ring] = (failed - 1) & 0xFFFF
        if repeated:
            self.logger.info("records of index %s landed behind the failed one", sorted(i for _, i in repeated))

        def check(ring_state, slot, word, cycle):
            fields = model_job.unpack_record(word)
            item = repeated.pop((ring_state.number, fields["desc_index"]), None)
            if item is None:
                record_written(ring_state, slot, word, cycle)
                return
            if fields != item.result:
                scoreboard.fail(f"{item}: record written again after the enable with other fields")
            scoreboard.last_index[ring_state.number] = fields["desc_index"]
            self.logger.info("record of %s written again after the enable", item)

        scoreboard.record_written = check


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


@pyuvm.test()
class InterruptClearRace(QueueTest):
    """A W1C clears a completion bit whose record is not yet consumed, a W1C in the cycle a record sets its bit
    loses, and a W1C in any later cycle clears it."""

    seed = 19
    register_pause = 0.0
    watchdog_cycles = 150_000
    SPAN = 6

    async def scenario(self):
        env = self.env
        driver = env.driver
        driver.stop_service()
        ring = await env.configure_ring(0)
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
        await driver.consume(ring)
        await write(REG_IRQ_STATUS, 0x1)

        # Fix the memory timing, so that the record's B response follows its write address by a set delay
        env.memory.set_traffic((4, 4), (40, 40), 1.0)

        # Measure the delay from a record's B response to the rise of irq
        item = self.short_job(0, "calibrate")
        mark = env.memory.model.cycle
        await env.run_jobs([item])
        slot = ring.cpl_address(item.index)
        address_cycle = await self.wait_write(slot, slot + 64, after=mark)
        await env.settle([item])
        await ClockCycles(self.clk, 30)
        response = item.result_cycle - address_cycle
        set_delay = min(cycle for cycle in self.irq_rises if cycle >= item.result_cycle) - item.result_cycle

        # Measure the delay from an accepted W1C to the fall of irq
        mark = env.memory.model.cycle
        await write(REG_IRQ_STATUS, 0x1)
        await ClockCycles(self.clk, 10)
        accepted = self.register_write_cycle(REG_IRQ_STATUS, after=mark)
        clear_delay = min(cycle for cycle in self.irq_falls if cycle >= accepted) - accepted
        await driver.consume(ring)

        # Measure the delay from the call of a write to its acceptance
        mark = env.memory.model.cycle
        await write(REG_IRQ_STATUS, 0x1)
        issue_delay = self.register_write_cycle(REG_IRQ_STATUS, after=mark) - mark

        # Place the set and the clear on one time base through irq, which follows the bit with one fixed delay.
        # A W1C accepted up to last_kept cycles after B meets the set in its own cycle or before it.
        last_kept = set_delay - clear_delay
        centre = response + last_kept - issue_delay
        self.logger.info("B response %d cycles after the record address, irq rises %d cycles after B and falls %d "
                         "cycles after a W1C, so a W1C up to %d cycles after B must leave the bit set",
                         response, set_delay, clear_delay, last_kept)

        # Sweep a W1C of ring 0 across the cycle its record sets the bit
        results = {}
        for offset in range(centre - self.SPAN, centre + self.SPAN):
            item = self.short_job(0, f"race{offset}")
            mark = env.memory.model.cycle
            await env.run_jobs([item])
            slot = ring.cpl_address(item.index)
            address_cycle = await self.wait_write(slot, slot + 64, after=mark)
            await ClockCycles(self.clk, max(1, offset - (env.memory.model.cycle - address_cycle)))
            issued = env.memory.model.cycle
            await write(REG_IRQ_STATUS, 0x1)
            await env.settle([item])
            await ClockCycles(self.clk, 30)
            relative = self.register_write_cycle(REG_IRQ_STATUS, after=issued) - item.result_cycle
            kept = bool(self.dut.irq.value)
            status = await read(REG_IRQ_STATUS)
            if kept != bool(status & 1):
                env.scoreboard.fail(f"irq {int(kept)} with IRQ_STATUS {status:#x}")
            if not any(cycle >= item.result_cycle for cycle in self.irq_rises):
                env.scoreboard.fail(f"W1C {relative} cycles after B: the record never raised irq")
            if kept != (relative <= last_kept):
                env.scoreboard.fail(f"W1C accepted {relative} cycles after the record's B response "
                                    f"{'left the bit set' if kept else 'cleared the bit'}")
            results[relative] = kept
            await write(REG_IRQ_STATUS, 0x1)
            await driver.consume(ring)
            await ClockCycles(self.clk, 5)

        # Check that the sweep reached both sides of the set
        self.logger.info("W1C cycles after B and whether the bit stayed set: %s", sorted(results.items()))
        if last_kept not in results or last_kept + 1 not in results:
            env.scoreboard.fail(f"the sweep missed the cycle of the set or the one after it: {sorted(results)}")
        self.logger.info("W1C sweep over %d offsets matches the rule at every offset", len(results))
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

