"""Inline offset table tests"""
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import decoder, job
from nrv_model.graph import ROWS
from tb.clock import start_watchdog
from tb.inline_env import REG_CMD_PUSH, REG_CMD_STATUS, REG_CMD_WORD, InlineEnv
from tb.inline_stim import (CHECKED_FIELDS, LANES, ST_OK, command, command_word, either, expect_empty, expect_failed,
                            stream_until_decoding, transmit)

REG_DEC_STATUS = 0x018
REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
ST_ABORTED = 4
TABLE_BASE = {1: 0x300, 2: 0x320}
WORDS = 6
OKAY, SLVERR = 0, 2


def table_address(bg, word):
    return TABLE_BASE[bg] + 4 * word


def zero_tables():
    return {bg: [0] * ROWS[bg] for bg in (1, 2)}


def random_tables(rng):
    return {bg: [rng.randint(-8, 7) for _ in range(ROWS[bg])] for bg in (1, 2)}


def expect_with(desc, soft, tables):
    """Model output of one command decoded with the given offset tables."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), None, lanes=LANES, tables=tables)
    record = result["record"]
    assert record["status"] == ST_OK, f"tag {desc['tag']}: model status {record['status']}"
    fields = {name: record[name] for name in CHECKED_FIELDS}
    return {"tag": desc["tag"], "status": ST_OK, "payload": result["output"], "fields": fields,
            "harq": result["harq"], "tbp": result["tbp"], "desc": desc, "blocks": result["blocks"]}


def sensitive_command(rng, tag, tables, other, sigma=(8.0, 14.0), attempts=30, **fields):
    """A command and its soft bits whose model output differs between the two sets of tables."""
    for _ in range(attempts):
        desc = command(tag, **fields)
        _, soft = transmit(desc, rng, 24.0, rng.uniform(*sigma))
        want = expect_with(desc, soft, tables)
        if other is None:
            return desc, soft, want
        alternative = expect_with(desc, soft, other)
        if alternative["payload"] != want["payload"] or alternative["fields"] != want["fields"]:
            return desc, soft, want
    raise AssertionError(f"tag {tag}: no command in {attempts} tries whose result depends on the table")


class TableAccess:
    """Register writes that return BRESP, alone or back to back."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.clk = env.clk
        self.cycle = 0
        cocotb.start_soon(self.count())

    async def count(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1

    def present(self, address, data, strobe=0xF):
        dut = self.dut
        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = address
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = data & 0xFFFFFFFF
        dut.s_axil_wstrb.value = strobe

    async def writes(self, accesses, timeout=4000):
        """Write each (address, data) in turn, presenting the next one in the cycle after the previous one is
        accepted, and return the acceptance cycles and the responses."""
        dut = self.dut
        axil = self.env.axil
        assert not axil.busy, "overlapping register accesses"
        axil.busy = True
        accepted, responses = [], []
        index = 0
        address_done = data_done = False
        self.present(*accesses[0])
        dut.s_axil_bready.value = 1
        for _ in range(timeout):
            await ReadOnly()
            address_now = index < len(accesses) and not address_done and int(dut.s_axil_awready.value)
            data_now = index < len(accesses) and not data_done and int(dut.s_axil_wready.value)
            if int(dut.s_axil_bvalid.value):
                responses.append(int(dut.s_axil_bresp.value))
            await RisingEdge(self.clk)
            address_done |= bool(address_now)
            data_done |= bool(data_now)
            if address_now:
                dut.s_axil_awvalid.value = 0
            if data_now:
                dut.s_axil_wvalid.value = 0
            if address_done and data_done and index < len(accesses):
                accepted.append(self.cycle)
                index += 1
                address_done = data_done = False
                if index < len(accesses):
                    self.present(*accesses[index])
            if len(responses) == len(accesses):
                break
        dut.s_axil_bready.value = 0
        axil.busy = False
        assert len(responses) == len(accesses), f"{len(responses)} responses to {len(accesses)} writes"
        return accepted, responses

    async def write(self, address, data, strobe=0xF):
        _, responses = await self.writes([(address, data, strobe)])
        return responses[0]

    async def write_tables(self, tables, junk_rng=None):
        responses = []
        for bg in (1, 2):
            words = decoder.table_words(bg, tables[bg])
            if junk_rng is not None:
                spare = 4 * (ROWS[bg] - 8 * (WORDS - 1))
                words[WORDS - 1] |= junk_rng.getrandbits(32) & ~((1 << spare) - 1) & 0xFFFFFFFF
            for word, value in enumerate(words):
                responses.append(await self.write(table_address(bg, word), value))
        return responses

    async def read_tables(self):
        return {bg: [await self.env.axil.read(table_address(bg, w)) for w in range(WORDS)] for bg in (1, 2)}

    async def check_tables(self, tables, when):
        seen = await self.read_tables()
        for bg in (1, 2):
            want = decoder.table_words(bg, tables[bg])
            assert seen[bg] == want, (f"{when}: BG{bg} table reads {[hex(v) for v in seen[bg]]}, "
                                      f"expected {[hex(v) for v in want]}")

    async def dec_idle(self):
        return await self.env.axil.read(REG_DEC_STATUS) & 1

    async def write_command_words(self, desc):
        word = command_word(desc)
        for index in range(16):
            await self.env.axil.write(REG_CMD_WORD + 4 * index, (word >> (32 * index)) & 0xFFFFFFFF)


async def setup(dut, seed, name, cycles=200000):
    env = InlineEnv(dut, seed=seed)
    start_watchdog(env.clk, cycles, name)
    await env.start(LANES)
    return env, TableAccess(env), random.Random(seed), np.random.default_rng(seed)


async def write_expect(access, tables, resp, when, log, junk_rng=None):
    responses = await access.write_tables(tables, junk_rng)
    assert all(r == resp for r in responses), f"{when}: table writes answered {responses}, expected {resp}"
    log.info("%s: %d table writes answered %d", when, len(responses), resp)


@cocotb.test()
async def tables_while_idle(dut):
    """Tables written while idle read back and decode commands of both graphs."""
    env, access, rng, np_rng = await setup(dut, 81, "tables_while_idle")
    log = dut._log
    assert await access.dec_idle(), "DEC_STATUS busy after reset"
    await access.check_tables(zero_tables(), "after reset")

    # Write tables with bits past the last row set
    tables = random_tables(rng)
    await write_expect(access, tables, OKAY, "idle", log, junk_rng=rng)
    await access.check_tables(tables, "idle")

    # Decode commands of both graphs with them
    tag = 0x0300
    expected = []
    for number, (bg2, a, g, offset) in enumerate(((0, 1000, 2400, 2), (1, 200, 1200, 0), (1, 560, 1800, 15),
                                                 (0, 480, 1500, 6), (1, 560, 2400, 1))):
        desc, soft, want = sensitive_command(np_rng, tag + number, tables, zero_tables(), A=a, G=g, bg2=bg2,
                                             offset=offset, max_iter=rng.randint(3, 12))
        await env.push(command_word(desc))
        assert not await access.dec_idle(), "DEC_STATUS idle with a command queued"
        env.source.send(desc["tag"], soft)
        expected.append(want)
    await env.check(expected)
    assert await access.dec_idle(), "DEC_STATUS busy after every command ended"

    # Write other tables and decode again
    other = random_tables(rng)
    await write_expect(access, other, OKAY, "idle again", log)
    await access.check_tables(other, "idle again")
    base = len(env.sink.done)
    tag += 5
    more = []
    for number, bg2 in enumerate((1, 0)):
        desc, soft, want = sensitive_command(np_rng, tag + number, other, tables, A=560, G=1800, bg2=bg2)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        more.append(want)
    await env.check(more, base=base)
    log.info("tables while idle: %d commands bit-exact", len(expected) + len(more))

    # Check that a reset clears both tables
    await env.reset()
    assert await access.dec_idle(), "DEC_STATUS busy after a reset"
    await access.check_tables(zero_tables(), "after a second reset")


@cocotb.test()
async def table_write_while_decoding(dut):
    """A table write with commands queued or decoding is refused and changes no table and no result."""
    env, access, rng, np_rng = await setup(dut, 82, "table_write_while_decoding", 300000)
    log = dut._log
    old, new = random_tables(rng), random_tables(rng)
    await write_expect(access, old, OKAY, "before the commands", log)

    # Queue a command with no soft bits yet
    tag = 0x0400
    plan = [(0, 1000, 2400), (1, 560, 1800), (0, 1000, 3000), (1, 560, 2400)]
    commands = [sensitive_command(np_rng, tag + n, old, new, sigma=(26.0, 34.0), A=a, G=g, bg2=bg2, et_en=1,
                                  max_iter=rng.randint(20, 31), offset=rng.randint(0, 4))
                for n, (bg2, a, g) in enumerate(plan)]
    await env.push(command_word(commands[0][0]))
    assert not await access.dec_idle(), "DEC_STATUS idle with a command queued"
    await write_expect(access, new, SLVERR, "command queued", log)
    await access.check_tables(old, "command queued")

    # Stream every TB and write while both cores decode
    await stream_until_decoding(env, commands)
    assert len(env.sink.done) < 2, "the first commands ended before the table write"
    assert not await access.dec_idle(), "DEC_STATUS idle while commands decode"
    await write_expect(access, new, SLVERR, "cores decoding", log)
    await access.check_tables(old, "cores decoding")

    # Write with no strobe, which counts as a table write
    response = await access.write(table_address(2, 4), 0x12345678, strobe=0)
    assert response == SLVERR, f"table write without strobes while decoding answered {response}"
    await access.check_tables(old, "write without strobes")
    ended = len(env.sink.done)
    await env.check([want for _, _, want in commands])
    log.info("%d commands bit-exact with the old tables, %d had ended at the refused write", len(commands), ended)

    # Write once the last TLAST beat is out
    assert await access.dec_idle(), "DEC_STATUS busy after every command ended"
    await write_expect(access, new, OKAY, "after the commands", log)
    await access.check_tables(new, "after the commands")


@cocotb.test()
async def table_race_with_push(dut):
    """A table write accepted right after a CMD_PUSH is refused; one accepted right before it is used."""
    env, access, rng, np_rng = await setup(dut, 83, "table_race_with_push")
    log = dut._log
    first, second = random_tables(rng), random_tables(rng)
    await write_expect(access, first, OKAY, "start", log)

    # Push and write a table word in the next cycle
    tag = 0x0500
    desc, soft, want = sensitive_command(np_rng, tag, first, second, A=560, G=1800, bg2=1)
    await access.write_command_words(desc)
    word = decoder.table_words(1, second[1])[2]
    accepted, responses = await access.writes([(REG_CMD_PUSH, 1), (table_address(1, 2), word)])
    log.info("CMD_PUSH accepted at cycle %d, table word at %d, answered %s", accepted[0], accepted[1], responses)
    assert responses[0] == OKAY, f"CMD_PUSH answered {responses[0]}"
    assert responses[1] == SLVERR, f"table write {accepted[1] - accepted[0]} cycles after CMD_PUSH answered " \
                                   f"{responses[1]}"
    await access.check_tables(first, "after the push race")
    env.source.send(desc["tag"], soft)
    await env.check([want])

    # Write the last table word and push in the next cycle
    words = {bg: decoder.table_words(bg, second[bg]) for bg in (1, 2)}
    for bg in (1, 2):
        for index in range(WORDS - (bg == 2)):
            assert await access.write(table_address(bg, index), words[bg][index]) == OKAY
    desc, soft, want = sensitive_command(np_rng, tag + 1, second, first, A=1000, G=2400, bg2=0)
    await access.write_command_words(desc)
    accepted, responses = await access.writes([(table_address(2, WORDS - 1), words[2][WORDS - 1]),
                                               (REG_CMD_PUSH, 1)])
    log.info("last table word accepted at cycle %d, CMD_PUSH at %d, answered %s", accepted[0], accepted[1],
             responses)
    assert responses == [OKAY, OKAY], f"table write ahead of CMD_PUSH answered {responses}"
    await access.check_tables(second, "written ahead of the push")
    env.source.send(desc["tag"], soft)
    await env.check([want], base=1)
    log.info("push race: both commands bit-exact")


@cocotb.test()
async def dec_status_through_command_life(dut):
    """DEC_STATUS against CMD_STATUS and the TLAST beat, through the life of two commands."""
    env, access, rng, np_rng = await setup(dut, 84, "dec_status_through_command_life")
    log = dut._log
    samples = []

    async def sample(phase, want):
        queued = await env.queued()
        idle = await access.dec_idle()
        samples.append(idle)
        assert idle == want, f"{phase}: DEC_STATUS idle {idle}, expected {want} (CMD_STATUS {queued})"

    async def hold_last_beat(phase):
        """Sample while the command decodes, until its TLAST beat waits on TREADY."""
        env.sink.ready = 0.0
        while not (int(dut.m_axis_dec_tvalid.value) and int(dut.m_axis_dec_tlast.value)):
            await sample(phase, 0)
        await env.cycles(50)
        await sample(f"{phase}, TLAST presented", 0)

    await sample("reset", 1)
    tables = zero_tables()

    # Keep each payload within one output beat, so the first beat presented carries TLAST
    desc, soft, want = sensitive_command(np_rng, 0x0600, tables, None, A=256, G=1200, bg2=0, et_en=0, max_iter=12)
    await env.push(command_word(desc))
    await sample("pushed", 0)
    env.source.send(desc["tag"], soft)
    await hold_last_beat("first command")
    response = await access.write(table_address(1, 0), 0x11111111)
    assert response == SLVERR, f"table write with a TLAST beat waiting answered {response}"
    await access.check_tables(tables, "TLAST beat waiting")
    env.sink.ready = 0.7
    await env.check([want])
    await sample("first command ended", 1)

    # Write tables between the commands and decode the second with them
    second = random_tables(rng)
    await write_expect(access, second, OKAY, "between commands", log)
    desc, soft, want = sensitive_command(np_rng, 0x0601, second, tables, A=256, G=1200, bg2=1, max_iter=12)
    await env.push(command_word(desc))
    await sample("second pushed", 0)
    env.source.send(desc["tag"], soft)
    await hold_last_beat("second command")
    env.sink.ready = 0.7
    await env.check([want], base=1)
    await sample("second command ended", 1)
    changes = [samples[0]] + [v for previous, v in zip(samples, samples[1:]) if v != previous]
    log.info("DEC_STATUS: %d samples, values in order %s", len(samples), changes)
    assert changes == [1, 0, 1, 0, 1], f"DEC_STATUS went through {changes}"


@cocotb.test()
async def table_after_abort(dut):
    """After a command abort in mid-decode, table writes follow DEC_STATUS, and later commands use the new tables."""
    env, access, rng, np_rng = await setup(dut, 85, "table_after_abort")
    log = dut._log
    old, new = random_tables(rng), random_tables(rng)
    await write_expect(access, old, OKAY, "before the commands", log)

    # Decode long commands and abort them once both cores hold one
    tag = 0x0700
    commands = [sensitive_command(np_rng, tag + n, old, None, A=1000, G=2400, bg2=0, et_en=0, max_iter=31)
                for n in range(3)]
    for desc, soft, _ in commands:
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
    first_beats = sum(-(-desc["G"] // 64) for desc, _, _ in commands[:2])
    while env.source.sent_beats < first_beats:
        await RisingEdge(env.clk)
    await env.cycles(300)
    await access.write(REG_CMD_CTRL, CMD_ABORT)
    log.info("commands aborted")

    # Write one word at a time until DEC_STATUS shows idle
    word = decoder.table_words(2, new[2])[0]
    refused = 0
    for _ in range(2000):
        before = await access.dec_idle()
        response = await access.write(table_address(2, 0), word)
        after = await access.dec_idle()
        if not before and not after:
            assert response == SLVERR, f"table write between two busy DEC_STATUS reads answered {response}"
        if before:
            assert response == OKAY, f"table write after DEC_STATUS showed idle answered {response}"
        if response == OKAY:
            break
        refused += 1
        await env.cycles(20)
    assert response == OKAY, "no table write accepted after the abort"
    assert refused, "the first table write after the abort was accepted with aborted commands unfinished"
    outcomes = [either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8),
                       want) for desc, _, want in commands]
    await env.check(outcomes)
    log.info("after the abort: %d writes refused, then accepted, statuses %s", refused,
             [done["status"] for done in env.sink.done])

    # Write the rest of the tables and decode with them
    await write_expect(access, new, OKAY, "after the abort", log)
    await access.check_tables(new, "after the abort")
    base = len(env.sink.done)
    later = []
    for number, bg2 in enumerate((1, 0)):
        desc, soft, want = sensitive_command(np_rng, tag + 3 + number, new, old, A=560, G=2400, bg2=bg2)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        later.append(want)
    await env.check(later, base=base)
    log.info("after the abort: %d commands bit-exact with the new tables", len(later))


REG_DEC_CTRL = 0x01C
CTRL_RESET = 0x3


def corrections_of(value):
    return {1: bool(value & 1), 2: bool(value & 2)}


def expect_corr(desc, soft, value):
    """Model output of one command decoded with zero tables and DEC_CTRL at value."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), None, lanes=LANES,
                            tables=zero_tables(), corrections=corrections_of(value))
    record = result["record"]
    assert record["status"] == ST_OK, f"tag {desc['tag']}: model status {record['status']}"
    fields = {name: record[name] for name in CHECKED_FIELDS}
    return {"tag": desc["tag"], "status": ST_OK, "payload": result["output"], "fields": fields,
            "harq": result["harq"], "tbp": result["tbp"], "desc": desc, "blocks": result["blocks"]}


def ctrl_command(rng, tag, value, other, sigma=(24.0, 32.0), attempts=30, **fields):
    """A command and its soft bits whose model output differs between the two DEC_CTRL values.

    The correction seldom changes a block that converges in a few iterations, so the default noise puts most
    blocks past the point where they converge.
    """
    for _ in range(attempts):
        desc = command(tag, **fields)
        _, soft = transmit(desc, rng, 24.0, rng.uniform(*sigma))
        want = expect_corr(desc, soft, value)
        alternative = expect_corr(desc, soft, other)
        if alternative["payload"] != want["payload"] or alternative["fields"] != want["fields"]:
            return desc, soft, want
    raise AssertionError(f"tag {tag}: no command in {attempts} tries whose result depends on DEC_CTRL")


async def check_ctrl(access, value, when):
    seen = await access.env.axil.read(REG_DEC_CTRL)
    assert seen == value, f"{when}: DEC_CTRL reads {seen:#x}, expected {value:#x}"


async def ctrl_expect(access, current, value, resp, when, log, strobe=0xF):
    """Write DEC_CTRL, check the response and the value kept, and return the value now in place."""
    got = await access.write(REG_DEC_CTRL, value, strobe)
    assert got == resp, f"{when}: DEC_CTRL write of {value:#x} answered {got}, expected {resp}"
    if got == OKAY and strobe & 1:
        current = value & 0x3
    await check_ctrl(access, current, when)
    log.info("%s: DEC_CTRL write of %#x answered %d, value %#x", when, value, got, current)
    return current


@cocotb.test()
async def dec_ctrl_fields(dut):
    """DEC_CTRL resets to 0x3, keeps two bits under strobes, and commands decode with the value in place."""
    env, access, rng, np_rng = await setup(dut, 86, "dec_ctrl_fields")
    log = dut._log
    value = CTRL_RESET
    await check_ctrl(access, value, "after reset")
    for written in (0, 1, 2, 3, 0xFFFFFFFC, 0xFFFFFFFF):
        value = await ctrl_expect(access, value, written, OKAY, f"idle, {written:#x}", log)
    value = await ctrl_expect(access, value, 0, OKAY, "byte 0 not strobed", log, strobe=0xE)
    value = await ctrl_expect(access, value, 0xFF01, OKAY, "byte 0 alone", log, strobe=0x1)

    # Decode both graphs under three values, each command sensitive to its graph's bit
    tag = 0x0800
    base = 0
    for written in (0x2, 0x1, 0x0):
        value = await ctrl_expect(access, value, written, OKAY, "between commands", log)
        expected = []
        for bg2 in (0, 1):
            desc, soft, want = ctrl_command(np_rng, tag, value, value ^ (1 << bg2), A=560, G=1800, bg2=bg2,
                                            offset=rng.randint(0, 4))
            tag += 1
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
            expected.append(want)
        await env.check(expected, base=base)
        base += len(expected)
        log.info("DEC_CTRL %#x: %d commands bit-exact", value, len(expected))

    # Check that a reset sets both bits again
    await env.reset()
    await check_ctrl(access, CTRL_RESET, "after a second reset")


@cocotb.test()
async def dec_ctrl_while_decoding(dut):
    """A DEC_CTRL write with commands queued or decoding is refused and changes neither the value nor a result."""
    env, access, rng, np_rng = await setup(dut, 87, "dec_ctrl_while_decoding", 300000)
    log = dut._log
    old, new = 0x2, 0x1
    value = await ctrl_expect(access, CTRL_RESET, old, OKAY, "before the commands", log)

    # Queue a command with no soft bits yet
    tag = 0x0900
    plan = [(0, 1000, 2400), (1, 560, 1800), (0, 1000, 3000), (1, 560, 2400)]
    commands = [ctrl_command(np_rng, tag + n, old, new, sigma=(26.0, 34.0), A=a, G=g, bg2=bg2, et_en=1,
                             max_iter=rng.randint(20, 31), offset=rng.randint(0, 4))
                for n, (bg2, a, g) in enumerate(plan)]
    await env.push(command_word(commands[0][0]))
    assert not await access.dec_idle(), "DEC_STATUS idle with a command queued"
    value = await ctrl_expect(access, value, new, SLVERR, "command queued", log)

    # Stream every TB and write while both cores decode
    await stream_until_decoding(env, commands)
    assert len(env.sink.done) < 2, "the first commands ended before the DEC_CTRL write"
    value = await ctrl_expect(access, value, new, SLVERR, "cores decoding", log)
    value = await ctrl_expect(access, value, new, SLVERR, "cores decoding, no strobes", log, strobe=0)
    await env.check([want for _, _, want in commands])
    log.info("%d commands bit-exact with DEC_CTRL %#x after the refused writes", len(commands), old)

    # Write once the last TLAST beat is out and decode with the new value
    assert await access.dec_idle(), "DEC_STATUS busy after every command ended"
    value = await ctrl_expect(access, value, new, OKAY, "after the commands", log)
    base = len(env.sink.done)
    later = []
    for number, bg2 in enumerate((1, 0)):
        desc, soft, want = ctrl_command(np_rng, tag + 4 + number, new, old, A=560, G=1800, bg2=bg2)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        later.append(want)
    await env.check(later, base=base)
    log.info("DEC_CTRL %#x: %d commands bit-exact", value, len(later))


@cocotb.test()
async def dec_ctrl_race_with_push(dut):
    """A DEC_CTRL write right after a CMD_PUSH is refused; one right before it is used by the command."""
    env, access, rng, np_rng = await setup(dut, 88, "dec_ctrl_race_with_push")
    log = dut._log
    value = CTRL_RESET

    # Push and write DEC_CTRL in the next cycle
    tag = 0x0A00
    new = value ^ 0x2
    desc, soft, want_old = ctrl_command(np_rng, tag, value, new, A=560, G=1800, bg2=1)
    want_new = expect_corr(desc, soft, new)
    await access.write_command_words(desc)
    accepted, responses = await access.writes([(REG_CMD_PUSH, 1), (REG_DEC_CTRL, new)])
    log.info("CMD_PUSH accepted at cycle %d, DEC_CTRL at %d, answered %s", accepted[0], accepted[1], responses)
    assert responses[0] == OKAY, f"CMD_PUSH answered {responses[0]}"
    assert responses[1] == SLVERR, f"DEC_CTRL write {accepted[1] - accepted[0]} cycles after CMD_PUSH answered " \
                                   f"{responses[1]}"
    await check_ctrl(access, value, "after the push race")
    env.source.send(desc["tag"], soft)
    await env.check([want_new if responses[1] == OKAY else want_old])

    # Write DEC_CTRL and push in the next cycle
    new = value ^ 0x1
    desc, soft, want = ctrl_command(np_rng, tag + 1, new, value, A=1000, G=2400, bg2=0)
    await access.write_command_words(desc)
    accepted, responses = await access.writes([(REG_DEC_CTRL, new), (REG_CMD_PUSH, 1)])
    log.info("DEC_CTRL accepted at cycle %d, CMD_PUSH at %d, answered %s", accepted[0], accepted[1], responses)
    assert responses == [OKAY, OKAY], f"DEC_CTRL write ahead of CMD_PUSH answered {responses}"
    value = new
    await check_ctrl(access, value, "written ahead of the push")
    env.source.send(desc["tag"], soft)
    await env.check([want], base=1)
    log.info("push race: both commands bit-exact, DEC_CTRL %#x", value)
