"""Lookaside top tests of the core lane halves at the full lane count"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model import params as model_params
from tb.top_env import CTRL_ABORT, RING_CTRL, STATE_STOPPED, ring_register
from tb.top_jobs import ST_ABORTED
from tb.top_traffic import TrafficLog, overlaps
from top_base import TopTest

BG1, BG2 = 0, 1
VICTIM, BYSTANDER = 0, 1

# Iterations wanted of the last block of the aborted TB, which leaves its half to the partner job
LAST_BLOCK_ITERATIONS = (2, 8)


class WideHalvesTest(TopTest):
    """Top test on two decode rings with the memory traffic of every job logged."""

    watchdog_cycles = 300_000

    async def start_rings(self):
        for ring in (VICTIM, BYSTANDER):
            await self.env.configure_ring(ring, size_log2=4)
        self.traffic = TrafficLog(self.env.memory.model)

    def combined(self, item):
        """Code blocks of a job whose HARQ write-back has been answered in full."""
        ncb = item.tbp["NCB"]
        stride = model_params.harq_stride(ncb)
        done = 0
        for r in range(item.tbp["C"]):
            low = item.desc["harq_addr"] + r * stride
            beats = sum(burst["beats"] for burst in self.traffic.writes
                        if overlaps(low, low + ncb, burst["addr"], burst["beats"]))
            done += beats >= -(-ncb // 64)
        return done

    def log_jobs(self, items):
        for item in items:
            result = item.result
            self.logger.info("%s: BG%d Zc %d C %d, status %d, iterations %d to %d (sum %d), %d blocks failed, "
                             "TB CRC %d", item, 2 if item.tbp["BG2"] else 1, item.tbp["ZC"], item.tbp["C"],
                             result["status"], result["iter_min"], result["iter_max"], result["iter_sum"],
                             result["fail_count"], result["tb_crc_ok"])


@pyuvm.test()
class MultiBlockBothCores(WideHalvesTest):
    """TBs of four and five code blocks back to back on two rings, so that the blocks of one TB decode side by side
    in both halves of both cores, across a change of graph and with the iteration pool on one TB."""

    seed = 41

    async def scenario(self):
        await self.start_rings()
        plans = (
            (VICTIM, BG1, 4, dict(et_en=0, max_iter=6, harq_en=1, new_data=0)),
            (BYSTANDER, BG2, 5, dict(et_en=0, max_iter=6, offset=2)),
            (VICTIM, BG1, 4, dict(pool_en=1, max_iter=3, iter_cap=9, sigma=(6.0, 16.0, 7.0, 16.0))),
            (BYSTANDER, BG1, 4, dict(et_en=1, max_iter=8, harq_en=1, new_data=1, shift=2)),
        )
        items = []
        for number, (ring, bg2, count, fields) in enumerate(plans):
            fields.setdefault("sigma", 11.0)
            items.append(self.split_job(ring, bg2, count, 0.6, name=f"multi{number}", **fields))
        await self.run_and_wait(items)
        self.log_jobs(items)
        blocks = sum(item.tbp["C"] for item in items)
        self.logger.info("%d TBs with %d code blocks matched the model", len(items), blocks)


@pyuvm.test()
class AbortMultiBlockBesideRing(WideHalvesTest):
    """Abort a ring while its TB of four code blocks decodes on both halves of both cores, with a job of the other
    ring decoding beside it. That job completes bit-exact, and a TB on the aborted ring completes after it is
    enabled again."""

    seed = 42

    async def scenario(self):
        await self.start_rings()
        env = self.env
        split = self.hard_tb()
        partner = self.decode_job(BYSTANDER, BG1, 8424, 12672, et_en=0, max_iter=8, harq_en=1, new_data=1,
                                  sigma=11.0, name="beside")
        started = env.memory.model.cycle
        await env.run_jobs([split, partner])

        # Abort once every block of the TB and the partner have been combined and the partner has had time to join.
        # The partner waits for block 3 to converge.
        while self.combined(split) + self.combined(partner) < 5 and env.memory.model.cycle < started + 8000:
            await ClockCycles(self.clk, 50)
        await ClockCycles(self.clk, 700)
        self.logger.info("abort ring %d at cycle %d: %d of 4 blocks of the TB and %d partner block combined, "
                         "partner completed %d", VICTIM, env.memory.model.cycle, self.combined(split),
                         self.combined(partner), partner.completed)
        assert not split.completed and not partner.completed, "a job completed before the abort"
        assert self.combined(split) + self.combined(partner) == 5, "the partner never reached a core beside the TB"
        await env.registers.write(ring_register(VICTIM, RING_CTRL), CTRL_ABORT)
        await env.settle([split])
        status = await env.ring_status(VICTIM)
        while status & 0x10:
            status = await env.ring_status(VICTIM)
        assert status & 3 == STATE_STOPPED, f"ring state {status & 3} after abort"
        await env.settle([partner])
        self.logger.info("partner completed %d cycles after the aborted TB, %d iterations as the model gives",
                         partner.result_cycle - split.result_cycle, partner.result["iter_max"])

        # Enable the ring again and run a TB of four blocks on it
        await env.enable_ring(VICTIM)
        after = self.split_job(VICTIM, BG1, 4, 0.6, name="after-abort", harq_en=1, sigma=10.0)
        await self.run_and_wait([after])
        self.log_jobs([split, partner, after])

    def hard_tb(self):
        """A TB of four blocks whose last block converges after a few iterations and whose other blocks never do."""
        low, high = LAST_BLOCK_ITERATIONS
        for _ in range(4):
            item = self.split_job(VICTIM, BG1, 4, 0.6, name="split", et_en=1, max_iter=31, harq_en=1,
                                  sigma=(40.0, 40.0, 40.0, 11.0), allowed={ST_ABORTED: 0})
            last = item.expected["blocks"][3]
            if last["converged"] and low <= last["iterations"] <= high:
                self.logger.info("aborted TB: A %d, Zc %d, block 3 converges after %d iterations", item.desc["A"],
                                 item.tbp["ZC"], last["iterations"])
                return item
        raise AssertionError(f"block 3 of the aborted TB never converged in {LAST_BLOCK_ITERATIONS} iterations")
