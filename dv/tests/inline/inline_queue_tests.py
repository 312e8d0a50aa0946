"""Inline command queue tests"""
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import job
from nrv_model.queues import Statistics
from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, InlineEnv
from tb.inline_stim import (LANES, PH_HARQ_RD, ST_DMA_RD_ERR, ST_LEN_ERR, ST_OK, ST_PARAM_ERR, ST_SEQ_ERR, command,
                            command_word, either, expect_decode, expect_empty, expect_failed, padded, transmit)

REG_STAT_BASE = 0x020
STAT_NAMES = ("jobs", "cbs", "cb_fail", "iters", "errors")
REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
CMD_FLUSH = 1 << 1
CMD_DEPTH = 16
IRQ_CMD_DROP = 1 << 16
ST_ABORTED = 4
ST_FLUSHED = 5
HARQ_BASE = 0x40000
SMALL = {"A": 200, "G": 1200, "bg2": 1}


async def read_statistics(env):
    return {name: await env.axil.read(REG_STAT_BASE + 4 * number) for number, name in enumerate(STAT_NAMES)}


async def command_status(env):
    value = await env.axil.read(REG_CMD_STATUS)
    return value & 0x1F, value >> 8 & 1


def decoded(desc, soft, harq=None):
    """(iterations, converged) of each code block of the model's decode."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), harq, lanes=LANES)
    return Statistics().decoded(result)


def expect_aborted(desc):
    """An aborted command ends with one empty beat, or with its A/8 undefined bytes once its output started."""
    return either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8))


@cocotb.test()
async def command_fifo_full_and_empty(dut):
    """Pushes fill the command FIFO, CMD_STATUS reports full, one more push is dropped with its interrupt, and the
    FIFO drains to empty."""
    env = InlineEnv(dut, seed=61)
    start_watchdog(env.clk, 250_000, "command_fifo_full_and_empty")
    rng = np.random.default_rng(61)
    await env.start(LANES)
    count, full = await command_status(env)
    assert (count, full) == (0, 0), f"CMD_STATUS count {count} full {full} after reset"
    await env.axil.write(REG_IRQ_ENABLE, IRQ_CMD_DROP)

    # Push without soft bits until the FIFO reports full
    tag = 0x0600
    pushed = []
    counts = []
    while True:
        desc = command(tag + len(pushed), **SMALL)
        await env.push(command_word(desc), wait_room=False)
        pushed.append(desc)
        count, full = await command_status(env)
        counts.append(count)
        if full or len(pushed) == 3 * CMD_DEPTH:
            break
    assert full, f"CMD_STATUS never reported full after {len(pushed)} pushes, counts {counts}"
    assert count == CMD_DEPTH, f"CMD_STATUS count {count} when full"
    assert not await env.axil.read(REG_IRQ_STATUS) & IRQ_CMD_DROP, "drop interrupt before any push was dropped"
    dut._log.info("FIFO full after %d pushes, counts %s", len(pushed), counts)

    # One more push is dropped and raises the interrupt
    dropped = command(tag + len(pushed), **SMALL)
    await env.push(command_word(dropped), wait_room=False)
    await env.cycles(4)
    assert await env.axil.read(REG_IRQ_STATUS) & IRQ_CMD_DROP, "no drop interrupt for a push on a full FIFO"
    assert int(dut.irq.value), "irq low with the drop interrupt enabled"
    assert await command_status(env) == (CMD_DEPTH, 1), "a dropped push changed CMD_STATUS"
    await env.axil.write(REG_IRQ_STATUS, IRQ_CMD_DROP)
    await env.cycles(2)
    assert not int(dut.irq.value), "irq high after the drop interrupt was cleared"

    # Send the TBs, push the dropped command again once there is room, and drain
    expected = []
    for desc in pushed:
        _, soft = transmit(desc, rng)
        expected.append(expect_decode(desc, soft))
        env.source.send(desc["tag"], soft)
    _, soft = transmit(dropped, rng)
    expected.append(expect_decode(dropped, soft))
    await env.push(command_word(dropped))
    env.source.send(dropped["tag"], soft)
    await env.check(expected)
    count, full = await command_status(env)
    assert (count, full) == (0, 0), f"CMD_STATUS count {count} full {full} after every command ended"
    statistics = await read_statistics(env)
    assert statistics["jobs"] == len(expected) and statistics["errors"] == 0, f"statistics {statistics}"
    dut._log.info("%d commands ended, FIFO empty, the dropped push never reached the output", len(expected))


@cocotb.test()
async def statistics_after_errors(dut):
    """Every statistics counter against the model after commands with parameter, length, sequence and HARQ
    errors and blocks that do not converge."""
    env = InlineEnv(dut, seed=62, soft_gap=0.3, dec_ready=0.6)
    start_watchdog(env.clk, 400_000, "statistics_after_errors")
    rng = np.random.default_rng(62)
    pick = random.Random(62)
    await env.start(LANES)
    start = await read_statistics(env)
    assert not any(start.values()), f"statistics not zero after reset: {start}"
    stats = Statistics()
    expected = []
    tag = 0x0700
    bad_harq = HARQ_BASE
    env.memory.error_ranges.append((bad_harq, bad_harq + 0x2000))
    kinds = [kind for kind in ("good", "good", "weak", "weak", "param", "early", "extra", "skip", "harq")
             for _ in range(3)]
    pick.shuffle(kinds)

    for index, kind in enumerate(kinds):
        shape = dict(pick.choice(({"A": 200, "G": 1200, "bg2": 1}, {"A": 560, "G": 1800, "bg2": 1, "Qm": 4},
                                  {"A": 1000, "G": 2400, "Qm": 4})))
        desc = command(tag, shape.pop("A"), shape.pop("G"), max_iter=pick.randint(2, 8), **shape)
        if kind == "weak":
            desc.update(max_iter=pick.randint(1, 3), et_en=pick.randint(0, 1))
        if kind == "param":
            desc["NL"] = 0
        if kind == "harq":
            desc.update(harq_en=1, new_data=0, harq_addr=bad_harq, et_en=0)
            env.harq.track(desc)
        sigma = 40.0 if kind == "weak" else 8.0
        soft = transmit(dict(desc, NL=1), rng, sigma=sigma)[1]
        await env.push(command_word(desc))

        # Shape the stream and count the expected statistics
        if kind in ("good", "weak"):
            expected.append(expect_decode(desc, soft))
            stats.job(ST_OK, blocks=decoded(desc, soft))
            env.source.send(tag, soft)
        elif kind == "param":
            expected.append(expect_empty(tag, ST_PARAM_ERR, C=0))
            stats.job(ST_PARAM_ERR)
            env.source.send(tag, soft[:640])
        elif kind == "early":
            count = pick.randint(64, len(soft) - 1)
            sent = padded(soft, count, len(soft))
            expected.append(expect_decode(desc, sent, status=ST_LEN_ERR))
            stats.job(ST_LEN_ERR, blocks=decoded(desc, sent))
            env.source.send(tag, soft[:count])
        elif kind == "extra":
            extra = rng.integers(0, 256, -len(soft) % 64 + 64 * pick.randint(1, 3), dtype=np.uint8).tobytes()
            expected.append(expect_decode(desc, soft, status=ST_LEN_ERR))
            stats.job(ST_LEN_ERR, blocks=decoded(desc, soft))
            env.source.send(tag, soft + extra)
        elif kind == "skip":
            expected.append(expect_empty(tag, ST_SEQ_ERR))
            stats.job(ST_SEQ_ERR)
        else:
            expected.append(expect_failed(tag, ST_DMA_RD_ERR, desc["A"] // 8, phase=PH_HARQ_RD))
            stats.job(ST_DMA_RD_ERR, maybe_blocks=[(desc["max_iter"], None)])
            env.source.send(tag, soft)
        dut._log.info("command %d tag %d: %s, A %d, max_iter %d", index, tag, kind, desc["A"], desc["max_iter"])
        tag += 1

    # Close with a good command so that a final skip is resolved
    desc = command(tag, **SMALL)
    soft = transmit(desc, rng)[1]
    expected.append(expect_decode(desc, soft))
    stats.job(ST_OK, blocks=decoded(desc, soft))
    await env.push(command_word(desc))
    env.source.send(tag, soft)
    await env.check(expected, cycles=300_000)

    measured = await read_statistics(env)
    dut._log.info("statistics %s, model from %s to %s", measured, stats.low, stats.high)
    problems = stats.mismatches(measured)
    assert not problems, "; ".join(problems)
    dut._log.info("statistics match the model after %d commands", len(expected))


@cocotb.test()
async def command_flush(dut):
    """A flush ends every command whose TB has not started with status flushed, and later TBs of those tags are
    dropped."""
    env = InlineEnv(dut, seed=63)
    start_watchdog(env.clk, 150_000, "command_flush")
    rng = np.random.default_rng(63)
    await env.start(LANES)
    tag = 0x0800
    commands = [command(tag + n, 1000, 2400, Qm=4, et_en=0, max_iter=20) for n in range(4)]
    streams = [transmit(desc, rng)[1] for desc in commands]
    for desc in commands:
        await env.push(command_word(desc))

    # Start the first TB only, then flush the rest
    env.source.send(tag, streams[0])
    while env.source.pending:
        await env.cycles(10)
    await env.cycles(50)
    await env.axil.write(REG_CMD_CTRL, CMD_FLUSH)
    expected = [expect_decode(commands[0], streams[0])]
    expected += [expect_empty(desc["tag"], ST_FLUSHED, C=0) for desc in commands[1:]]
    await env.check(expected, cycles=15_000)
    assert await command_status(env) == (0, 0), "commands left after the flush"

    # Send the flushed tags' TBs late, to be dropped, and run the next command
    after = command(tag + 4, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    for desc, soft in zip(commands[1:], streams[1:]):
        env.source.send(desc["tag"], soft)
    env.source.send(after["tag"], after_soft)
    await env.check(expected + [expect_decode(after, after_soft)])
    dut._log.info("flush ended three commands, their late TBs were dropped")


@cocotb.test()
async def command_abort(dut):
    """An abort ends every command not yet ended with status aborted, including one whose TB is half received."""
    env = InlineEnv(dut, seed=64)
    start_watchdog(env.clk, 150_000, "command_abort")
    rng = np.random.default_rng(64)
    await env.start(LANES)
    tag = 0x0900
    commands = [command(tag + n, 1000, 2400, Qm=4, et_en=0, max_iter=25) for n in range(3)]
    streams = [transmit(desc, rng)[1] for desc in commands]
    for desc in commands:
        await env.push(command_word(desc))

    # Send the first TB and half of the second, then abort
    env.source.send(tag, streams[0])
    env.source.send(tag + 1, streams[1][:1280], last=False)
    while env.source.pending:
        await env.cycles(10)
    await env.cycles(200)
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    expected = [expect_aborted(desc) for desc in commands]
    await env.check(expected, cycles=15_000)
    assert await command_status(env) == (0, 0), "commands left after the abort"

    # Send the rest of the cut TB, to be dropped, and run the next command
    after = command(tag + 3, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    env.source.send(tag + 1, streams[1][1280:])
    env.source.send(after["tag"], after_soft)
    await env.check(expected + [expect_decode(after, after_soft)])
    statistics = await read_statistics(env)
    assert statistics["errors"] == 3, f"STAT_ERRORS {statistics['errors']} after three aborted commands"
    dut._log.info("abort ended three commands, the rest of the cut TB was dropped")


class PortWatch:
    """Cycle log of the soft-bit beats taken, the output beats presented and the register writes accepted."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.first_beats = {}
        self.first_offered = {}
        self.last_beats = {}
        self.written = []
        self.read = []
        self.presented = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        address = data = None
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.s_axis_soft_tvalid.value):
                self.first_offered.setdefault(int(dut.s_axis_soft_tuser.value), self.cycle)
            if int(dut.s_axis_soft_tvalid.value) and int(dut.s_axis_soft_tready.value):
                self.first_beats.setdefault(int(dut.s_axis_soft_tuser.value), self.cycle)
                if int(dut.s_axis_soft_tlast.value):
                    self.last_beats[int(dut.s_axis_soft_tuser.value)] = self.cycle
            if int(dut.m_axis_dec_tvalid.value):
                self.presented.append((self.cycle, int(dut.m_axis_dec_tlast.value)))
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.read.append(self.cycle)

            # Log CMD_CTRL writes in the cycle their later half was accepted
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                address = (self.cycle, int(dut.s_axil_awaddr.value))
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                data = self.cycle
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                if address and address[1] == REG_CMD_CTRL:
                    self.written.append(max(address[0], data))
                address = data = None

    async def wait_presented(self, after, limit=50_000):
        """Wait for an output beat presented after the given cycle and return its TLAST."""
        for _ in range(limit):
            beats = [last for cycle, last in self.presented if cycle > after]
            if beats:
                await RisingEdge(self.env.clk)
                return beats[0]
            await RisingEdge(self.env.clk)
        raise AssertionError(f"no output beat presented within {limit} cycles")

    async def wait_first_beat(self, tag, limit=50_000):
        for _ in range(limit):
            if tag in self.first_beats:
                return self.first_beats[tag]
            await RisingEdge(self.env.clk)
        raise AssertionError(f"no first beat of tag {tag} taken within {limit} cycles")

    async def wait_last_beat(self, tag, limit=50_000):
        for _ in range(limit):
            if tag in self.last_beats:
                return self.last_beats[tag]
            await RisingEdge(self.env.clk)
        raise AssertionError(f"no TLAST beat of tag {tag} taken within {limit} cycles")


