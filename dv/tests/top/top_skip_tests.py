"""Lookaside layer-skipping tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import numpy as np
import pyuvm

from nrv_model import decoder
from nrv_model import job as model_job
from tb.top_jobs import JobItem, coded_bits, coded_length, decode_descriptor, noisy_llrs, sizes_at
from top_base import TopTest

BG1, BG2 = 0, 1
RINGS = (0, 1)
REG_STAT_SKIPPED = 0x034
REG_STAT_LEFT_OUT = 0x038
# A field cut to four bits would read 31 as 15
NARROW_THR = {31: 15}


def block_text(item):
    tbp = item.tbp
    block = item.expected["blocks"][0]
    return (f"BG{2 if tbp['BG2'] else 1} Zc {tbp['ZC']} skip_thr {item.desc['skip_thr']} et_en {item.desc['et_en']} "
            f"max_iter {item.desc['max_iter']}: {block['iterations']} iterations, {block['skipped_layers']} skipped "
            f"layers")


def edge_skips(item):
    """Skipped layer processings of a single-block job at the first and at the last position of the layer order.

    The model is run again with its trace on, for the log only.
    """
    desc = item.desc
    block = item.expected["blocks"][0]
    bg = 2 if item.tbp["BG2"] else 1
    order = decoder.layer_order(bg)
    ends = {order[0]: 0, order[-1]: 0}

    def trace(iteration, frames, row, skipped, *_):
        if row in ends:
            ends[row] += int(skipped[0])

    channel = decoder.quantize(block["llr"], block["filler"], desc["shift"])
    decoder.decode_batch(channel[None, :], bg, item.tbp["ZC"], desc["max_iter"], desc["offset"], bool(desc["et_en"]),
                         skip_thr=desc["skip_thr"], trace=trace)
    return ends[order[0]], ends[order[-1]]


class SkipTest(TopTest):
    """Decode jobs with skip_thr in the descriptor, chosen so that the model's skip counts depend on it."""

    watchdog_cycles = 200_000

    def build_phase(self):
        super().build_phase()
        self.skipped_total = 0

    def model_block(self, desc, soft, skip_thr):
        result = model_job.decode_job(dict(desc, skip_thr=skip_thr), np.frombuffer(soft, dtype=np.uint8),
                                      lanes=self.lanes)
        return result["blocks"][0]

    def skip_job(self, ring, bg2, zc, skip_thr, name, want, rates=(0.35, 0.75), sigmas=(6.0, 16.0), attempts=40,
                 **fields):
        """A single-block job at lifting size zc whose model results under other thresholds satisfy want.

        want gets a function from a threshold to the model's block result and says whether the job is kept.
        """
        for _ in range(attempts):
            a = self.rng.choice(sizes_at(bg2, zc, self.lanes))
            g = coded_length(a, self.rng.uniform(*rates))
            desc = decode_descriptor(0, bg2, a, g, **fields)
            tb = self.tb_bytes(a)
            soft = noisy_llrs(self.rng, coded_bits(desc, tb, self.lanes), 24.0, self.rng.uniform(*sigmas))
            results = {}

            def outcome(value):
                if value not in results:
                    results[value] = self.model_block(desc, soft, value)
                return results[value]

            if want(skip_thr, outcome):
                break
        else:
            raise AssertionError(f"{name}: no BG{bg2 + 1} Zc {zc} job in {attempts} tries meets its skip condition")

        # Post it under a tag of its own
        desc = decode_descriptor(self.next_tag(), bg2, a, g, **fields)
        desc["skip_thr"] = skip_thr
        item = JobItem(name, desc, soft)
        item.tb = tb
        return self.env.place_decode(item, ring)

    def expected_skips(self, items):
        return sum(item.expected["blocks"][r]["skipped_layers"] for item in items for r in item.decoded)

    async def read_skip_counters(self):
        registers = self.env.registers
        return await registers.read(REG_STAT_SKIPPED), await registers.read(REG_STAT_LEFT_OUT)

    def log_jobs(self, items):
        for item in items:
            self.logger.info("%s: %s", item, block_text(item))


def skips(skip_thr, outcome):
    """Skipped layers at the threshold, and a different count at the value a four-bit field would hold."""
    count = outcome(skip_thr)["skipped_layers"]
    narrow = NARROW_THR.get(skip_thr)
    return count > 0 and (narrow is None or outcome(narrow)["skipped_layers"] != count)


def would_skip(skip_thr, outcome):
    """With skipping off, a job that would skip layers at the recommended threshold."""
    return outcome(4)["skipped_layers"] > 0


def stops_later(skip_thr, outcome):
    """With early termination on, skipping changes the iterations the code block runs."""
    return outcome(skip_thr)["skipped_layers"] > 0 and outcome(skip_thr)["iterations"] != outcome(0)["iterations"]


def anything(skip_thr, outcome):
    return True


