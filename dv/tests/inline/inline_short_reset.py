"""Inline reset of one clock cycle"""
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import decoder, job
from nrv_model.graph import ROWS
from tb.clock import start_watchdog
from tb.inline_env import HANDSHAKE_OUTPUTS, REG_CMD_STATUS, REG_CMD_WORD, REG_IRQ_ENABLE, InlineEnv
from tb.inline_stim import CHECKED_FIELDS, LANES, command, command_word, expect_decode, transmit

REG_DEC_STATUS = 0x018
REG_DEC_CTRL = 0x01C
DEC_CTRL_RESET = 0x3
TABLE_BASE = {1: 0x300, 2: 0x320}
WORDS = 6
HARQ_BASE = 0x60000
LONG = {"A": 1000, "G": 2400, "Qm": 4, "et_en": 0, "max_iter": 16}


def table_words(tables):
    return [(TABLE_BASE[bg] + 4 * word, value) for bg in (1, 2)
            for word, value in enumerate(decoder.table_words(bg, tables[bg]))]


def nonzero_tables(rng):
    """Random entries of both graphs with every one of the twelve words nonzero."""
    while True:
        tables = {bg: [rng.randint(-8, 7) for _ in range(ROWS[bg])] for bg in (1, 2)}
        if all(value for _, value in table_words(tables)):
            return tables


def high_outputs(dut):
    return [name for name in HANDSHAKE_OUTPUTS if int(getattr(dut, name).value)]


async def one_cycle_reset(env):
    """Hold rst_n low for exactly one rising edge, with the register driver, the stream agents and the memory
    reset alongside, and return the handshake outputs seen high meanwhile."""
    dut = env.dut
    await RisingEdge(env.clk)
    env.source.clear()
    env.axil.idle()
    env.harq.reset()
    dut.rst_n.value = 0
    await ReadOnly()
    problems = [f"{name} high in the cycle rst_n fell" for name in high_outputs(dut)]

    # Release after the one edge that samples rst_n low
    await RisingEdge(env.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    problems += [f"{name} high after the edge that sampled rst_n low" for name in high_outputs(dut)]
    await RisingEdge(env.clk)
    env.sink.clear()
    return problems


def sensitive_command(np_rng, tag, tables, attempts=30):
    """A command whose model output with the written tables and the correction off differs from the one with
    the reset values."""
    for _ in range(attempts):
        desc = command(tag, 1000, 2400, Qm=4, offset=2)
        _, soft = transmit(desc, np_rng, 24.0, float(np_rng.uniform(8.0, 14.0)))
        reset_state = expect_decode(desc, soft)
        written = expect_decode_with(desc, soft, tables)
        if (reset_state["payload"], reset_state["fields"]) != (written["payload"], written["fields"]):
            return desc, soft, reset_state
    raise AssertionError(f"tag {tag:#06x}: no command in {attempts} tries whose result depends on the tables")


def expect_decode_with(desc, soft, tables):
    """Model output and sideband fields with the given tables and the min1 correction off."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), None, lanes=LANES, tables=tables,
                            corrections={1: False, 2: False})
    return {"payload": result["output"], "fields": {name: result["record"][name] for name in CHECKED_FIELDS}}


@cocotb.test()
async def short_reset_with_jobs(dut):
    """A reset of one cycle while the decode path holds commands clears the offset tables, DEC_CTRL and the
    command FIFO, an access in the first cycle after it is served, and a later command decodes as the model
    says with the reset values."""
    env = InlineEnv(dut, seed=231, dec_ready=0.6)
    start_watchdog(env.clk, 120_000, "short_reset_with_jobs")
    rng = random.Random(231)
    np_rng = np.random.default_rng(231)
    await env.start(LANES)

    # Write both tables, DEC_CTRL and IRQ_ENABLE while the path is idle
    tables = nonzero_tables(rng)
    writes = table_words(tables) + [(REG_DEC_CTRL, 0), (REG_IRQ_ENABLE, 1 << 16)]
    for address, value in writes:
        await env.axil.write(address, value)
    for address, value in writes:
        seen = await env.axil.read(address)
        assert seen == value, f"register {address:#05x} reads {seen:#x} after writing {value:#x}"
    dut._log.info("twelve table words, DEC_CTRL and IRQ_ENABLE written and read back")

    # Start long commands, the second with HARQ, and wait until the first is decoding
    descs = [command(0x2400 + n, **LONG, harq_en=int(n == 1), harq_addr=HARQ_BASE) for n in range(3)]
    for desc in descs:
        _, soft = transmit(desc, np_rng)
        env.harq.track(desc)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
    first_beats = -(-descs[0]["G"] // 64)
    while env.source.sent_beats < first_beats:
        await RisingEdge(env.clk)
    await env.cycles(400)
    idle = await env.axil.read(REG_DEC_STATUS) & 1
    queued = await env.axil.read(REG_CMD_STATUS) & 0x1F
    dut._log.info("%d soft beats taken, %d commands ended, CMD_STATUS %d, DEC_STATUS idle %d, %d HARQ reads and "
                  "%d writes so far", env.source.sent_beats, len(env.sink.done), queued, idle, len(env.memory.reads),
                  len(env.memory.writes))
    assert not idle, "DEC_STATUS shows the decode path idle with commands decoding"

    # Reset for one cycle
    problems = await one_cycle_reset(env)
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} handshake outputs high around the reset, first: {problems[0]}"

    # Read in the first cycle after reset, then every register the block wrote back
    word = await env.axil.read(TABLE_BASE[1])
    dut._log.info("OFFSET_BG1_0 read in the first cycle after the reset: %#x", word)
    seen = {address: await env.axil.read(address) for address, _ in writes}
    seen[REG_DEC_STATUS] = await env.axil.read(REG_DEC_STATUS)
    seen[REG_CMD_STATUS] = await env.axil.read(REG_CMD_STATUS)
    seen[REG_CMD_WORD] = await env.axil.read(REG_CMD_WORD)
    want = {address: 0 for address, _ in writes}
    want.update({REG_DEC_CTRL: DEC_CTRL_RESET, REG_DEC_STATUS: 1, REG_CMD_STATUS: 0, REG_CMD_WORD: 0})
    wrong = [f"{address:#05x} reads {seen[address]:#x}, expected {value:#x}" for address, value in want.items()
             if seen[address] != value]
    assert word == 0, f"OFFSET_BG1_0 reads {word:#x} in the first cycle after the reset"
    assert not wrong, f"{len(wrong)} registers not at their reset values: {'; '.join(wrong)}"
    dut._log.info("tables, DEC_CTRL, IRQ_ENABLE, DEC_STATUS, CMD_STATUS and CMD_WORD0 at their reset values")

    # Decode a command that the old tables would have changed
    base = len(env.sink.done)
    desc, soft, want_after = sensitive_command(np_rng, 0x2500, tables)
    await env.push(command_word(desc))
    env.source.send(desc["tag"], soft)
    await env.check([want_after], base)
    dut._log.info("command after the reset decoded as the model says with the tables at zero and the correction on")
