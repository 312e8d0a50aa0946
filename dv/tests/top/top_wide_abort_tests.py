"""Lookaside abort of code blocks waiting ahead of rate recovery"""
import sys
from collections import deque
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import params as model_params
from tb.axi_mem import BEAT
from tb.top_env import CTRL_ABORT, RING_CTRL, ring_register, strobe_runs
from tb.top_jobs import ST_ABORTED, ST_OK, harq_blocks, sizes_with_blocks
from tb.top_traffic import TrafficLog, overlaps
from top_queue_base import QueueTest

RING = 0
PRIORITY = 3
BG2 = 1
ZC = 320

# Abort offsets in cycles from the first soft-bit beat of the first job. From about 0 to 680 cycles rate recovery
# holds a code block of the set, its setup stage the next and the dispatcher's output the one after. Each offset
# costs about 1 s of processor time at 384 lanes.
ISSUE_OFFSET = 282
OFFSETS = sorted({ISSUE_OFFSET, *range(50, 700, 100)})


class ReadBeats:
    """Address of every R beat on the manager port, paired with its burst through the read ID."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.open = {}
        self.watches = []
        cocotb.start_soon(self._run())

    def watch(self, low, high):
        """Cycles of the beats that fall in [low, high) from now on."""
        cycles = []
        self.watches.append((low, high, cycles))
        return cycles

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
                self.open.setdefault(int(dut.m_axi_arid.value), deque()).append([int(dut.m_axi_araddr.value), 0])
            if dut.m_axi_rvalid.value and dut.m_axi_rready.value:
                bursts = self.open[int(dut.m_axi_rid.value)]
                address = bursts[0][0] + BEAT * bursts[0][1]
                bursts[0][1] += 1
                if dut.m_axi_rlast.value:
                    bursts.popleft()
                for low, high, cycles in self.watches:
                    if address < high and low < address + BEAT:
                        cycles.append(self.model.cycle)


class HeldBlockAbort(QueueTest):
    """Posts a set of multi-block HARQ jobs on a stopped ring, enables it, aborts it a given number of cycles after
    the first soft-bit beat returns, and checks that each job ran a prefix of its code blocks."""

    seed = 60
    watchdog_cycles = 400_000
    offsets = OFFSETS
    register_pause = 0.0

    async def scenario(self):
        env = self.env
        await env.configure_ring(RING, size_log2=4, priority=PRIORITY)
        await self.ctrl(RING, PRIORITY << 4)
        self.start_monitors()
        self.traffic = TrafficLog(env.memory.model)
        self.reads = ReadBeats(self.dut, env.memory.model)
        self.sizes = [a for a in sizes_with_blocks(BG2, self.blocks, self.lanes)
                      if model_params.code_block_sizes(a, BG2)["zc"] == ZC]
        self.lag = 2
        self.points = []
        for offset in self.offsets:
            await self.sweep_point(offset)
        self.summarize()

    def jobs(self):
        raise NotImplementedError

    def job(self, name):
        a = self.rng.choice(self.sizes)
        item = self.decode_job(RING, BG2, a, self.coded_bits, qm=4, harq_en=1, new_data=1, harq_fmt=0, et_en=0,
                               pool_en=0, max_iter=2, name=name, allowed={ST_ABORTED: 0, ST_OK: 0})
        tbp = item.tbp
        assert (tbp["C"], tbp["ZC"]) == (self.blocks, ZC), f"{item}: derived {tbp}"
        return item

    async def sweep_point(self, offset):
        env = self.env
        model = env.memory.model
        items = self.jobs()
        soft = [self.reads.watch(item.desc["in_addr"], item.desc["in_addr"] + len(item.data)) for item in items]

        # Post the jobs on the stopped ring, then enable it
        await env.run_jobs(items)
        await env.enable_ring(RING, PRIORITY)
        while not soft[0]:
            await RisingEdge(self.clk)
        first = soft[0][0]

        # Write abort with enable 0 so that it is accepted offset cycles after the first soft-bit beat
        while model.cycle < first + offset - self.lag:
            await RisingEdge(self.clk)
        launched = model.cycle
        await self.ctrl(RING, CTRL_ABORT | PRIORITY << 4)
        aborted = self.register_write_cycle(ring_register(RING, RING_CTRL), after=launched - 1)
        self.lag = aborted - launched
        await env.settle(items)
        await self.wait_stopped(RING)

        outcome = [self.check_prefix(item, aborted) for item in items]
        self.points.append((aborted - first, outcome))
        self.logger.info("abort %d cycles after the first soft-bit beat (asked %d): %s", aborted - first, offset,
                         "; ".join(self.describe(item, result) for item, result in zip(items, outcome)))

    def harq_traffic(self, item):
        """HARQ bytes written back, write bursts, first write address cycle and fetch beats of each code block."""
        length = item.harq_bytes
        found = []
        for base, _ in harq_blocks(item):
            written, bursts, start = 0, 0, None
            for burst in self.traffic.writes:
                if not overlaps(base, base + length, burst["addr"], burst["beats"]):
                    continue
                bursts += 1
                start = burst["aw_cycle"] if start is None else min(start, burst["aw_cycle"])
                for beat, (_, strobe) in enumerate(burst["data"]):
                    for low, high in strobe_runs(burst["addr"] + BEAT * beat, strobe):
                        written += max(0, min(high, base + length) - max(low, base))
            fetched = sum(beats for _, address, beats, _ in self.env.memory.model.read_log
                          if overlaps(base, base + length, address, beats))
            found.append({"written": written, "bursts": bursts, "start": start, "fetched": fetched})
        return found

    def check_prefix(self, item, aborted):
        """Check that code blocks 0 to m - 1 ran whole and m to C - 1 left no trace, for the m the ports show."""
        fail = self.env.scoreboard.fail
        count = item.tbp["C"]
        length = item.harq_bytes
        blocks = self.harq_traffic(item)
        m = next((r for r, seen in enumerate(blocks) if not seen["written"] and not seen["fetched"]), count)

        # Check the blocks that ran
        for r in range(m):
            if blocks[r]["written"] != length:
                fail(f"{item}: code block {r} started but wrote back {blocks[r]['written']} of {length} HARQ bytes")

        # Check the blocks after the first one left alone
        for r in range(m, count):
            seen = blocks[r]
            if seen["written"] or seen["fetched"]:
                fail(f"{item}: abort accepted at cycle {aborted}; code block {m} has no HARQ transfer (m = {m}), "
                     f"yet code block {r} had {seen['written']} of {length} HARQ bytes written back in "
                     f"{seen['bursts']} bursts from cycle {seen['start']} ({seen['start'] - aborted:+d} cycles from "
                     f"the abort) and {seen['fetched']} beats fetched")

        # Check the record and the output against m
        result = item.result
        key = (item.ring, item.index)
        if result["status"] == ST_ABORTED and m and result["C"] != count:
            fail(f"{item}: {m} code blocks ran but the aborted record gives C {result['C']}")
        if result["status"] == ST_ABORTED and result["C"]:
            missing = [r for r in range(m, count) if not result["fail_map"] >> r & 1]
            if missing:
                fail(f"{item}: code blocks {missing} did not run but fail_map {result['fail_map']:#x} counts them good")
        if m < count and result["tb_crc_ok"]:
            fail(f"{item}: tb_crc_ok set with code blocks {m} to {count - 1} not run")
        output = self.env.scoreboard.out_bytes[key]

        # Check that the record followed every B response of the job
        slot = self.env.rings[item.ring].cpl_address(item.index)
        record = next(cycle for cycle, address in reversed(self.write_addresses) if address == slot)
        last_b = max((burst["b_cycle"] for burst in self.traffic.writes for low, high in self.job_ranges(item)
                      if overlaps(low, high, burst["addr"], burst["beats"])), default=None)
        if last_b is not None and record <= last_b:
            fail(f"{item}: record address at cycle {record}, last write response of the job at cycle {last_b}")
        starts = [None if seen["start"] is None else seen["start"] - aborted for seen in blocks]
        return {"m": m, "starts": starts, "status": result["status"], "output": output}

    @staticmethod
    def job_ranges(item):
        desc = item.desc
        return [(base, base + item.harq_bytes) for base, _ in harq_blocks(item)] + \
            [(desc["out_addr"], desc["out_addr"] + item.out_length)]

    @staticmethod
    def describe(item, result):
        starts = ", ".join("none" if start is None else f"{start:+d}" for start in result["starts"])
        return (f"{item.get_name()} status {result['status']}, m {result['m']}, write-back starts from the abort "
                f"[{starts}], {result['output']} output bytes")

    def summarize(self):
        """Log the offsets at which a block behind a dropped one was written back, and require that some abort
        landed while rate recovery combined a block with at least two more blocks of the set behind it."""
        hits, reachable = [], []
        for actual, outcome in self.points:
            if any(any(start is not None for start in result["starts"][result["m"]:]) for result in outcome):
                hits.append(actual)
            starts = [start for result in outcome for start in result["starts"]]
            combining = [r for r, start in enumerate(starts) if start is not None and start <= 0]
            if combining and len(starts) - combining[-1] > 2:
                reachable.append(actual)
        self.logger.info("%d abort offsets; a block written back behind a dropped one at offsets %s",
                         len(self.points), hits)
        self.logger.info("offsets with two or more blocks behind the one being combined at the abort: %s",
                         reachable)
        if not reachable:
            self.env.scoreboard.fail("no abort landed with a code block left to wait at the dispatcher")


@pyuvm.test()
class AbortFourBlockSweep(HeldBlockAbort):
    """A BG2 TB of four code blocks at Zc 320 (E 3,724 and 3,728), HARQ new data, aborted across the soft-bit
    read and rate recovery."""

    blocks = 4
    coded_bits = 14908

    def jobs(self):
        return [self.job("four-blocks")]


@pyuvm.test()
class AbortTwoBlockPairSweep(HeldBlockAbort):
    """Two BG2 TBs of two code blocks each at Zc 320, posted together and aborted across their soft-bit reads."""

    blocks = 2
    coded_bits = 7456

    def jobs(self):
        return [self.job("lead"), self.job("target")]