async def stalled_abort(env, watch, desc, soft, want_last):
    """Decode one command with the output stalled, abort once its first beat is presented, then release."""
    env.sink.ready = 0.0
    mark = watch.cycle
    await env.push(command_word(desc))
    env.source.send(desc["tag"], soft)
    last = await watch.wait_presented(mark)
    assert last == want_last, f"first output beat of tag {desc['tag']} has TLAST {last}"
    await env.cycles(20)
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    await env.cycles(20)
    env.sink.ready = 0.7


@cocotb.test()
async def abort_with_tlast_stalled(dut):
    """An abort leaves the status of a command whose TLAST beat is presented and stalled, and aborts the commands
    behind it."""
    env = InlineEnv(dut, seed=65)
    start_watchdog(env.clk, 200_000, "abort_with_tlast_stalled")
    rng = np.random.default_rng(65)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x0A00

    # Queue two commands behind a one-beat command, whose TLAST beat stalls
    finished = command(tag, **SMALL)
    behind = [command(tag + 1, 1000, 2400, Qm=4), command(tag + 2, 1000, 2400, Qm=4, et_en=0, max_iter=25)]
    soft = transmit(finished, rng)[1]
    env.source.send(finished["tag"], soft)
    for desc in behind:
        env.source.send(desc["tag"], transmit(desc, rng)[1])
    env.sink.ready = 0.0
    await env.push(command_word(finished))
    for desc in behind:
        await env.push(command_word(desc))
    last = await watch.wait_presented(0)
    assert last, "the first output beat of a one-beat command has no TLAST"
    await env.cycles(20)
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    await env.cycles(20)
    dut._log.info("TLAST beat of tag %d presented in cycle %d, abort accepted in cycle %d", finished["tag"],
                  watch.presented[0][0], watch.written[-1])
    env.sink.ready = 0.7
    expected = [expect_decode(finished, soft)] + [expect_aborted(desc) for desc in behind]
    await env.check(expected)
    dut._log.info("TLAST beat presented before the abort kept status ok, the two commands behind were aborted")


