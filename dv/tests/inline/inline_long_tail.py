"""Inline TBs with a late TLAST"""
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_STATUS, SOFT_BYTES, InlineEnv
from tb.inline_stim import LANES, ST_LEN_ERR, ST_OK, command, command_word, expect_decode, transmit

# Turn early termination off and fix the iteration count, which gives every TB of one shape the same decode time
SHAPES = {
    "bg1": {"A": 1000, "G": 2400, "Qm": 4, "et_en": 0, "max_iter": 4},
    "bg1_whole_beats": {"A": 1000, "G": 2304, "Qm": 4, "et_en": 0, "max_iter": 4},
    "bg2": {"A": 200, "G": 1200, "bg2": 1, "et_en": 0, "max_iter": 4},
}
MEASURED_SHAPE = "bg1"
RANDOM_SEEDS = (401, 402, 403)

# Tail of a right-length TB whose TLAST beat has TKEEP past soft bit G-1
WIDE = "wide"


def beats_of(length):
    return -(-length // SOFT_BYTES)


class StreamTimes:
    """Cycle of every soft-bit TLAST handshake and of the first cycle each output TLAST beat is presented, and the
    length of the current soft-bit stall."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.soft_last = []
        self.out_last = []
        self.stall = 0
        self.presenting = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.presenting = False
                self.stall = 0
                continue

            # Time the soft-bit TLAST handshakes and stalls
            valid, ready = int(dut.s_axis_soft_tvalid.value), int(dut.s_axis_soft_tready.value)
            self.stall = self.stall + 1 if valid and not ready else 0
            if valid and ready and int(dut.s_axis_soft_tlast.value):
                self.soft_last.append((self.cycle, int(dut.s_axis_soft_tuser.value)))

            # Time the first presentation of each output TLAST beat
            if int(dut.m_axis_dec_tvalid.value) and int(dut.m_axis_dec_tlast.value):
                if not self.presenting:
                    self.out_last.append((self.cycle, int(dut.m_axis_dec_tuser.value) & 0xFFFF))
                self.presenting = not int(dut.m_axis_dec_tready.value)
            else:
                self.presenting = False


class TailDriver:
    """Streams TBs one after another, each followed by its tail, and notes when each TLAST beat is queued."""

    def __init__(self, env, times, rng):
        self.env = env
        self.times = times
        self.rng = rng
        self.queued = []
        self.finished = False

    def junk(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    async def wait_taken(self, count):
        while self.env.source.sent_beats < count:
            await RisingEdge(self.env.clk)

    async def send(self, desc, soft, tail):
        """Queue one TB. A tail of None ends the TB on beat ceil(G/64), and WIDE does the same with every TKEEP bit
        of that beat set. Otherwise the G soft bits are followed by tail["fast"] extra beats at once, by
        tail["slow"] extra beats spread over tail["delay"] cycles from the handshake of the beat that carries soft
        bit G-1, and then by a TLAST beat of tail["keep"] bytes."""
        source = self.env.source
        tag = desc["tag"]
        start = source.sent_beats + source.pending
        if tail is None or tail == WIDE:
            source.send(tag, soft + (self.junk(-len(soft) % SOFT_BYTES) if tail == WIDE else b""))
            self.queued.append(self.times.cycle)
            return

        # Send the G soft bits and the fast extra beats without TLAST
        body = soft + self.junk(-len(soft) % SOFT_BYTES + SOFT_BYTES * tail["fast"])
        source.send(tag, body, last=False)
        await self.wait_taken(start + beats_of(len(soft)))
        decoded_from = self.times.cycle
        await self.wait_taken(start + len(body) // SOFT_BYTES)

        # Spread the slow extra beats over the delay, then hold TVALID low until it has passed
        for index in range(tail["slow"]):
            while self.times.cycle < decoded_from + tail["delay"] * (index + 1) // (tail["slow"] + 1):
                await RisingEdge(self.env.clk)
            source.send(tag, self.junk(SOFT_BYTES), last=False)
        while self.times.cycle < decoded_from + tail["delay"] or source.pending:
            await RisingEdge(self.env.clk)
        source.send(tag, self.junk(tail["keep"]), last=True)
        self.queued.append(self.times.cycle)

    async def run(self, plan):
        for desc, soft, tail in plan:
            await self.send(desc, soft, tail)
        self.finished = True


def right_length(tail):
    return tail is None or tail == WIDE


def describe(tail):
    if tail is None:
        return "right length"
    if tail == WIDE:
        return "right length with TKEEP past soft bit G-1"
    return (f"{tail['fast']} fast and {tail['slow']} slow extra beats, TLAST {tail['delay']} cycles after soft bit "
            f"G-1 with {tail['keep']} bytes")


async def wait_bounded(env, times, driver, base, count, bound):
    """Wait until count more commands have presented their TLAST beats. Each must do so within bound cycles of
    both its own TLAST beat being queued and the previous command's TLAST beat, and no soft-bit beat may wait
    longer than bound cycles for TREADY."""
    while len(times.out_last) < base + count:
        await RisingEdge(env.clk)
        index = len(times.out_last) - base
        if times.stall > bound:
            await env.report_stall()
            raise AssertionError(f"soft-bit beat of tag {int(env.dut.s_axis_soft_tuser.value)} offered for "
                                 f"{times.stall} cycles without TREADY, bound {bound}, after {index} of {count} "
                                 "commands ended")
        if index >= len(driver.queued):
            continue
        anchor = driver.queued[index]
        if index + base > 0:
            anchor = max(anchor, times.out_last[index + base - 1][0])
        if times.cycle - anchor > bound:
            await env.report_stall()
            raise AssertionError(f"command {index} of {count} presented no TLAST beat within {bound} cycles of its "
                                 f"own TLAST beat (queued at cycle {driver.queued[index]}) and the previous "
                                 "command's")


async def start(dut, seed, name, cycles, soft_gap=0.0, dec_ready=1.0):
    env = InlineEnv(dut, seed=seed, soft_gap=soft_gap, dec_ready=dec_ready)
    start_watchdog(env.clk, cycles, name)
    await env.start(LANES)
    return env, StreamTimes(env)


async def measure(env, times, tag, rng):
    """Decode one right-length TB on an idle block and return the cycles from its TLAST handshake to its output
    TLAST beat, the time by which a TB of the measured shape has decoded."""
    desc = command(tag, **SHAPES[MEASURED_SHAPE])
    _, soft = transmit(desc, rng)
    base = len(env.sink.done)
    await env.push(command_word(desc))
    env.source.send(desc["tag"], soft)
    await env.check([expect_decode(desc, soft)], base)
    soft_cycle = next(cycle for cycle, seen in reversed(times.soft_last) if seen == desc["tag"])
    out_cycle = next(cycle for cycle, seen in reversed(times.out_last) if seen == desc["tag"])
    latency = out_cycle - soft_cycle
    env.log.info("right-length %s TB of tag %#06x: TLAST taken at cycle %d, output TLAST at cycle %d, latency %d",
                 MEASURED_SHAPE, desc["tag"], soft_cycle, out_cycle, latency)
    return latency


async def run_plan(env, times, plan, rng, bound):
    """Push every command of the plan, stream its TBs with their tails and check each output against the model."""
    expected = []
    for desc, soft, tail in plan:
        want = expect_decode(desc, soft, status=ST_OK if right_length(tail) else ST_LEN_ERR)
        expected.append(want)
        env.log.info("tag %#06x: A %d G %d (%d beats), %s, expect status %d with fields %s", desc["tag"], desc["A"],
                     desc["G"], beats_of(desc["G"]), describe(tail), want["status"], want["fields"])
    for desc, _, _ in plan:
        await env.push(command_word(desc))
    base = len(env.sink.done)
    first = len(times.out_last)
    driver = TailDriver(env, times, random.Random(int(rng.integers(1 << 30))))
    cocotb.start_soon(driver.run(plan))
    await wait_bounded(env, times, driver, first, len(plan), bound)
    await env.check(expected, base)

    # Report when each command ended against its own TLAST beat
    for index, (desc, _, tail) in enumerate(plan):
        soft_cycle = next((cycle for cycle, seen in times.soft_last if seen == desc["tag"]), None)
        out_cycle = times.out_last[first + index][0]
        env.log.info("tag %#06x: soft TLAST taken at cycle %s, output TLAST at cycle %d (%s)", desc["tag"], soft_cycle,
                     out_cycle, describe(tail))
    assert driver.finished and env.source.pending == 0, \
        f"{env.source.pending} soft-bit beats never taken after every command ended"
    queued = await env.axil.read(REG_CMD_STATUS) & 0x1F
    assert queued == 0, f"CMD_STATUS counts {queued} commands after every command ended"


def late_tail(hold, fast=0, slow=0):
    return {"fast": fast, "slow": slow, "delay": hold, "keep": SOFT_BYTES}


@cocotb.test()
async def late_tlast_after_decode(dut):
    """A TB of G soft bits whose TLAST comes one beat late, after a pause longer than its decode, ends with length
    error and the model's payload, and the next command decodes normally."""
    env, times = await start(dut, 411, "late_tlast_after_decode", 60_000)
    rng = np.random.default_rng(411)
    tag = 0x4100
    latency = await measure(env, times, tag, rng)
    hold = 2 * latency + 200
    bound = 3 * latency + 2000
    dut._log.info("TLAST held %d cycles after soft bit G-1, every command bounded by %d cycles", hold, bound)

    # Pause with TVALID low after the beat of soft bit G-1, then a TLAST beat
    plan = []
    for index, tail in enumerate((late_tail(hold), None)):
        desc = command(tag + 1 + index, **SHAPES["bg1"])
        plan.append((desc, transmit(desc, rng)[1], tail))
    await run_plan(env, times, plan, rng, bound)
    dut._log.info("late TLAST ended with length error and the next command with ok")


@cocotb.test()
async def late_tlast_back_to_back(dut):
    """Six TBs back to back, each with a TLAST later than its decode, after a pause or after slow extra beats, end
    with length error, and two right-length TBs after them decode with ok, each within the cycle bound."""
    env, times = await start(dut, 412, "late_tlast_back_to_back", 120_000)
    rng = np.random.default_rng(412)
    tag = 0xFFFC
    latency = await measure(env, times, tag, rng)
    hold = 2 * latency + 200
    bound = 3 * latency + 2000
    dut._log.info("TLAST held %d cycles after soft bit G-1, every command bounded by %d cycles", hold, bound)

    # Alternate pauses and slow extra beats over the shapes, across the tag wrap
    tails = [late_tail(hold), late_tail(hold, slow=3), late_tail(hold, fast=2), late_tail(hold, fast=1, slow=5),
             late_tail(hold), late_tail(hold, slow=1), None, None]
    shapes = ["bg1", "bg2", "bg1_whole_beats", "bg1", "bg2", "bg1_whole_beats", "bg1", "bg2"]
    plan = []
    for index, (tail, shape) in enumerate(zip(tails, shapes)):
        desc = command(tag + 1 + index, **SHAPES[shape])
        plan.append((desc, transmit(desc, rng)[1], tail))
    await run_plan(env, times, plan, rng, bound)
    dut._log.info("six late TLASTs ended with length error, two right-length TBs after them with ok")


@cocotb.test()
async def random_tails(dut):
    """TBs with random tails, some ending before their decode and some long after it, mixed with right-length TBs
    (some with TKEEP past soft bit G-1), under output backpressure on fixed seeds."""
    env, times = await start(dut, 413, "random_tails", 250_000, soft_gap=0.2)
    rng = np.random.default_rng(413)
    tag = 0x4300
    latency = await measure(env, times, tag, rng)
    bound = 3 * latency + 2000
    tag += 1
    for seed in RANDOM_SEEDS:
        picker = random.Random(seed)
        env.sink.ready = picker.choice((0.25, 0.5, 0.8))

        # Draw eight commands, a quarter of right length
        plan = []
        for _ in range(8):
            shape = picker.choice(sorted(SHAPES))
            desc = command(tag, **SHAPES[shape])
            _, soft = transmit(desc, rng)
            tag += 1
            if picker.random() < 0.25:
                plan.append((desc, soft, WIDE if desc["G"] % SOFT_BYTES and picker.random() < 0.5 else None))
                continue
            delay = picker.choice((0, picker.randint(1, latency // 2), picker.randint(latency, 5 * latency // 2)))
            tail = {"fast": picker.randint(0, 2), "slow": picker.randint(0, 3), "delay": delay,
                    "keep": picker.randint(1, SOFT_BYTES)}
            plan.append((desc, soft, tail))
        dut._log.info("seed %d: TREADY chance %.2f, tails %s", seed, env.sink.ready,
                      [tail["delay"] if isinstance(tail, dict) else "right" for _, _, tail in plan])
        await run_plan(env, times, plan, rng, bound)
        dut._log.info("seed %d: %d commands ended as the specification says", seed, len(plan))