@pyuvm.test()
class ThresholdsOnTwoRings(SkipTest):
    """Jobs with skipping off on both rings leave both counters at zero. Then runs of one graph and lifting size
    mix skip_thr 0, 1, 4 and 31 on two rings, so that code blocks with and without skipping share a core, and
    STAT_SKIPPED equals the model's skipped layers of every code block."""

    seed = 41

    async def scenario(self):
        env = self.env
        for ring in RINGS:
            await env.configure_ring(ring, size_log2=4)

        # Run jobs with skipping off that would skip at the recommended value
        plan = ((BG1, 64, 0), (BG2, 64, 1), (BG2, 40, 0), (BG1, 24, 1))
        items = [self.skip_job(ring, bg2, zc, 0, f"off{number}", would_skip, et_en=0, max_iter=8)
                 for number, (bg2, zc, ring) in enumerate(plan)]
        await self.run_and_wait(items)
        self.log_jobs(items)
        skipped, left_out = await self.read_skip_counters()
        if (skipped, left_out) != (0, 0):
            env.scoreboard.fail(f"skip_thr 0 on every job: STAT_SKIPPED reads {skipped} and STAT_LEFT_OUT "
                                f"{left_out}, expected 0 and 0")
        self.logger.info("%d jobs with skipping off left both counters at zero", len(items))

        # Run mixed thresholds in runs of one graph and lifting size
        runs = (
            ((BG1, 64), ((4, skips, dict(et_en=0, max_iter=8)), (0, anything, dict(et_en=0, max_iter=8)),
                         (31, skips, dict(et_en=0, max_iter=6, harq_en=1)), (1, stops_later, dict(et_en=1)))),
            ((BG2, 40), ((0, anything, dict(et_en=1, harq_en=1)), (1, skips, dict(et_en=0, max_iter=9)),
                         (4, stops_later, dict(et_en=1, max_iter=10)), (31, skips, dict(et_en=0, max_iter=8)))),
            ((BG2, 64), ((4, skips, dict(et_en=0, max_iter=7, offset=2)), (4, skips, dict(et_en=0, max_iter=8)),
                         (1, anything, dict(et_en=1, shift=2)), (0, anything, dict(et_en=0, max_iter=5)))),
            ((BG1, 24), ((31, skips, dict(et_en=0, max_iter=8, shift=0)), (0, anything, dict(et_en=1)),
                         (4, stops_later, dict(et_en=1, harq_en=1)))),
        )
        mixed = []
        for (bg2, zc), jobs in runs:
            for skip_thr, want, fields in jobs:
                number = len(mixed)
                mixed.append(self.skip_job(RINGS[number % 2], bg2, zc, skip_thr, f"mixed{number}", want, **fields))
        await self.run_and_wait(mixed)
        self.log_jobs(mixed)

        # Check the counters against the records and the model
        await env.scoreboard.check_counters()
        skipped, left_out = await self.read_skip_counters()
        expected = self.expected_skips(items + mixed)
        if skipped != expected:
            env.scoreboard.fail(f"STAT_SKIPPED reads {skipped}, the model skips {expected} layer processings")
        self.logger.info("STAT_SKIPPED %d (model %d), STAT_LEFT_OUT %d", skipped, expected, left_out)


@pyuvm.test()
class LeftOutAlone(SkipTest):
    """Jobs posted one at a time, early termination off, so that each core holds at most one code block at a
    time and no stream pauses. STAT_SKIPPED then grows by the model's skipped layers, and STAT_LEFT_OUT by at most those
    away from the first and last layer of the order, which are never left out."""

    seed = 42

    async def scenario(self):
        env = self.env
        await env.configure_ring(RINGS[0])
        plan = ((BG1, 64, 4, 8), (BG2, 52, 1, 6))
        items = []
        for number, (bg2, zc, skip_thr, max_iter) in enumerate(plan):
            item = self.skip_job(RINGS[0], bg2, zc, skip_thr, f"alone{number}", skips, et_en=0, max_iter=max_iter)
            before = await self.read_skip_counters()
            await self.run_and_wait([item])
            after = await self.read_skip_counters()
            items.append(item)

            # Compare the growth of both counters with the model
            model = item.expected["blocks"][0]["skipped_layers"]
            first, last = edge_skips(item)
            grown = [(after[k] - before[k]) & 0xFFFFFFFF for k in range(2)]
            self.logger.info("%s: %s, of which %d at the first and %d at the last layer of the order; counters grew "
                             "by %d and %d", item, block_text(item), first, last, *grown)
            if grown[0] != model:
                env.scoreboard.fail(f"{item}: STAT_SKIPPED grew by {grown[0]}, the model skips {model}")
            if grown[1] > model - first - last:
                env.scoreboard.fail(f"{item}: decoded alone, STAT_LEFT_OUT grew by {grown[1]}, more than the "
                                    f"{model - first - last} skipped layers away from both ends of the order")
        await env.scoreboard.check_counters()
