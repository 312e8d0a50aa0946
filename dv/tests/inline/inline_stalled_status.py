"""Inline status beats held under CMD_CTRL writes"""
import random
from collections import deque

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_STATUS, InlineEnv, unpack_sideband
from tb.inline_stim import LANES, command, command_word, expect_decode, transmit

REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
CMD_FLUSH = 1 << 1
ST_ABORTED = 4
ST_FLUSHED = 5
SMALL = {"A": 200, "G": 1200, "bg2": 1}
FIELD_NAMES = ("TDATA", "TKEEP", "TLAST", "TUSER")
RANDOM_SEEDS = (211, 212, 213, 214)


class ReadyPlan:
    """Stands in for the sink's random source, so that TREADY follows a pattern the test sets.

    The sink draws once per cycle and raises TREADY when the draw is below its threshold of 0.5.
    """

    def __init__(self, seed=0):
        self.rng = random.Random(seed)
        self.mode = "low"
        self.period = 4
        self.probability = 0.0
        self.count = 0

    def hold(self):
        self.mode = "low"

    def every(self, period):
        self.mode, self.period, self.count = "every", period, 0

    def chance(self, probability):
        self.mode, self.probability = "chance", probability

    def random(self):
        self.count += 1
        if self.mode == "every":
            ready = self.count % self.period == 0
        elif self.mode == "chance":
            ready = self.rng.random() < self.probability
        else:
            ready = False
        return 0.0 if ready else 1.0


