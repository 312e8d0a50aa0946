"""Inline abort on a held soft-bit beat"""
import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb import inline_stim
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import command_word, either, expect_decode, sized_command, transmit
from tb.top_jobs import sizes_at
from inline_halves_base import CMD_ABORT, REG_CMD_CTRL, expect_aborted, log_outputs

BG1 = 0

# Abort points in beats of the aborted TB, and the tag of the first command
POINT_STEP = 2
FIRST_TAG = 0x1600


class StreamWatch:
    """Follows the soft-bit stream beat by beat and notes where each CMD_CTRL write lands on it."""

    def __init__(self, env):
        self.env = env
        self.beat = 0
        self.tag = None
        self.armed = False
        self.landed = None
        self.held = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clk)
            await ReadOnly()
            valid = int(dut.s_axis_soft_tvalid.value)
            ready = int(dut.s_axis_soft_tready.value)

            # Count the cycles each beat of a TB waits for TREADY
            if valid:
                self.tag = int(dut.s_axis_soft_tuser.value)
            if valid and not ready:
                self.held[self.beat] = self.held.get(self.beat, 0) + 1

            # The regfile raises the abort in the cycle its B response appears
            if self.armed and int(dut.s_axil_bvalid.value):
                self.landed = (self.beat, bool(valid and not ready))
                self.armed = False

            if valid and ready:
                self.beat = 0 if int(dut.s_axis_soft_tlast.value) else self.beat + 1

    async def abort(self):
        self.armed = True
        self.landed = None
        await self.env.axil.write(REG_CMD_CTRL, CMD_ABORT)
        return self.landed


@cocotb.test()
async def abort_held_beat(dut):
    """An abort written at a sweep of points over one TB's soft beats, with a decode ahead of it holding the
    stream, ends the TB's command aborted whether or not a beat was held, and the next command decodes."""
    env = InlineEnv(dut, seed=76, soft_gap=0.0)
    start_watchdog(env.clk, 400_000, "abort_held_beat")
    rng = np.random.default_rng(76)
    await env.start(inline_stim.LANES)
    watch = StreamWatch(env)
    sizes = sizes_at(BG1, 64, inline_stim.LANES)
    size = [sizes[-1]]
    tag = FIRST_TAG
    beats = -(-sized_command(0, BG1, size, 0.5, rng)["G"] // 64)
    results = []
    for point in range(0, beats, POINT_STEP):
        lead = sized_command(tag, BG1, size, 0.5, rng, et_en=0, max_iter=8)
        target = sized_command(tag + 1, BG1, size, 0.5, rng, et_en=0, max_iter=8)
        tag += 2
        _, lead_soft = transmit(lead, rng)
        _, target_soft = transmit(target, rng)
        watch.held = {}
        base = len(env.sink.done)
        await env.push(command_word(lead))
        await env.push(command_word(target))
        env.source.send(lead["tag"], lead_soft)
        env.source.send(target["tag"], target_soft)

        # Write the abort once the given number of the second TB's beats were taken
        while watch.tag != target["tag"] or watch.beat < point:
            await RisingEdge(env.clk)
        beat, held = await watch.abort()
        results.append((point, beat, held))
        dut._log.info("abort at beat %d of %d: landed on beat %d, %s; held cycles per beat %s", point, beats, beat,
                      "beat held" if held else "stream moving", dict(sorted(watch.held.items())))

        # Accept the first command decoded or aborted, since it may end before the write
        expected = [either(expect_decode(lead, lead_soft), *expect_aborted(lead)["choices"]), expect_aborted(target)]
        await env.check(expected, base, cycles=60_000)
        log_outputs(env, base)

    # Decode one command after the last abort
    after = sized_command(tag, BG1, size, 0.5, rng)
    _, after_soft = transmit(after, rng)
    base = len(env.sink.done)
    await env.push(command_word(after))
    env.source.send(after["tag"], after_soft)
    await env.check([expect_decode(after, after_soft)], base)
    log_outputs(env, base)

    # Require aborts on a beat held inside a TB, where the adapter serves the stream
    held = [point for point, beat, was_held in results if was_held and beat > 0]
    dut._log.info("%d aborts, %d on a beat held inside the TB (at points %s)", len(results), len(held), held)
    assert held, "no abort landed on a soft-bit beat held inside a TB"
