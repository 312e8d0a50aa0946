"""Lookaside top tests of the core lane halves at a reduced lane count"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import pyuvm
from cocotb.triggers import ClockCycles

from tb.axi_mem import DECERR, SLVERR
from tb.top_env import CTRL_ABORT, RING_CTRL, STATE_STOPPED, ring_register
from tb.top_jobs import PH_HARQ_RD, ST_ABORTED, ST_OK, ST_RD_ERR
from tb.top_traffic import TrafficLog, peak
from top_base import TopTest

BG1, BG2 = 0, 1
RINGS = (0, 1)

# Graphs and lifting sizes of the mixed stream, from the smallest lifting size up to the lane count
STREAMS = ((BG1, 64), (BG2, 64), (BG1, 2), (BG2, 7), (BG1, 13), (BG2, 24), (BG1, 40), (BG2, 52))


class HalvesTest(TopTest):
    """Top test on two decode rings that logs how many jobs the decode path held at once."""

    watchdog_cycles = 250_000

    async def start_rings(self):
        for ring in RINGS:
            await self.env.configure_ring(ring, size_log2=4)
        self.traffic = TrafficLog(self.env.memory.model)

    def random_fields(self):
        """Per-block controls that each lane half keeps for its own code block."""
        rng = self.rng
        harq = rng.random() < 0.5
        return dict(max_iter=rng.randint(3, 8), et_en=int(rng.random() < 0.5), shift=rng.randrange(4),
                    offset=rng.randrange(4), harq_en=int(harq), new_data=int(not harq or rng.random() < 0.3),
                    sigma=rng.uniform(6.0, 12.0))

    def log_jobs(self, items):
        for item in items:
            result = item.result
            self.logger.info("%s: BG%d Zc %d K' %d F %d, %d iterations, status %d, TB CRC %d", item,
                             2 if item.tbp["BG2"] else 1, item.tbp["ZC"], item.tbp["KPRIME"], item.tbp["F"],
                             result["iter_max"], result["status"], result["tb_crc_ok"])
        self.logger.info("up to %d jobs between their soft-bit read and their decoded-TB write",
                         peak(self.traffic.held(items)))


@pyuvm.test()
class PairedSingleBlocks(HalvesTest):
    """Single-block jobs of one lifting size back to back on two rings, so that blocks of different jobs pair in
    the cores, with the iteration limits, shift, offset, K' and HARQ use of each job drawn at random."""

    seed = 31

    async def scenario(self):
        await self.start_rings()
        items = [self.block_job(RINGS[number % 2], BG1, 64, self.rng.uniform(0.4, 0.8), name=f"paired{number}",
                                **self.random_fields()) for number in range(16)]
        await self.run_and_wait(items)
        self.log_jobs(items)
        self.logger.info("%d single-block jobs at Zc 64 matched the model", len(items))


@pyuvm.test()
class MixedStreams(HalvesTest):
    """Single-block jobs of both base graphs and several lifting sizes in one job stream, in runs of one to three
    jobs, so that the cores change stream between runs and within the runs blocks pair."""

    seed = 32

    async def scenario(self):
        await self.start_rings()
        items = []
        while len(items) < 18:
            bg2, zc = self.rng.choice(STREAMS)
            for _ in range(self.rng.randint(1, 3)):
                number = len(items)
                items.append(self.block_job(RINGS[number % 2], bg2, zc, self.rng.uniform(0.3, 0.8),
                                            name=f"stream{number}", **self.random_fields()))
        order = [(2 if item.tbp["BG2"] else 1, item.tbp["ZC"]) for item in items]
        self.logger.info("stream of graph and lifting size: %s", order)
        await self.run_and_wait(items)
        self.log_jobs(items)
        changes = sum(first != second for first, second in zip(order, order[1:]))
        self.logger.info("%d jobs with %d changes of graph or lifting size matched the model", len(items), changes)


