"""Inline abort of code blocks waiting ahead of rate recovery"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import params
from tb import inline_stim
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import command, command_word, derive, either, expect_decode, harq_bytes, harq_stride, transmit
from tb.top_env import strobe_runs
from tb.top_jobs import sizes_with_blocks
from inline_halves_base import CMD_ABORT, REG_CMD_CTRL, ST_ABORTED, expect_aborted, log_outputs

LANES = 384
BG2 = 1
ZC = 320
HARQ_BASE = 0x20000
# Room for the buffers of one command of four code blocks at Zc 320 (Ncb 16,000)
HARQ_SLOT = 0x10000

# Abort offsets in cycles from the first soft-bit beat of the first command taken
ISSUE_OFFSET = 282
OFFSETS = sorted({ISSUE_OFFSET, *range(0, 1300, 25)})


class PortWatch:
    """Cycle of the first soft-bit beat taken for each tag, and of each CMD_CTRL write accepted."""

    def __init__(self, env):
        self.env = env
        self.first_beat = {}
        self.ctrl_writes = []
        cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return self.env.memory.cycle

    async def _run(self):
        dut = self.env.dut
        address = data = None
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            if int(dut.s_axis_soft_tvalid.value) and int(dut.s_axis_soft_tready.value):
                self.first_beat.setdefault(int(dut.s_axis_soft_tuser.value), self.cycle)

            # Take a write as accepted once both its address and its data have been
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                address = (int(dut.s_axil_awaddr.value), self.cycle)
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                data = self.cycle
            if address is not None and data is not None:
                if address[0] == REG_CMD_CTRL:
                    self.ctrl_writes.append(max(address[1], data))
                address = data = None


def block_traffic(env, entry, desc):
    """HARQ bytes written back, bursts, first write address cycle and fetched beats of each code block."""
    tbp = derive(desc)
    length = harq_bytes(desc)
    found = []
    for r in range(tbp["C"]):
        base = desc["harq_addr"] + r * harq_stride(desc)
        written, bursts, start = 0, 0, None
        for burst in entry["bursts"]:
            if not (burst["addr"] < base + length and base < burst["addr"] + 64 * burst["beats"]):
                continue
            bursts += 1
            start = burst["aw_cycle"] if start is None else min(start, burst["aw_cycle"])
            for beat, (_, strobe) in enumerate(burst["data"]):
                for low, high in strobe_runs(burst["addr"] + 64 * beat, strobe):
                    written += max(0, min(high, base + length) - max(low, base))
        fetched = sum(1 for _, address, _ in env.memory.read_data if base <= address < base + length)
        found.append({"written": written, "bursts": bursts, "start": start, "fetched": fetched})
    return found


def check_prefix(env, entry, desc, ended, aborted):
    """Problems with the rule that code blocks 0 to m - 1 run whole and m to C - 1 leave no trace, for the m the
    ports show, and the outcome for the log."""
    name = f"tag {desc['tag']}"
    count = derive(desc)["C"]
    length = harq_bytes(desc)
    blocks = block_traffic(env, entry, desc)
    m = next((r for r, seen in enumerate(blocks) if not seen["written"] and not seen["fetched"]), count)
    problems = []

    # Check the blocks that ran
    for r in range(m):
        if blocks[r]["written"] != length:
            problems.append(f"{name}: code block {r} started but wrote back {blocks[r]['written']} of {length} HARQ "
                            "bytes")

    # Check the blocks after the first one left alone
    for r in range(m, count):
        seen = blocks[r]
        if seen["written"] or seen["fetched"]:
            problems.append(f"{name}: abort accepted at cycle {aborted}; code block {m} has no HARQ transfer "
                            f"(m = {m}), yet code block {r} had {seen['written']} of {length} HARQ bytes written back "
                            f"in {seen['bursts']} bursts from cycle {seen['start']} ({seen['start'] - aborted:+d} "
                            f"cycles from the abort) and {seen['fetched']} beats fetched")

    # Check the sideband against m
    if ended["status"] == ST_ABORTED and m and ended["C"] != count:
        problems.append(f"{name}: {m} code blocks ran but the aborted command reports C {ended['C']}")
    if ended["status"] == ST_ABORTED and ended["C"] and ended["fail_count"] < count - m:
        problems.append(f"{name}: fail_count {ended['fail_count']} with code blocks {m} to {count - 1} not run")
    if m < count and ended["tb_crc_ok"]:
        problems.append(f"{name}: tb_crc_ok set with code blocks {m} to {count - 1} not run")
    starts = [None if seen["start"] is None else seen["start"] - aborted for seen in blocks]
    return problems, {"m": m, "starts": starts, "status": ended["status"], "output": len(ended["payload"])}


async def sweep(dut, name, counts, coded_bits, seed):
    """Abort one set of commands per offset, a given number of cycles after the first soft-bit beat, and check
    that each command ran a prefix of its code blocks."""
    inline_stim.LANES = LANES
    env = InlineEnv(dut, seed=seed, soft_gap=0.0)
    start_watchdog(env.clk, 400_000, name)
    rng = np.random.default_rng(seed)
    await env.start(LANES)
    watch = PortWatch(env)
    sizes = {count: [a for a in sizes_with_blocks(BG2, count, LANES)
                     if params.code_block_sizes(a, BG2)["zc"] == ZC] for count in set(counts)}
    tag = 0x3C00
    lag = 1
    problems, points = [], []
    for offset in OFFSETS:
        descs, expected, entries = [], [], []
        for slot, count in enumerate(counts):
            a = int(rng.choice(sizes[count]))
            desc = command(tag, a, coded_bits, bg2=BG2, Qm=4, harq_en=1, new_data=1, harq_fmt=0, et_en=0, pool_en=0,
                           max_iter=2, harq_addr=HARQ_BASE + slot * HARQ_SLOT)
            tag += 1
            tbp = derive(desc)
            assert (tbp["C"], tbp["ZC"]) == (count, ZC), f"tag {desc['tag']}: derived {tbp}"
            _, soft = transmit(desc, rng, sigma=10.0)
            descs.append(desc)
            expected.append(either(expect_decode(desc, soft), *expect_aborted(desc)["choices"]))
            entries.append(env.harq.track(desc))
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
        base = len(env.sink.done)

        # Write the abort so that it is accepted offset cycles after the first soft-bit beat
        while descs[0]["tag"] not in watch.first_beat:
            await RisingEdge(env.clk)
        first = watch.first_beat[descs[0]["tag"]]
        while watch.cycle < first + offset - lag:
            await RisingEdge(env.clk)
        launched = watch.cycle
        await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
        aborted = next(cycle for cycle in watch.ctrl_writes if cycle >= launched)
        lag = aborted - launched
        await env.check(expected, base, cycles=60_000)
        log_outputs(env, base)

        outcome = []
        for desc, entry, ended in zip(descs, entries, env.sink.done[base:]):
            found, result = check_prefix(env, entry, desc, ended, aborted)
            problems += found
            outcome.append(result)
        points.append((aborted - first, outcome))
        dut._log.info("abort %d cycles after the first soft-bit beat (asked %d): %s", aborted - first, offset,
                      "; ".join(f"tag {desc['tag']} status {result['status']}, m {result['m']}, write-back starts "
                                f"from the abort [{', '.join('none' if s is None else f'{s:+d}' for s in result['starts'])}]"
                                f", {result['output']} output bytes" for desc, result in zip(descs, outcome)))

    # Log the offsets at which a block behind a dropped one was written back, and require that some abort landed
    # while a block was combined with at least two more blocks of the set behind it
    hits, reachable = [], []
    for actual, outcome in points:
        if any(any(start is not None for start in result["starts"][result["m"]:]) for result in outcome):
            hits.append(actual)
        starts = [start for result in outcome for start in result["starts"]]
        combining = [r for r, start in enumerate(starts) if start is not None and start <= 0]
        if combining and len(starts) - combining[-1] > 2:
            reachable.append(actual)
    dut._log.info("%d abort offsets; a block written back behind a dropped one at offsets %s", len(points), hits)
    dut._log.info("offsets with two or more blocks behind the one being combined at the abort: %s", reachable)
    if not reachable:
        problems.append("no abort landed with a code block left to wait at the dispatcher")
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def abort_four_block_sweep(dut):
    """A BG2 TB of four code blocks at Zc 320 (E 3,724 and 3,728), HARQ new data, aborted across its soft-bit
    stream and rate recovery."""
    await sweep(dut, "abort_four_block_sweep", (4,), 14908, 60)


@cocotb.test()
async def abort_two_block_pair_sweep(dut):
    """Two BG2 TBs of two code blocks each at Zc 320, pushed together and aborted across their soft-bit streams."""
    await sweep(dut, "abort_two_block_pair_sweep", (2, 2), 7456, 61)