@cocotb.test()
async def abort_with_first_beat_stalled(dut):
    """An abort of a command whose first output beat, without TLAST, is presented and stalled sends all its
    bytes with status aborted, and the next command runs normally."""
    env = InlineEnv(dut, seed=69)
    start_watchdog(env.clk, 200_000, "abort_with_first_beat_stalled")
    rng = np.random.default_rng(69)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x0E00
    started = command(tag, 1000, 2400, Qm=4)
    await stalled_abort(env, watch, started, transmit(started, rng)[1], False)
    expected = [expect_failed(started["tag"], ST_ABORTED, started["A"] // 8)]
    await env.check(expected)
    dut._log.info("abort with a first beat presented sent all %d bytes of the command", started["A"] // 8)

    # Run the next command normally
    after = command(tag + 1, **SMALL)
    soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    env.source.send(after["tag"], soft)
    await env.check(expected + [expect_decode(after, soft)])
    statistics = await read_statistics(env)
    assert statistics["errors"] == 1, f"STAT_ERRORS {statistics['errors']} after one aborted command"
    dut._log.info("command after the abort decoded normally")


async def race_round(env, watch, rng, tag, value, offset, delay):
    """Run one command with two queued behind it and write CMD_CTRL offset cycles after the end of its TB.

    The TB of the second command is presented delay cycles after that end, and a fourth command is pushed after
    the write. Returns the status of the second command, the cycle the write was accepted and the cycles its
    first beat was presented and taken.
    """
    running = command(tag, 1000, 2400, Qm=4)
    racing, queued, later = (command(tag + n, **SMALL) for n in (1, 2, 3))
    streams = {desc["tag"]: transmit(desc, rng)[1] for desc in (running, racing, queued, later)}
    base = len(env.sink.done)
    for desc in (running, racing, queued):
        await env.push(command_word(desc))
    env.source.send(running["tag"], streams[running["tag"]])

    # Present the racing TB some cycles after the running one ends, and write CMD_CTRL around that
    end = await watch.wait_last_beat(running["tag"])
    writing = cocotb.start_soon(write_at(env, watch, value, end + offset))
    if watch.cycle < end + delay:
        await env.cycles(end + delay - watch.cycle)
    env.source.send(racing["tag"], streams[racing["tag"]])
    await writing

    # Push a command after the write, then send the TBs of the queued and the later command
    await env.push(command_word(later))
    env.source.send(queued["tag"], streams[queued["tag"]])
    env.source.send(later["tag"], streams[later["tag"]])
    if value == CMD_FLUSH:
        cut = [expect_decode(running, streams[running["tag"]]),
               either(expect_decode(racing, streams[racing["tag"]]), expect_empty(racing["tag"], ST_FLUSHED, C=0)),
               expect_empty(queued["tag"], ST_FLUSHED, C=0)]
    else:
        cut = [either(expect_decode(running, streams[running["tag"]]), *aborted_outcomes(running)),
               expect_aborted(racing), expect_aborted(queued)]
    await env.check(cut + [expect_decode(later, streams[later["tag"]])], base=base)
    return (env.sink.done[base + 1]["status"], watch.written[-1], watch.first_offered[racing["tag"]],
            watch.first_beats[racing["tag"]])


async def write_at(env, watch, value, cycle):
    """Issue a CMD_CTRL write one cycle ahead of the cycle it should be accepted in."""
    if watch.cycle < cycle - 1:
        await env.cycles(cycle - 1 - watch.cycle)
    await env.axil.write(REG_CMD_CTRL, value)


def aborted_outcomes(desc):
    return expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8)


@cocotb.test()
async def flush_around_pop(dut):
    """A flush written around the cycle the next command is taken ends it when its TB is presented more than two
    cycles after the write, lets it run otherwise, and never ends a command pushed after the flush."""
    env = InlineEnv(dut, seed=66, soft_gap=0.0, dec_ready=1.0)
    start_watchdog(env.clk, 600_000, "flush_around_pop")
    rng = np.random.default_rng(66)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x0B00
    delay = 30
    problems = []
    outcomes = []
    late = 0
    # Cover every cycle near the end of the running TB, where the next command is taken, and near the next TB
    offsets = list(range(1, 6)) + [12] + list(range(delay - 6, delay + 5)) + [delay + 20, delay + 60, delay + 90]
    for offset in offsets:
        status, written, offered, taken = await race_round(env, watch, rng, tag, CMD_FLUSH, offset, delay)
        tag += 4
        outcomes.append((written - offered, status))
        dut._log.info("flush accepted %d cycles from the racing TB's first beat presented, %d from it taken: "
                      "status %d", written - offered, written - taken, status)

        # Check the rule: a TB presented up to two cycles after the flush write has started
        if written <= offered - 3 and status != ST_FLUSHED:
            problems.append(f"flush {offered - written} cycles before the TB was presented: status {status}")
        if written >= offered - 2 and status != ST_OK:
            problems.append(f"flush {written - offered:+d} cycles from the TB presented: status {status}")
        late += written >= taken
    for problem in problems:
        dut._log.error(problem)
    assert any(status == ST_FLUSHED for _, status in outcomes) and any(status == ST_OK for _, status in outcomes), \
        f"the sweep did not cross the start of the TB: {outcomes}"
    assert late, "no flush of the sweep came after the racing TB's first beat was taken"
    assert not problems, f"{len(problems)} flushes broke the rule, first: {problems[0]}"
    dut._log.info("flush sweep over %d cycles matches the rule", len(outcomes))


@cocotb.test()
async def abort_around_pop(dut):
    """An abort written around the cycle the next command is taken ends every command pushed before it and no
    command pushed after it."""
    env = InlineEnv(dut, seed=68, soft_gap=0.0, dec_ready=1.0)
    start_watchdog(env.clk, 300_000, "abort_around_pop")
    rng = np.random.default_rng(68)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x0D00
    delay = 30
    for offset in list(range(1, 6)) + list(range(delay - 4, delay + 5)):
        status, written, offered, taken = await race_round(env, watch, rng, tag, CMD_ABORT, offset, delay)
        tag += 4
        dut._log.info("abort accepted %d cycles from the racing TB's first beat presented: status %d",
                      written - offered, status)
    dut._log.info("abort sweep done, no command pushed after an abort was ended")


@cocotb.test()
async def abort_after_flush(dut):
    """An abort written after a flush, while the flushed commands wait behind a running one, ends them aborted and
    leaves a command pushed after it untouched."""
    env = InlineEnv(dut, seed=67)
    start_watchdog(env.clk, 150_000, "abort_after_flush")
    rng = np.random.default_rng(67)
    await env.start(LANES)
    tag = 0x0C00
    running = command(tag, 1000, 2400, Qm=4, et_en=0, max_iter=25)
    waiting = [command(tag + n, **SMALL) for n in range(1, 4)]
    soft = transmit(running, rng)[1]
    for desc in [running] + waiting:
        await env.push(command_word(desc))

    # Flush the waiting commands behind a long decode, then abort before they end
    env.source.send(tag, soft)
    while env.source.pending:
        await env.cycles(10)
    await env.cycles(50)
    await env.axil.write(REG_CMD_CTRL, CMD_FLUSH)
    await env.cycles(10)
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    expected = [expect_aborted(desc) for desc in [running] + waiting]

    # Push and run a command after the abort
    after = command(tag + 4, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    env.source.send(after["tag"], after_soft)
    await env.check(expected + [expect_decode(after, after_soft)])
    dut._log.info("abort after a flush ended %d commands aborted, the next command decoded", len(expected))


def behind_commands(rng, tag):
    """A running command, two behind it and one to push after a flush, with their soft bits."""
    commands = [command(tag, 1000, 2400, Qm=4)] + [command(tag + n, **SMALL) for n in (1, 2, 3)]
    return commands, [transmit(desc, rng)[1] for desc in commands]


def running_expected(commands, streams, short):
    """The first command decodes its TB, padded with zero LLRs and with a length error when it ends early."""
    desc = commands[0]
    if short is None:
        return expect_decode(desc, streams[0])
    return expect_decode(desc, padded(streams[0], short, desc["G"]), status=ST_LEN_ERR)


async def behind_start(env, watch, commands, streams, short):
    """Push three commands and send the first two TBs back to back, so that the second TB's first beat follows the
    TLAST beat of the first, which comes after short bytes when short is set. Returns the cycle the first TB's
    first beat was taken."""
    for desc in commands[:3]:
        await env.push(command_word(desc))
    env.source.send(commands[0]["tag"], streams[0][:short])
    env.source.send(commands[1]["tag"], streams[1])
    return await watch.wait_first_beat(commands[0]["tag"])


async def behind_probe(env, watch, rng, tag, short):
    """Run the TBs back to back without a flush and read CMD_STATUS until the second command is taken.

    Returns the cycles from the first TB's first beat taken to the second TB's first beat presented, and the
    accept cycles of the last read that counted the second command and the first that did not, from that beat.
    """
    commands, streams = behind_commands(rng, tag)
    base = len(env.sink.done)
    first = await behind_start(env, watch, commands, streams, short)
    counts = []
    while len(counts) < 2000:
        count = await env.axil.read(REG_CMD_STATUS) & 0x1F
        counts.append((watch.read[-1], count))
        if count < 2:
            break
    racing = commands[1]["tag"]
    while racing not in watch.first_offered:
        await env.cycles(1)
    offered = watch.first_offered[racing]
    counted = max(cycle for cycle, count in counts if count >= 2) - offered
    taken = min(cycle for cycle, count in counts if count < 2) - offered
    env.source.send(commands[2]["tag"], streams[2])
    expected = [running_expected(commands, streams, short)]
    expected += [expect_decode(desc, soft) for desc, soft in zip(commands[1:3], streams[1:3])]
    await env.check(expected, base=base)
    return offered - first, counted, taken


async def behind_round(env, watch, rng, tag, lead, short):
    """Send two TBs back to back and write a flush lead cycles after the first one's first beat was taken.

    Returns the status of the second command and the cycles of the flush write accepted, the first TB's TLAST
    taken, and the second TB's first beat presented and TLAST taken.
    """
    commands, streams = behind_commands(rng, tag)
    running, racing, queued, later = commands
    base = len(env.sink.done)
    first = await behind_start(env, watch, commands, streams, short)
    await write_at(env, watch, CMD_FLUSH, first + lead)

    # Push a command after the flush, then send the TBs of the queued and the later command
    await env.push(command_word(later))
    env.source.send(queued["tag"], streams[2])
    env.source.send(later["tag"], streams[3])
    expected = [running_expected(commands, streams, short),
                either(expect_decode(racing, streams[1]), expect_empty(racing["tag"], ST_FLUSHED, C=0)),
                expect_empty(queued["tag"], ST_FLUSHED, C=0), expect_decode(later, streams[3])]
    await env.check(expected, base=base)
    return (env.sink.done[base + 1]["status"], watch.written[-1], watch.last_beats[running["tag"]],
            watch.first_offered[racing["tag"]], watch.last_beats[racing["tag"]])


async def behind_sweep(env, watch, rng, tag, short):
    """Probe when the second command is taken, sweep a flush across that cycle and check each outcome."""
    log = env.log
    name = "after a TB that ends early" if short else "after a whole TB"

    # Find when the second command leaves CMD_STATUS, from the cycle its TB's first beat is presented
    lead, counted, taken = await behind_probe(env, watch, rng, tag, short)
    tag += 4
    log.info("%s: second TB presented %d cycles after the first TB started, CMD_STATUS counts its command at %+d "
             "and no longer at %+d cycles from then", name, lead, counted, taken)

    # Sweep the flush across the TB's presentation and the take, two cycles early, as the flush acts two cycles
    # after its write
    rounds = []
    acting = sorted(set(range(-4, 4)) | set(range(taken - 3, taken + 4)) | {taken // 2, taken + 30})
    acting = [acts for acts in acting if lead - 2 + acts > 0]
    for acts in acting:
        status, written, end, offered, last = await behind_round(env, watch, rng, tag, lead - 2 + acts, short)
        tag += 4
        acts = written + 2 - offered
        rounds.append((acts, last - offered, status))
        log.info("%s: flush acts %+d cycles from the second TB's first beat presented (TLAST ahead taken at %+d, "
                 "its own at %+d): status %d", name, acts, end - offered, last - offered, status)

    # Check the rule. A read returns the count of its accept cycle, give or take one cycle, and a TB taken in full
    # before the flush acts cannot have been dropped as an older tag.
    problems = []
    for acts, last, status in rounds:
        if (acts < counted - 1 or acts < 0) and status != ST_FLUSHED:
            problems.append(f"{name}: flush acting at {acts:+d} with the command still counted: status {status}")
        if (acts > taken or last < acts) and status != ST_OK:
            problems.append(f"{name}: flush acting at {acts:+d} after the command was taken: status {status}")
    ordered = sorted(rounds)
    flushed = [acts for acts, _, status in ordered if status == ST_FLUSHED]
    ran = [acts for acts, _, status in ordered if status == ST_OK]
    if flushed and ran and max(flushed) > min(ran):
        problems.append(f"{name}: flushed when acting at {max(flushed):+d} but ran at {min(ran):+d}")
    if not (flushed and ran):
        problems.append(f"{name}: the sweep did not cross the cycle the command was taken: {ordered}")
    met = [acts for acts in flushed if acts >= 0]
    log.info("%s: flushed up to %s, ran from %s, flushed with the TB presented when acting at %s", name,
             max(flushed, default=None), min(ran, default=None), met or "no cycle")
    return tag, problems, met


@cocotb.test()
async def flush_behind_tb(dut):
    """A flush around a TB presented right behind the previous TB ends its command exactly when CMD_STATUS still
    counts the command as the flush acts, and its TB is then dropped as an older tag. Behind a whole TB the command
    is taken as its first beat is presented. Behind a TB that ends early the soft-bit adapter pads the missing beats
    first, and a flush in that window meets the presented TB."""
    env = InlineEnv(dut, seed=70, soft_gap=0.0, dec_ready=1.0)
    start_watchdog(env.clk, 600_000, "flush_behind_tb")
    rng = np.random.default_rng(70)
    await env.start(LANES)
    watch = PortWatch(env)
    tag, problems, _ = await behind_sweep(env, watch, rng, 0x1000, None)
    tag, more, met = await behind_sweep(env, watch, rng, tag, 128)
    problems += more
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} flushes broke the rule, first: {problems[0]}"
    assert met, "no flush met a presented TB whose command was still counted"
    dut._log.info("flush behind a TB matches the rule, and met a presented TB in %d rounds", len(met))


async def wait_stream_stopped(env, cycles):
    """Wait until no soft-bit beat has been taken for the given number of cycles and return the beats sent."""
    quiet, sent = 0, -1
    while quiet < cycles:
        await env.cycles(100)
        quiet = quiet + 100 if env.source.sent_beats == sent else 0
        sent = env.source.sent_beats
    return sent


@cocotb.test()
async def flush_busy_dispatcher(dut):
    """A flush while the decode path is full and the soft-bit adapter pads a TB that ended early ends the command
    whose TB is presented right behind it, because CMD_STATUS still counts it, and drops that TB as an older tag."""
    env = InlineEnv(dut, seed=72, soft_gap=0.0, dec_ready=1.0)
    start_watchdog(env.clk, 400_000, "flush_busy_dispatcher")
    rng = np.random.default_rng(72)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x1200

    # Start a long stream in each core and queue five blocks of a third stream behind them. Four of those wait in
    # the input buffers of the four halves until their core drains, and the fifth holds the soft buffer, so the
    # short TB is the eighth job in flight and its padding stalls. Eight long blocks of one stream cannot do this,
    # because the halves and their input buffers take all eight jobs that the path starts ahead of a completion.
    long = [command(tag, 1000, 2400, Qm=4, et_en=0, max_iter=15),
            command(tag + 1, 400, 2400, Qm=4, et_en=0, max_iter=15, bg2=1)]
    waiting = [command(tag + n, **SMALL) for n in range(2, 7)]
    busy = long + waiting
    short = command(tag + 7, 1000, 2400, Qm=4)
    racing, queued, later = (command(tag + n, **SMALL) for n in (8, 9, 10))
    busy_soft = [transmit(desc, rng)[1] for desc in busy]
    short_soft, racing_soft, queued_soft, later_soft = (transmit(desc, rng)[1]
                                                         for desc in (short, racing, queued, later))

    # End the short TB early and queue the racing TB right behind it
    for desc in busy + [short, racing, queued]:
        await env.push(command_word(desc))
    for desc, soft in zip(busy, busy_soft):
        env.source.send(desc["tag"], soft)
    env.source.send(short["tag"], short_soft[:128])
    env.source.send(racing["tag"], racing_soft)

    # The racing TB must be presented and its command counted while the path is busy
    sent = await wait_stream_stopped(env, 500)
    count, _ = await command_status(env)
    presented = int(dut.s_axis_soft_tuser.value) if int(dut.s_axis_soft_tvalid.value) else None
    dut._log.info("stream stopped after %d beats, %d commands counted, tag %s presented since cycle %s", sent,
                  count, presented, watch.first_offered.get(presented))
    assert presented == racing["tag"] and racing["tag"] not in watch.first_beats and count == 2, \
        f"the path did not hold the racing TB presented with its command counted: tag {presented}, count {count}"

    # Flush, then send the queued TB and a command pushed after the flush
    await env.axil.write(REG_CMD_CTRL, CMD_FLUSH)
    dut._log.info("flush accepted in cycle %d, %d cycles after the racing TB was presented", watch.written[-1],
                  watch.written[-1] - watch.first_offered[racing["tag"]])
    await env.push(command_word(later))
    env.source.send(queued["tag"], queued_soft)
    env.source.send(later["tag"], later_soft)
    expected = [expect_decode(desc, soft) for desc, soft in zip(busy, busy_soft)]
    expected.append(expect_decode(short, padded(short_soft, 128, short["G"]), status=ST_LEN_ERR))
    expected += [expect_empty(racing["tag"], ST_FLUSHED, C=0), expect_empty(queued["tag"], ST_FLUSHED, C=0),
                 expect_decode(later, later_soft)]
    await env.check(expected, cycles=200_000)
    assert await command_status(env) == (0, 0), "commands left after the flush"
    dut._log.info("flush with the path busy ended the presented and the queued command, dropped their TBs, and the "
                  "next command decoded")


@cocotb.test()
async def flush_output_stalled(dut):
    """A flush while the output stream is stalled and the decode path is full ends exactly the commands that
    CMD_STATUS counts, lets the taken command whose TB is presented and waiting for its read run, and drops the TBs
    queued right behind it as older tags."""
    env = InlineEnv(dut, seed=71, soft_gap=0.0, dec_ready=1.0)
    start_watchdog(env.clk, 400_000, "flush_output_stalled")
    rng = np.random.default_rng(71)
    await env.start(LANES)
    watch = PortWatch(env)
    tag = 0x1100

    # Fill the command FIFO and the stream with the output stalled
    env.sink.ready = 0.0
    commands = [command(tag + n, **SMALL) for n in range(CMD_DEPTH)]
    streams = [transmit(desc, rng)[1] for desc in commands]
    for desc in commands:
        await env.push(command_word(desc))
    for desc, soft in zip(commands, streams):
        env.source.send(desc["tag"], soft)

    # Wait until the stream has stopped for a long time
    sent = await wait_stream_stopped(env, 3000)
    count, _ = await command_status(env)
    taken = CMD_DEPTH - count
    presented = int(dut.s_axis_soft_tuser.value) if int(dut.s_axis_soft_tvalid.value) else None
    assert count and presented is not None, f"stream stopped with {count} commands counted and TB {presented} presented"
    assert presented not in watch.first_beats, f"TB {presented} presented after some of its beats were taken"
    owner = "a counted" if presented - tag >= taken else "a taken"
    dut._log.info("stream stopped after %d beats with the output stalled, %d commands taken and %d counted, the "
                  "first beat of tag %d (%s command) presented since cycle %d", sent, taken, count, presented, owner,
                  watch.first_offered[presented])

    # Flush with the path still blocked, then let the output go
    await env.axil.write(REG_CMD_CTRL, CMD_FLUSH)
    await env.cycles(50)
    assert env.source.sent_beats == sent, "the stream moved while the output was stalled"
    env.sink.ready = 0.7
    after = command(tag + CMD_DEPTH, **SMALL)
    after_soft = transmit(after, rng)[1]
    await env.push(command_word(after))
    env.source.send(after["tag"], after_soft)
    expected = [expect_decode(desc, soft) for desc, soft in zip(commands[:taken], streams)]
    expected += [expect_empty(desc["tag"], ST_FLUSHED, C=0) for desc in commands[taken:]]
    await env.check(expected + [expect_decode(after, after_soft)], cycles=100_000)
    assert await command_status(env) == (0, 0), "commands left after the flush"
    dut._log.info("flush ended the %d counted commands and dropped their TBs, the %d taken ones ran, and the next "
                  "command decoded", count, taken)