@pyuvm.test()
class HarqFetchErrorPaired(HalvesTest):
    """A SLVERR on one ring's HARQ fetch and a DECERR on the other's, among jobs that keep every half busy; each
    failing job reports its error and the jobs after it on its ring complete."""

    seed = 33

    async def scenario(self):
        await self.start_rings()
        env = self.env
        items, failing = [], []
        for number in range(12):
            ring = RINGS[number % 2]
            fields = dict(harq_en=1, new_data=0, et_en=0, max_iter=self.rng.randint(4, 6))
            bad = number in (4, 7)
            allowed = {ST_RD_ERR: PH_HARQ_RD} if bad else None
            item = self.block_job(ring, BG1, 64, 0.5, name=f"harq{number}", allowed=allowed, **fields)
            if bad:
                resp = SLVERR if ring == RINGS[0] else DECERR
                harq = item.desc["harq_addr"]
                env.memory.model.add_error(harq, harq + item.tbp["NCB"], resp, writes=False, owner=item)
                failing.append((item, resp))
            items.append(item)
        await self.run_and_wait(items)
        self.log_jobs(items)

        # Check the response of each failure and the job after it on its ring
        for item, resp in failing:
            seen = tuple(item.result[name] for name in ("status", "phase", "resp"))
            if seen != (ST_RD_ERR, PH_HARQ_RD, resp):
                env.scoreboard.fail(f"{item}: status, phase and resp {seen}, expected {(ST_RD_ERR, PH_HARQ_RD, resp)}")
        for bad, _ in failing:
            after = next(item for item in items[items.index(bad) + 1:] if item.ring == bad.ring)
            if after.result["status"] != ST_OK or after.result_cycle < bad.result_cycle:
                env.scoreboard.fail(f"{after}: status {after.result['status']} after the HARQ fetch error of {bad}")
            self.logger.info("%s failed on its HARQ fetch, %s behind it on ring %d completed ok", bad, after, bad.ring)


@pyuvm.test()
class AbortBesidePartner(HalvesTest):
    """Abort one ring while each core decodes one of its blocks beside a block of the other ring. The other ring's
    jobs complete as without the abort, and a job on the aborted ring completes after it is enabled again."""

    seed = 34

    async def scenario(self):
        await self.start_rings()
        env = self.env
        victim, bystander = RINGS
        items, victims, bystanders = [], [], []
        for number in range(2):
            victims.append(self.block_job(victim, BG1, 64, 0.5, name=f"victim{number}", et_en=0, max_iter=31,
                                          harq_en=number, allowed={ST_ABORTED: 0}))
            bystanders.append(self.block_job(bystander, BG1, 64, 0.5, name=f"bystander{number}", et_en=0,
                                             max_iter=12, harq_en=1 - number))
            items += [victims[-1], bystanders[-1]]
        behind = self.block_job(victim, BG2, 64, 0.5, name="victim-behind", allowed={ST_ABORTED: 0, ST_OK: 0})
        await env.run_jobs(items + [behind])

        # Abort once the soft bits of all four blocks have been read and every block has had time to join
        last = bystanders[-1]
        last_byte = last.desc["in_addr"] + len(last.data) - 1
        while not any(address <= last_byte < address + 64 * beats
                      for _, address, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 20)
        await ClockCycles(self.clk, 800)
        done = [item for item in items if item.completed]
        assert not done, f"{done[0]} completed before the abort, so no block decoded beside a victim"
        self.logger.info("abort ring %d at cycle %d with four blocks in the cores", victim, env.memory.model.cycle)
        await env.registers.write(ring_register(victim, RING_CTRL), CTRL_ABORT)
        await env.settle(victims + [behind])
        status = await env.ring_status(victim)
        while status & 0x10:
            status = await env.ring_status(victim)
        assert status & 3 == STATE_STOPPED, f"ring state {status & 3} after abort"
        await env.settle(bystanders)
        for item in bystanders:
            self.logger.info("%s completed after the abort with %d iterations, as the model gives", item,
                             item.result["iter_max"])

        # Enable the ring again and run a job on it
        await env.enable_ring(victim)
        after = self.block_job(victim, BG1, 64, 0.5, name="after-abort", harq_en=1)
        await self.run_and_wait([after])
        self.log_jobs(items + [behind, after])