class OutputWatch:
    """Cycle log of the decoded stream and of the register writes, with a check that every presented beat keeps
    TDATA, TKEEP, TLAST and TUSER until its handshake."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.beats = []
        self.violations = []
        self.writes = []
        self.addresses = deque()
        self.data = deque()
        self.open_writes = deque()
        self.held = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.held = None
                continue
            self._sample_writes(dut)
            self._sample_output(dut)

    def _sample_writes(self, dut):
        # Pair address and data handshakes in order, the later one giving the cycle of acceptance
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            self.addresses.append((self.cycle, int(dut.s_axil_awaddr.value) & 0xFFC))
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            self.data.append((self.cycle, int(dut.s_axil_wdata.value)))
        while self.addresses and self.data:
            (address_cycle, address), (data_cycle, value) = self.addresses.popleft(), self.data.popleft()
            self.writes.append({"accepted": max(address_cycle, data_cycle), "address": address, "value": value,
                                "response": None})
            self.open_writes.append(self.writes[-1])
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and self.open_writes:
            self.open_writes.popleft()["response"] = self.cycle

    def _sample_output(self, dut):
        valid = int(dut.m_axis_dec_tvalid.value)
        ready = int(dut.m_axis_dec_tready.value)
        fields = None
        if valid:
            fields = (int(dut.m_axis_dec_tdata.value), int(dut.m_axis_dec_tkeep.value),
                      int(dut.m_axis_dec_tlast.value), int(dut.m_axis_dec_tuser.value))

        # Compare a held beat with what is presented now
        if self.held is not None:
            beat = self.held
            if fields != beat["fields"]:
                self.violations.append(self._describe(beat, fields))
                self.env.log.error(self.violations[-1])
                beat["changed"] = True
            beat["stalled"] += 1
        if fields is None:
            self.held = None
            return
        if self.held is None:
            self.held = {"first": self.cycle, "fields": fields, "stalled": 0, "changed": False,
                         "tag": fields[3] & 0xFFFF, "status": fields[3] >> 16 & 0xFF, "last": fields[2],
                         "taken": None}
            self.beats.append(self.held)
            if fields[2]:
                self.env.log.info("cycle %d: TLAST beat of tag %#06x presented with status %d", self.cycle,
                                  self.held["tag"], self.held["status"])
        self.held["fields"] = fields
        if ready:
            self.held["taken"] = self.cycle
            self.held = None

    def _describe(self, beat, fields):
        if fields is None:
            return f"cycle {self.cycle}: beat of tag {beat['tag']} presented since cycle {beat['first']} withdrawn"
        changed = []
        for name, before, after in zip(FIELD_NAMES, beat["fields"], fields):
            if before != after:
                if name == "TUSER":
                    old, new = unpack_sideband(before), unpack_sideband(after)
                    changed.append("TUSER " + ", ".join(f"{key} {old[key]} to {new[key]}" for key in old
                                                        if old[key] != new[key]))
                else:
                    changed.append(f"{name} {before:#x} to {after:#x}")
        return (f"cycle {self.cycle}: TLAST beat of tag {beat['tag']} presented since cycle {beat['first']} with "
                f"TREADY low changed: {'; '.join(changed)}")

    def written(self, address, after=0):
        """Writes to an address accepted after a cycle, each with its cycles of acceptance and response."""
        return [write for write in self.writes if write["address"] == address and write["accepted"] > after]

    def presented(self, tag):
        """Cycle in which the TLAST beat of a tag was first presented, or None."""
        return next((beat["first"] for beat in self.beats if beat["last"] and beat["tag"] == tag), None)

    def status_beat(self, status, after):
        """A TLAST beat with the given status that is presented and not yet taken, first presented after a cycle."""
        return next((beat for beat in self.beats if beat["last"] and beat["status"] == status and
                     beat["taken"] is None and beat["first"] > after), None)


def rule_statuses(events, watch):
    """Statuses allowed for each command by the order of the pushes and CMD_CTRL writes and the cycles of the
    TLAST beats.

    A flush ends every command pushed before it that no write has ended yet with status flushed. An abort ends
    those with status aborted, and also a flushed command whose TLAST beat was not yet presented. A beat presented
    by the cycle the abort is accepted keeps status flushed, and one first presented after it carries status
    aborted.
    """
    allowed, waiting = {}, []
    for event in events:
        if event[0] == "push":
            waiting.append(event[1])
            continue
        _, value, write = event
        if value & CMD_ABORT:
            for tag, states in allowed.items():
                first = watch.presented(tag)
                if ST_FLUSHED in states and (first is None or first > write["accepted"]):
                    allowed[tag] = {ST_ABORTED}
        for tag in waiting:
            allowed[tag] = {ST_ABORTED} if value & CMD_ABORT else {ST_FLUSHED}
        waiting = []
    return allowed


async def write_ctrl(env, watch, value, at=None):
    """Write CMD_CTRL, presented so that it can be accepted in the given watch cycle, and return the write."""
    while at is not None and watch.cycle < at - 1:
        await RisingEdge(env.clk)
    mark = watch.cycle
    await env.axil.write(REG_CMD_CTRL, value)
    return watch.written(REG_CMD_CTRL, mark)[0]


async def push(env, watch, events, tag):
    await env.push(command_word(command(tag, **SMALL)), wait_room=False)
    events.append(("push", tag))


def report(env, watch, expected, base):
    """Log every TLAST beat and return the mismatches against the expected statuses, one empty beat each."""
    done = env.sink.done[base:]
    problems = list(watch.violations)
    if len(done) != len(expected):
        problems.append(f"{len(done)} commands ended, expected {len(expected)}")
    for (tag, allowed), got in zip(expected, done):
        beat = next((beat for beat in watch.beats if beat["last"] and beat["tag"] == tag), None)
        if beat is None:
            problems.append(f"tag {tag:#06x}: no TLAST beat of this tag seen by the watch")
            continue
        want = " or ".join(str(status) for status in sorted(allowed))
        env.log.info("tag %#06x: status %d, expected %s, presented in cycle %d, taken in cycle %s after %d stalled "
                     "cycles", got["tag"], got["status"], want, beat["first"], beat["taken"], beat["stalled"])
        if got["tag"] != tag or got["status"] not in allowed:
            problems.append(f"tag {tag:#06x}: ended as tag {got['tag']:#06x} with status {got['status']}, expected "
                            f"status {want}")
        if not got["empty"] or got["beats"] != 1:
            problems.append(f"tag {tag:#06x}: {got['beats']} beats with {len(got['payload'])} bytes, expected one "
                            "beat with TKEEP zero")
        nonzero = [name for name in ("tb_crc_ok", "resp", "phase", "C", "fail_count", "iter_min", "iter_max")
                   if got[name]]
        if nonzero:
            problems.append(f"tag {tag:#06x}: sideband fields {nonzero} not zero")
    return problems + env.sink.errors


async def wait_ended(env, count, limit=20_000):
    for _ in range(limit):
        if len(env.sink.done) >= count:
            return
        await RisingEdge(env.clk)
    raise AssertionError(f"{len(env.sink.done)} of {count} commands ended within {limit} cycles")


async def decode_after(env, rng, tag):
    """Push one command with its TB and check that it decodes as the model says."""
    desc = command(tag, **SMALL)
    _, soft = transmit(desc, rng)
    base = len(env.sink.done)
    await env.push(command_word(desc))
    env.source.send(desc["tag"], soft)
    await env.check([expect_decode(desc, soft)], base)


async def start(dut, seed, name, cycles):
    env = InlineEnv(dut, seed=seed, soft_gap=0.0, dec_ready=0.5)
    plan = ReadyPlan(seed)
    env.sink.rng = plan
    start_watchdog(env.clk, cycles, name)
    await env.start(LANES)
    return env, plan, OutputWatch(env)


@cocotb.test()
async def abort_on_stalled_status(dut):
    """Six commands flushed and then aborted leave one at a time under a slow TREADY, and a third abort that acts
    while an aborted TLAST beat is stalled leaves that beat unchanged."""
    env, plan, watch = await start(dut, 201, "abort_on_stalled_status", 40_000)
    first = 0x2200
    tags = [first + n for n in range(6)]
    events = []

    # Queue six commands without their TBs and hold TREADY low
    for tag in tags:
        await push(env, watch, events, tag)
    queued = await env.axil.read(REG_CMD_STATUS) & 0x1F
    assert queued == len(tags), f"CMD_STATUS counts {queued} of {len(tags)} commands"

    # Flush, then abort four cycles after the flush was accepted
    flushed = await write_ctrl(env, watch, CMD_FLUSH)
    events.append(("ctrl", CMD_FLUSH, flushed))
    aborted = await write_ctrl(env, watch, CMD_FLUSH | CMD_ABORT, at=flushed["accepted"] + 4)
    events.append(("ctrl", CMD_FLUSH | CMD_ABORT, aborted))
    dut._log.info("flush accepted in cycle %d, flush and abort accepted in cycle %d and answered in cycle %d",
                  flushed["accepted"], aborted["accepted"], aborted["response"])

    # Let the beats leave about one cycle in four until an aborted beat waits with TREADY held low
    beat = None
    while beat is None or beat["taken"] is not None:
        plan.every(4)
        beat = None
        while beat is None:
            await RisingEdge(env.clk)
            beat = watch.status_beat(ST_ABORTED, aborted["accepted"])
        plan.hold()
        await env.cycles(2)

    # Abort again while the aborted beat waits
    third = await write_ctrl(env, watch, CMD_ABORT)
    events.append(("ctrl", CMD_ABORT, third))
    await env.cycles(16)
    dut._log.info("abort accepted in cycle %d while the TLAST beat of tag %#06x (status %d) waits since cycle %d",
                  third["accepted"], beat["tag"], beat["status"], beat["first"])
    assert beat["taken"] is None and beat["first"] < third["accepted"], \
        "the aborted beat was not stalled when the abort came"
    plan.every(4)

    # Check each beat and status against the rules
    await wait_ended(env, len(tags))
    statuses = rule_statuses(events, watch)
    expected = [(tag, statuses[tag]) for tag in tags]
    problems = report(env, watch, expected, 0)
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    dut._log.info("statuses %s kept on every stalled beat", [entry["status"] for entry in env.sink.done])

    # Check that the queue is empty and the next command runs
    queued = await env.axil.read(REG_CMD_STATUS) & 0x1F
    assert queued == 0, f"CMD_STATUS counts {queued} commands after all ended"
    plan.chance(0.7)
    await decode_after(env, np.random.default_rng(201), first + len(tags))
    dut._log.info("command pushed after the aborts decoded as the model says")


@cocotb.test()
async def random_flush_abort(dut):
    """Random flush and abort writes between pushes, under random TREADY, keep every presented beat and give each
    command the status of the specification's rules."""
    env, plan, watch = await start(dut, 210, "random_flush_abort", 60_000)
    tag = 0x2300
    base = 0
    for seed in RANDOM_SEEDS:
        rng = random.Random(seed)
        plan.rng = random.Random(seed + 1)
        plan.chance(rng.choice((0.1, 0.2, 0.35)))
        events, tags = [], []

        # Push up to fifteen commands in three rounds, each followed by a few CMD_CTRL writes
        for _ in range(3):
            for _ in range(rng.randint(3, 5)):
                await push(env, watch, events, tag)
                tags.append(tag)
                tag += 1
            for _ in range(rng.randint(2, 4)):
                await env.cycles(rng.randint(0, 8))
                value = rng.choice((CMD_ABORT, CMD_FLUSH, CMD_FLUSH, CMD_ABORT | CMD_FLUSH))
                events.append(("ctrl", value, await write_ctrl(env, watch, value)))
        writes = [("abort" if event[1] & CMD_ABORT else "flush", event[2]["accepted"]) for event in events
                  if event[0] == "ctrl"]
        dut._log.info("seed %d: %d commands, TREADY chance %.2f, writes %s", seed, len(tags), plan.probability,
                      writes)

        # Check the beats against the rules
        await wait_ended(env, base + len(tags))
        await env.cycles(20)
        statuses = rule_statuses(events, watch)
        problems = report(env, watch, [(tag, statuses[tag]) for tag in tags], base)
        for problem in problems:
            dut._log.error(problem)
        assert not problems, f"seed {seed}: {len(problems)} problems, first: {problems[0]}"
        stalled = sum(beat["stalled"] for beat in watch.beats if beat["tag"] in tags)
        dut._log.info("seed %d: %d commands ended as the rules say, %d stalled beat cycles unchanged", seed,
                      len(tags), stalled)
        base += len(tags)

    queued = await env.axil.read(REG_CMD_STATUS) & 0x1F
    assert queued == 0, f"CMD_STATUS counts {queued} commands after all ended"
    plan.chance(0.7)
    await decode_after(env, np.random.default_rng(210), tag)
    dut._log.info("command pushed after the random writes decoded as the model says")
