"""Lookaside abort and statistics tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model.queues import Statistics
from tb.axi_mem import SLVERR
from tb.top_env import CTRL_ABORT, CTRL_FLUSH, RING_CPL_HEAD, RING_TAIL
from tb.top_jobs import (PH_HARQ_RD, PH_HARQ_WR, PH_OUT_WR, ST_ABORTED, ST_FLUSHED, ST_OK, ST_PARAM_ERR, ST_RD_ERR,
                         ST_WR_ERR)
from top_queue_base import QueueTest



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
class AbortHarqResponsesHeld(QueueTest):
    """Abort a ring while the B responses of its job's HARQ write-back are held for 5,000 cycles: that job and the
    one behind it complete aborted, the first record only after the last held response, and jobs posted after the
    abort reuse the buffer and match the model."""

    seed = 19
    watchdog_cycles = 200_000
    HOLD = 5000

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        await env.configure_ring(0, size_log2=4)
        self.start_monitors()

        # Start a HARQ job with its write responses held, and queue a plain one behind it
        first = self.decode_job(0, 0, 1000, 2400, qm=4, harq_en=1, new_data=1, name="held",
                                allowed={ST_ABORTED: 0})
        behind = self.short_job(0, "behind-held", allowed={ST_ABORTED: 0, ST_OK: 0})
        harq = first.desc["harq_addr"]
        beats = -(-first.tbp["NCB"] // 64)
        hold = memory.hold_writes(harq, harq + 64 * beats, self.HOLD)
        await env.run_jobs([first, behind])

        # Wait until the whole write-back has been sent, then abort. Release the hold first, so that the later
        # jobs on this buffer are answered at the usual latency.
        while sum(burst["beats"] for burst in hold["bursts"]) < beats:
            await ClockCycles(self.clk, 1)
        memory.holds.remove(hold)
        await ClockCycles(self.clk, 20)
        assert not first.completed, "record written with the HARQ write responses still held"
        aborted_at = memory.cycle
        await self.ctrl(0, CTRL_ABORT)
        await self.wait_stopped(0)
        await env.settle([first, behind])

        # Check that the record followed the last held response
        last_b = max(burst["b_cycle"] for burst in hold["bursts"])
        slot = self.victim_slot(first)
        record_aw = next(cycle for cycle, address in self.write_addresses if address == slot)
        self.logger.info("abort at cycle %d, %d held write bursts, last B at cycle %d, record address at cycle %d, "
                         "statuses %s", aborted_at, len(hold["bursts"]), last_b, record_aw,
                         [item.result["status"] for item in (first, behind)])
        assert last_b > aborted_at, "the held responses were given before the abort"
        if record_aw <= last_b:
            env.scoreboard.fail(f"{first}: record addressed at cycle {record_aw}, last HARQ B at cycle {last_b}")
        for item in (first, behind):
            if item.result["status"] == ST_ABORTED and item.result["C"] == 0:
                self.check_empty_record(item)

        # Reuse the buffer for new data after the ring is enabled again, and retransmit once that has completed.
        # The buffer is compared when the record lands, so a retransmission posted earlier could overwrite it first.
        await env.enable_ring(0)
        fresh = self.decode_job(0, 0, 1000, 2400, qm=4, harq_en=1, new_data=1, harq_addr=harq, name="new-data")
        await self.run_and_wait([fresh])
        again = self.decode_job(0, 0, 1000, 2400, tb=fresh.tb, qm=4, harq_en=1, new_data=0, rv=2, harq_addr=harq,
                                name="retransmission")
        await self.run_and_wait([again])
        self.logger.info("after the abort: statuses %s, HARQ buffers equal the model",
                         [item.result["status"] for item in (fresh, again)])

    def victim_slot(self, item):
        return self.env.rings[item.ring].cpl_address(item.index)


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

        # Post mixed jobs on two decode rings and one encode ring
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

        # Count the expected statistics from the model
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
        await self.compare_statistics(stats, "after the mixed jobs")

        # Abort a ring with both cores busy, then flush it
        await env.configure_ring(2, size_log2=4)
        aborted = [self.long_job(2, f"aborted{n}", allowed={ST_ABORTED: 0}) for n in range(3)]
        await env.run_jobs(aborted)
        last = aborted[1].desc["in_addr"] + len(aborted[1].data) - 1
        await self.wait_read(last, last + 1)
        await ClockCycles(self.clk, 1000)
        await self.ctrl(2, CTRL_ABORT)
        await env.settle(aborted)
        await self.wait_stopped(2)
        for item in aborted:
            stats.job(item.result["status"])
        await self.compare_statistics(stats, "after the abort")
        flushed = [self.short_job(2, f"flushed{n}", allowed={ST_FLUSHED: 0}) for n in range(2)]
        await env.run_jobs(flushed)
        await self.ctrl(2, CTRL_FLUSH)
        await env.settle(flushed)
        for item in flushed:
            stats.job(item.result["status"])
        await self.compare_statistics(stats, "after the flush")

        kinds = sorted({item.kind for item in items})
        self.logger.info("statistics match the model after %d jobs of kinds %s", len(items) + 5, kinds)

    async def compare_statistics(self, stats, when):
        """Read the counters once CPL_HEAD covers every record, which is when the last jobs must be counted."""
        for ring in self.env.rings.values():
            while await self.register(ring.number, RING_CPL_HEAD) != ring.head & 0xFFFF:
                await ClockCycles(self.clk, 1)
        measured = await self.read_statistics()
        self.logger.info("statistics %s: %s, model from %s to %s", when, measured, stats.low, stats.high)
        for problem in stats.mismatches(measured):
            self.env.scoreboard.fail(f"{problem} {when}")
