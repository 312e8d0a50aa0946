"""Lookaside offset table tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nrv_model import decoder
from nrv_model import job as model_job
from nrv_model.graph import ROWS
from tb.top_env import CTRL_ABORT, CTRL_ENABLE, CTRL_ENCODE, RING_CTRL, RING_HEAD, RING_TAIL, STATE_RUNNING, ring_register
from tb.top_jobs import ST_ABORTED, ST_OK
from top_base import TopTest

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 3, 5
REG_DEC_STATUS = 0x018
TABLE_BASE = {1: 0x300, 2: 0x320}
WORDS = 6
OKAY, SLVERR = 0, 2
STATUS_IN_FLIGHT = 1 << 4


def table_address(bg, word):
    return TABLE_BASE[bg] + 4 * word


def table_text(tables):
    return ", ".join(f"BG{bg} " + "".join(f"{e & 0xF:x}" for e in tables[bg]) for bg in (1, 2))


class RegisterWatch:
    """Cycle numbers of the writes accepted on the register port, with their responses."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.cycle = 0
        self.accepted = []
        self.responses = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            await ReadOnly()
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.accepted.append((self.cycle, int(dut.s_axil_awaddr.value)))
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                self.responses.append((self.cycle, int(dut.s_axil_bresp.value)))

    def accept_cycle(self, address, after=0):
        """Cycle of the first write to address accepted at or after the given cycle."""
        return next((cycle for cycle, seen in self.accepted if seen & 0xFFC == address and cycle >= after), None)


class OffsetTest(TopTest):
    """Table access, DEC_STATUS and decode jobs predicted with the tables in place."""

    register_pause = 0.0

    def build_phase(self):
        super().build_phase()
        self.tables = {1: [0] * ROWS[1], 2: [0] * ROWS[2]}
        self.watch = RegisterWatch(self.dut, self.clk)

    def random_tables(self, low=-8, high=7):
        return {bg: [self.rng.randint(low, high) for _ in range(ROWS[bg])] for bg in (1, 2)}

    async def write_word(self, address, value):
        """Write one register and return its BRESP."""
        response = await self.env.registers.master.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def write_tables(self, tables, junk=False):
        """Write both tables, with random bits past the last row when junk is set, and return every BRESP."""
        responses = []
        for bg in (1, 2):
            words = decoder.table_words(bg, tables[bg])
            if junk:
                spare = 4 * (ROWS[bg] - 8 * (WORDS - 1))
                words[WORDS - 1] |= self.rng.getrandbits(32) & ~((1 << spare) - 1) & 0xFFFFFFFF
            for word, value in enumerate(words):
                responses.append(await self.write_word(table_address(bg, word), value))
        return responses

    async def read_tables(self):
        """Read both tables, every read answered OKAY."""
        words = {1: [], 2: []}
        for bg in (1, 2):
            for word in range(WORDS):
                response = await self.env.registers.master.read(table_address(bg, word), 4)
                if int(response.resp) != OKAY:
                    self.env.scoreboard.fail(f"read of BG{bg} word {word} answered {int(response.resp)}")
                words[bg].append(int.from_bytes(response.data, "little"))
        return words

    async def check_tables(self, tables, when):
        """Read both tables back and compare with the expected entries, the bits past the last row at zero."""
        seen = await self.read_tables()
        for bg in (1, 2):
            want = decoder.table_words(bg, tables[bg])
            if seen[bg] != want:
                self.env.scoreboard.fail(f"{when}: BG{bg} table reads {[hex(v) for v in seen[bg]]}, "
                                         f"expected {[hex(v) for v in want]}")

    async def dec_idle(self):
        return await self.env.registers.read(REG_DEC_STATUS) & 1

    async def write_tables_expect(self, tables, resp, when, junk=False):
        """Write both tables, check every response, and keep the model's tables in step with the block."""
        responses = await self.write_tables(tables, junk)
        wrong = [r for r in responses if r != resp]
        if wrong:
            self.env.scoreboard.fail(f"{when}: table writes answered {responses}, expected {resp} on every word")
        if resp == OKAY:
            self.tables = {bg: list(tables[bg]) for bg in (1, 2)}
        await self.check_tables(self.tables, when)
        self.logger.info("%s: %d table writes answered %d", when, len(responses), resp)

    def predict(self, item, tables):
        soft = np.frombuffer(item.data, dtype=np.uint8)
        return model_job.decode_job(item.desc, soft, item.harq_in, lanes=self.lanes, tables=tables)

    def table_job(self, ring, bg2, tables, other=None, name="offset", size=(200, 1200), sigma=(9.0, 16.0),
                  attempts=30, **fields):
        """A decode job predicted with tables, whose record or output differs under the other tables if given."""
        for _ in range(attempts):
            a, g = self.valid_size(bg2, *size, g_rate=self.rng.uniform(1.4, 2.6))
            item = self.decode_job(ring, bg2, a, g, sigma=self.rng.uniform(*sigma), name=name, **fields)
            item.expected = self.predict(item, tables)
            if other is None:
                return item
            alternative = self.predict(item, other)
            if (alternative["record"] != item.expected["record"]
                    or alternative["output"] != item.expected["output"]):
                return item
        raise AssertionError(f"{name}: no job in {attempts} tries whose result depends on the table")

    async def wait_for_reads(self, item):
        """Wait until the soft bits of a job have been requested."""
        last_byte = item.desc["in_addr"] + len(item.data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in self.env.memory.model.read_log):
            await ClockCycles(self.clk, 20)

    async def wait_idle(self, limit=4000):
        for _ in range(limit):
            if await self.dec_idle():
                return
            await ClockCycles(self.clk, 10)
        raise AssertionError("DEC_STATUS never showed the decode path idle")


@pyuvm.test()
class TablesWhileIdle(OffsetTest):
    """Tables written while idle read back and decode jobs of both graphs."""

    async def scenario(self):
        env = self.env

        # Check reset values
        assert await self.dec_idle(), "DEC_STATUS busy after reset"
        await self.check_tables(self.tables, "after reset")

        # Write with bits past the last row set, and one byte lane alone
        tables = self.random_tables()
        await self.write_tables_expect(tables, OKAY, "idle", junk=True)
        response = await env.registers.master.write(table_address(2, 1) + 2, bytes([0x5A]))
        assert int(response.resp) == OKAY, f"strobed table write answered {int(response.resp)}"
        words = decoder.table_words(2, self.tables[2])
        words[1] = (words[1] & ~0x00FF0000) | 0x005A0000
        self.tables[2] = decoder.table_from_words(2, words)
        await self.check_tables(self.tables, "after a one-byte write")
        self.logger.info("tables: %s", table_text(self.tables))

        # Run jobs of both graphs with the tables
        await env.configure_ring(DECODE_RING)
        assert not await self.dec_idle(), "DEC_STATUS idle with a decode ring running"
        items = []
        for number, bg2 in enumerate((0, 1, 1, 0, 1, 0)):
            offset = (0, 2, 15, 5, 1, 9)[number]
            items.append(self.table_job(DECODE_RING, bg2, self.tables, offset=offset, name=f"idle{number}",
                                        et_en=int(number != 3), max_iter=self.rng.randint(3, 10)))
        await self.run_and_wait(items)
        self.logger.info("first tables: %d jobs bit-exact", len(items))

        # Stop the ring, write other tables and decode again
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        first = self.tables
        second = self.random_tables()
        await self.write_tables_expect(second, OKAY, "ring stopped")
        await env.enable_ring(DECODE_RING)
        items = [self.table_job(DECODE_RING, bg2, second, first, name=f"second{n}", offset=self.rng.randint(0, 6))
                 for n, bg2 in enumerate((1, 0, 1, 0))]
        await self.run_and_wait(items)
        self.logger.info("second tables: %d jobs bit-exact", len(items))

        # Check that an encode ring leaves the decode path idle
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        await env.configure_ring(ENCODE_RING, encode=True)
        encode = self.encode_job(ENCODE_RING, 0, 1000, 2400)
        await env.run_jobs([encode])
        while not encode.completed:
            if not await self.dec_idle():
                env.scoreboard.fail("DEC_STATUS busy while only an encode ring runs")
                break
            await ClockCycles(self.clk, 40)
        await self.write_tables_expect(self.random_tables(), OKAY, "encode ring running")
        await env.settle([encode])


@pyuvm.test()
class TableWriteWhileDecoding(OffsetTest):
    """A table write while both cores decode is refused and changes no table and no result."""

    watchdog_cycles = 300_000

    async def scenario(self):
        env = self.env
        old = self.random_tables()
        new = self.random_tables()
        await self.write_tables_expect(old, OKAY, "before the jobs")
        await env.configure_ring(DECODE_RING)

        # Long jobs of both graphs, predicted with the old tables and sensitive to the new ones
        items = []
        for number, bg2 in enumerate((0, 1, 0, 1, 1)):
            items.append(self.table_job(DECODE_RING, bg2, old, new, name=f"long{number}", sigma=(26.0, 34.0),
                                        et_en=1, max_iter=self.rng.randint(20, 31), offset=self.rng.randint(0, 4)))
        await env.run_jobs(items)
        await self.wait_for_reads(items[3])
        await ClockCycles(self.clk, 200)
        running = [item for item in items[:2] if not item.completed]
        assert len(running) == 2, "the first jobs completed before the table write"

        # Write while the ring runs and the cores decode
        assert not await self.dec_idle(), "DEC_STATUS idle while jobs decode"
        await self.write_tables_expect(new, SLVERR, "cores decoding")
        refused = self.watch.cycle

        # Write one byte lane, which counts as a table write
        response = await env.registers.master.write(table_address(1, 2) + 1, bytes([0x3C]))
        if int(response.resp) != SLVERR:
            env.scoreboard.fail(f"one-byte table write while the cores decode answered {int(response.resp)}")
        await self.check_tables(self.tables, "one-byte write while decoding")

        # Stop the ring and write again while its jobs are in flight
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        status = await env.ring_status(DECODE_RING)
        assert status & STATUS_IN_FLIGHT, "no job in flight after the ring stopped"
        assert not await self.dec_idle(), "DEC_STATUS idle with jobs in flight"
        await self.write_tables_expect(new, SLVERR, "ring stopped, jobs in flight")
        await env.settle(items)
        done = [item for item in items if item.completed]
        self.logger.info("%d jobs completed and compared with the old tables, the first records %d and %d cycles "
                         "after the refused write", len(done), items[0].result_cycle - refused,
                         items[1].result_cycle - refused)

        # Write once the last record is out
        while await env.ring_status(DECODE_RING) & STATUS_IN_FLIGHT:
            await ClockCycles(self.clk, 10)
        assert await self.dec_idle(), "DEC_STATUS busy after the last record"
        await self.write_tables_expect(new, OKAY, "after the jobs")
        await env.enable_ring(DECODE_RING)
        after = [self.table_job(DECODE_RING, bg2, new, old, name=f"new{n}") for n, bg2 in enumerate((0, 1))]
        await self.run_and_wait(after)
        self.logger.info("new tables: %d jobs bit-exact", len(after))


@pyuvm.test()
class TableRaceWithHead(OffsetTest):
    """Table writes accepted right after a HEAD or CTRL write, and right before a CTRL enable."""

    async def scenario(self):
        env = self.env
        master = env.registers.master
        first = self.random_tables()
        await self.write_tables_expect(first, OKAY, "start")
        ring = await env.configure_ring(DECODE_RING)

        # Refuse a write with the ring running and empty
        await self.write_tables_expect(self.random_tables(), SLVERR, "ring running, no job")

        # Post a job and write a table word in the next access
        item = self.table_job(DECODE_RING, 1, first, self.random_tables(), name="head-race")
        start = self.watch.cycle
        post = cocotb.start_soon(env.driver.post(item))
        other = self.random_tables()
        word = decoder.table_words(1, other[1])[0]
        table = cocotb.start_soon(master.write(table_address(1, 0), word.to_bytes(4, "little")))
        await post
        response = await table
        head_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_HEAD), start)
        table_cycle = self.watch.accept_cycle(table_address(1, 0), start)
        self.logger.info("HEAD accepted at cycle %s, table word at %s, answered %d", head_cycle, table_cycle,
                         int(response.resp))
        assert head_cycle is not None and table_cycle is not None and head_cycle < table_cycle
        if int(response.resp) != SLVERR:
            env.scoreboard.fail(f"table write {table_cycle - head_cycle} cycles after HEAD answered "
                                f"{int(response.resp)}")
        await self.check_tables(self.tables, "after the HEAD race")
        await env.settle([item])

        # Enable the ring and write a table word in the next access
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        start = self.watch.cycle
        enable = cocotb.start_soon(env.enable_ring(DECODE_RING))
        table = cocotb.start_soon(master.write(table_address(2, 3), (0x77777777).to_bytes(4, "little")))
        await enable
        response = await table
        enable_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_CTRL), start)
        table_cycle = self.watch.accept_cycle(table_address(2, 3), start)
        assert enable_cycle is not None and table_cycle is not None and enable_cycle < table_cycle
        if int(response.resp) != SLVERR:
            env.scoreboard.fail(f"table write {table_cycle - enable_cycle} cycles after the CTRL enable answered "
                                f"{int(response.resp)}")
        await self.check_tables(self.tables, "after the CTRL race")

        # Write the whole tables with the ring stopped, then enable and post in the next accesses
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        second = self.random_tables()
        words = {bg: decoder.table_words(bg, second[bg]) for bg in (1, 2)}
        for bg in (1, 2):
            for index in range(WORDS - (bg == 2)):
                assert await self.write_word(table_address(bg, index), words[bg][index]) == OKAY
        items = [self.table_job(DECODE_RING, bg2, second, first, name=f"after-race{bg2}") for bg2 in (0, 1)]
        start = self.watch.cycle
        last = cocotb.start_soon(master.write(table_address(2, WORDS - 1), words[2][WORDS - 1].to_bytes(4, "little")))
        enable = cocotb.start_soon(env.enable_ring(DECODE_RING))
        response = await last
        await enable
        table_cycle = self.watch.accept_cycle(table_address(2, WORDS - 1), start)
        enable_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_CTRL), start)
        self.logger.info("last table word accepted at cycle %s, CTRL enable at %s, answered %d", table_cycle,
                         enable_cycle, int(response.resp))
        assert table_cycle is not None and enable_cycle is not None and table_cycle < enable_cycle
        assert int(response.resp) == OKAY, f"table write ahead of the enable answered {int(response.resp)}"
        self.tables = second
        await self.check_tables(self.tables, "written ahead of the enable")
        await self.run_and_wait(items)
        tail = await env.registers.read(ring_register(DECODE_RING, RING_TAIL))
        self.logger.info("jobs after the race bit-exact with the new tables, TAIL %d of ring %d", tail & 0xFFFF,
                         ring.number)

        # Post to the stopped ring, then write tables, which its jobs take once it is enabled
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        third = self.random_tables()
        items = [self.table_job(DECODE_RING, bg2, third, second, name=f"posted-stopped{bg2}") for bg2 in (1, 0)]
        for item in items:
            await env.driver.post(item)
        assert await self.dec_idle(), "DEC_STATUS busy with descriptors posted to a stopped ring"
        await self.write_tables_expect(third, OKAY, "descriptors posted to the stopped ring")
        await env.enable_ring(DECODE_RING)
        await env.settle(items)
        self.logger.info("descriptors posted before the table write decode with it once the ring is enabled")


@pyuvm.test()
class DecStatusThroughJobLife(OffsetTest):
    """DEC_STATUS against the ring state and jobs in flight, sampled through the life of two jobs."""

    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        self.samples = []
        await self.sample()
        await env.configure_ring(SECOND_RING)
        await env.registers.write(ring_register(SECOND_RING, RING_CTRL), 0)
        await self.sample()
        await env.enable_ring(SECOND_RING)
        await self.sample()

        # Post two long jobs, stop the ring once both are taken, and sample until both records are out
        items = [self.table_job(SECOND_RING, bg2, self.tables, name=f"life{bg2}", et_en=0, max_iter=24)
                 for bg2 in (0, 1)]
        await env.run_jobs(items)
        stopped = False
        while not all(item.completed for item in items):
            await self.sample()
            if not stopped and await env.registers.read(ring_register(SECOND_RING, RING_TAIL)) & 0xFFFF == 2:
                await env.registers.write(ring_register(SECOND_RING, RING_CTRL), 0)
                stopped = True
                self.samples.append("stop")
        await env.settle(items)
        for _ in range(3):
            await self.sample()

        # Check the order: idle, busy through the jobs, idle once the last record is written
        values = [s[1] for s in self.samples if s != "stop"]
        changes = [values[0]] + [v for previous, v in zip(values, values[1:]) if v != previous]
        after_stop = self.samples[self.samples.index("stop") + 1:] if stopped else []
        held = [s for s in after_stop if s[2] and s[1] == 0]
        self.logger.info("DEC_STATUS: %d samples, values in order %s, %d busy samples with the ring stopped",
                         len(values), changes, len(held))
        assert changes == [1, 0, 1], f"DEC_STATUS went through {changes}"
        assert stopped and held, "no sample with the ring stopped and a job in flight"

    async def sample(self):
        """Read STATUS, DEC_STATUS and STATUS, and check DEC_STATUS where both STATUS reads agree."""
        address = ring_register(SECOND_RING, 0x28)
        before = await self.env.registers.read(address)
        idle = await self.dec_idle()
        after = await self.env.registers.read(address)

        def busy(status):
            return status & 3 == STATE_RUNNING or bool(status & STATUS_IN_FLIGHT)

        if busy(before) and busy(after) and idle:
            self.env.scoreboard.fail(f"DEC_STATUS idle between STATUS reads {before:#x} and {after:#x}")
        if not busy(before) and not busy(after) and not idle:
            self.env.scoreboard.fail(f"DEC_STATUS busy between STATUS reads {before:#x} and {after:#x}")
        self.samples.append((self.watch.cycle, idle, busy(before) and busy(after)))


@pyuvm.test()
class TableAfterAbort(OffsetTest):
    """After an abort in mid-decode, table writes follow DEC_STATUS, and the next jobs use the new tables."""

    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        old = self.random_tables()
        new = self.random_tables()
        await self.write_tables_expect(old, OKAY, "before the jobs")
        await env.configure_ring(DECODE_RING)
        items = [self.table_job(DECODE_RING, bg2, old, name=f"aborted{n}", et_en=0, max_iter=31,
                                allowed={ST_ABORTED: 0, ST_OK: 0}) for n, bg2 in enumerate((0, 1, 0))]
        await env.run_jobs(items)
        await self.wait_for_reads(items[1])
        await ClockCycles(self.clk, 500)
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), CTRL_ABORT)
        self.logger.info("ring %d aborted", DECODE_RING)

        # Write one word at a time until DEC_STATUS shows idle
        word = decoder.table_words(1, new[1])[0]
        refused = 0
        for _ in range(2000):
            before = await self.dec_idle()
            response = await self.write_word(table_address(1, 0), word)
            after = await self.dec_idle()
            if not before and not after and response != SLVERR:
                env.scoreboard.fail(f"table write between two busy DEC_STATUS reads answered {response}")
            if before and response != OKAY:
                env.scoreboard.fail(f"table write after DEC_STATUS showed idle answered {response}")
            if response == OKAY:
                break
            refused += 1
            await ClockCycles(self.clk, 20)
        assert response == OKAY, "no table write accepted after the abort"
        await env.settle(items)
        statuses = [item.result["status"] for item in items]
        self.logger.info("after the abort: %d writes refused, then accepted, job statuses %s", refused, statuses)
        assert refused, "the first table write after the abort was accepted with aborted jobs in flight"

        # Write the rest of the tables and decode with them
        self.tables[1] = decoder.table_from_words(1, [word] + decoder.table_words(1, old[1])[1:])
        await self.check_tables(self.tables, "first word after the abort")
        await self.write_tables_expect(new, OKAY, "after the abort")
        await env.enable_ring(DECODE_RING)
        after = [self.table_job(DECODE_RING, bg2, new, old, name=f"after-abort{n}") for n, bg2 in enumerate((1, 0))]
        await self.run_and_wait(after)
        self.logger.info("after the abort: %d jobs bit-exact with the new tables", len(after))


@pyuvm.test()
class TableRingTypeChange(OffsetTest):
    """Decode jobs of a ring switched to encode still hold the decode path until they complete."""

    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        old = self.random_tables()
        await self.write_tables_expect(old, OKAY, "before the jobs")
        await env.configure_ring(SECOND_RING)
        items = [self.table_job(SECOND_RING, bg2, old, name=f"retyped{bg2}", et_en=0, max_iter=31) for bg2 in (0, 1)]
        await env.run_jobs(items)
        await self.wait_for_reads(items[1])
        await ClockCycles(self.clk, 200)
        assert not any(item.completed for item in items), "a job completed before the type change"

        # Make the running ring an encode ring while it holds decode jobs
        await env.registers.write(ring_register(SECOND_RING, RING_CTRL), CTRL_ENABLE | CTRL_ENCODE)
        assert not await self.dec_idle(), "DEC_STATUS idle with decode jobs of a retyped ring in flight"
        await self.write_tables_expect(self.random_tables(), SLVERR, "ring retyped, decode jobs in flight")
        await env.settle(items)

        # Write once the decode jobs have completed, with the ring still running as an encode ring
        await self.wait_idle()
        status = await env.ring_status(SECOND_RING)
        assert status & 3 == STATE_RUNNING, f"retyped ring in state {status & 3}"
        await self.write_tables_expect(self.random_tables(), OKAY, "retyped ring running as encode")
        self.logger.info("retyped ring: decode jobs bit-exact with the old tables, tables written after them")


REG_DEC_CTRL = 0x01C
CTRL_RESET = 0x3


def corrections_of(value):
    return {1: bool(value & 1), 2: bool(value & 2)}


class DecCtrlTest(OffsetTest):
    """DEC_CTRL access, and decode jobs predicted with the min1 correction in place."""

    def build_phase(self):
        super().build_phase()
        self.corr = CTRL_RESET

    async def check_ctrl(self, when):
        seen = await self.env.registers.read(REG_DEC_CTRL)
        if seen != self.corr:
            self.env.scoreboard.fail(f"{when}: DEC_CTRL reads {seen:#x}, expected {self.corr:#x}")

    async def write_ctrl_expect(self, value, resp, when):
        """Write DEC_CTRL, check the response, and keep the expected value in step with the block."""
        got = await self.write_word(REG_DEC_CTRL, value)
        if got != resp:
            self.env.scoreboard.fail(f"{when}: DEC_CTRL write of {value:#x} answered {got}, expected {resp}")
        if got == OKAY:
            self.corr = value & 0x3
        await self.check_ctrl(when)
        self.logger.info("%s: DEC_CTRL write of %#x answered %d, value %#x", when, value, got, self.corr)

    def predict_with(self, item, value):
        soft = np.frombuffer(item.data, dtype=np.uint8)
        return model_job.decode_job(item.desc, soft, item.harq_in, lanes=self.lanes, tables=self.tables,
                                    corrections=corrections_of(value))

    def ctrl_job(self, ring, bg2, value, other=None, name="corr", size=(200, 1200), sigma=(24.0, 32.0),
                 attempts=30, **fields):
        """A decode job predicted with DEC_CTRL at value, whose record or output differs under other if given.

        The correction seldom changes a block that converges in a few iterations, so the default noise puts
        most blocks past the point where they converge.
        """
        for _ in range(attempts):
            a, g = self.valid_size(bg2, *size, g_rate=self.rng.uniform(1.4, 2.6))
            item = self.decode_job(ring, bg2, a, g, sigma=self.rng.uniform(*sigma), name=name, **fields)
            item.expected = self.predict_with(item, value)
            if other is None:
                return item
            item.alternative = self.predict_with(item, other)
            if (item.alternative["record"] != item.expected["record"]
                    or item.alternative["output"] != item.expected["output"]):
                return item
        raise AssertionError(f"{name}: no job in {attempts} tries whose result depends on DEC_CTRL")


@pyuvm.test()
class DecCtrlFields(DecCtrlTest):
    """DEC_CTRL resets to 0x3, keeps two bits under strobes, and jobs decode with the value in place."""

    async def scenario(self):
        env = self.env
        master = env.registers.master

        # Check the reset value and every field value
        await self.check_ctrl("after reset")
        for value in (0, 1, 2, 3, 0xFFFFFFFC, 0xFFFFFFFF):
            await self.write_ctrl_expect(value, OKAY, f"idle, {value:#x}")
        response = await master.write(REG_DEC_CTRL + 1, bytes([0xFC]))
        assert int(response.resp) == OKAY, f"DEC_CTRL write of byte 1 answered {int(response.resp)}"
        await self.check_ctrl("after a write of byte 1 alone")
        response = await master.write(REG_DEC_CTRL, bytes([0x02]))
        assert int(response.resp) == OKAY, f"DEC_CTRL write of byte 0 answered {int(response.resp)}"
        self.corr = 0x2
        await self.check_ctrl("after a write of byte 0 alone")

        # Decode both graphs under three values, each job sensitive to its graph's bit
        await env.configure_ring(DECODE_RING)
        for value in (0x2, 0x1, 0x0):
            if value != self.corr:
                await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
                await self.wait_idle()
                await self.write_ctrl_expect(value, OKAY, "ring stopped")
                await env.enable_ring(DECODE_RING)
            items = [self.ctrl_job(DECODE_RING, bg2, value, value ^ (1 << bg2), name=f"fields{value}-{bg2}",
                                   offset=self.rng.randint(0, 4)) for bg2 in (0, 1)]
            await self.run_and_wait(items)
            self.logger.info("DEC_CTRL %#x: %d jobs bit-exact", value, len(items))


@pyuvm.test()
class DecCtrlWhileDecoding(DecCtrlTest):
    """A DEC_CTRL write while both cores decode is refused and changes neither the value nor any result."""

    watchdog_cycles = 300_000

    async def scenario(self):
        env = self.env
        old, new = 0x1, 0x2
        await self.write_ctrl_expect(old, OKAY, "before the jobs")
        await env.configure_ring(DECODE_RING)

        # Long jobs of both graphs, predicted with the old value and sensitive to the new one
        items = [self.ctrl_job(DECODE_RING, bg2, old, new, name=f"long{number}", sigma=(26.0, 34.0), et_en=1,
                               max_iter=self.rng.randint(20, 31), offset=self.rng.randint(0, 4))
                 for number, bg2 in enumerate((0, 1, 0, 1))]
        await env.run_jobs(items)
        await self.wait_for_reads(items[3])
        await ClockCycles(self.clk, 200)
        running = [item for item in items[:2] if not item.completed]
        assert len(running) == 2, "the first jobs completed before the DEC_CTRL write"

        # Write while the ring runs and the cores decode, with every strobe and with one lane
        assert not await self.dec_idle(), "DEC_STATUS idle while jobs decode"
        await self.write_ctrl_expect(new, SLVERR, "cores decoding")
        response = await env.registers.master.write(REG_DEC_CTRL, bytes([new]))
        if int(response.resp) != SLVERR:
            env.scoreboard.fail(f"one-byte DEC_CTRL write while the cores decode answered {int(response.resp)}")
        await self.check_ctrl("one-byte write while decoding")

        # Stop the ring and write again while its jobs are in flight
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        status = await env.ring_status(DECODE_RING)
        assert status & STATUS_IN_FLIGHT, "no job in flight after the ring stopped"
        await self.write_ctrl_expect(new, SLVERR, "ring stopped, jobs in flight")
        await env.settle(items)
        self.logger.info("%d jobs bit-exact with DEC_CTRL %#x after the refused writes", len(items), old)

        # Write once the last record is out and decode with the new value
        await self.wait_idle()
        await self.write_ctrl_expect(new, OKAY, "after the jobs")
        await env.enable_ring(DECODE_RING)
        after = [self.ctrl_job(DECODE_RING, bg2, new, old, name=f"new{bg2}") for bg2 in (0, 1)]
        await self.run_and_wait(after)
        self.logger.info("DEC_CTRL %#x: %d jobs bit-exact", new, len(after))


@pyuvm.test()
class DecCtrlRaceWithHead(DecCtrlTest):
    """DEC_CTRL writes that meet a HEAD write or a CTRL enable, each job checked against the value in place."""

    async def scenario(self):
        env = self.env
        master = env.registers.master
        ring = await env.configure_ring(DECODE_RING)

        # Post a job and write DEC_CTRL in the next access
        new = self.corr ^ 0x3
        item = self.ctrl_job(DECODE_RING, 1, self.corr, new, name="head-race")
        start = self.watch.cycle
        post = cocotb.start_soon(env.driver.post(item))
        write = cocotb.start_soon(master.write(REG_DEC_CTRL, new.to_bytes(4, "little")))
        await post
        response = int((await write).resp)
        head_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_HEAD), start)
        ctrl_cycle = self.watch.accept_cycle(REG_DEC_CTRL, start)
        self.logger.info("HEAD accepted at cycle %s, DEC_CTRL at %s, answered %d", head_cycle, ctrl_cycle, response)
        assert head_cycle is not None and ctrl_cycle is not None

        # Predict the job with the value that was in place when it was taken
        if response == OKAY:
            if ctrl_cycle > head_cycle:
                env.scoreboard.fail(f"DEC_CTRL write {ctrl_cycle - head_cycle} cycles after HEAD was accepted")
            self.corr = new
            item.expected = item.alternative
            item.expected["record"].update(ring=item.ring, desc_index=item.index)
        elif response != SLVERR:
            env.scoreboard.fail(f"DEC_CTRL write in the HEAD race answered {response}")
        await self.check_ctrl("after the HEAD race")
        await env.settle([item])
        self.logger.info("HEAD race: job bit-exact with DEC_CTRL %#x", self.corr)

        # Enable the ring and write DEC_CTRL in the next access
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        start = self.watch.cycle
        enable = cocotb.start_soon(env.enable_ring(DECODE_RING))
        write = cocotb.start_soon(master.write(REG_DEC_CTRL, (self.corr ^ 0x3).to_bytes(4, "little")))
        await enable
        response = int((await write).resp)
        enable_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_CTRL), start)
        ctrl_cycle = self.watch.accept_cycle(REG_DEC_CTRL, start)
        assert enable_cycle is not None and ctrl_cycle is not None and enable_cycle < ctrl_cycle
        if response != SLVERR:
            env.scoreboard.fail(f"DEC_CTRL write {ctrl_cycle - enable_cycle} cycles after the CTRL enable answered "
                                f"{response}")
        await self.check_ctrl("after the CTRL race")

        # Post to the stopped ring, then write DEC_CTRL and enable in the next access
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), 0)
        await self.wait_idle()
        new = self.corr ^ 0x3
        items = [self.ctrl_job(DECODE_RING, bg2, new, self.corr, name=f"enable-race{bg2}") for bg2 in (0, 1)]
        for posted in items:
            await env.driver.post(posted)
        start = self.watch.cycle
        write = cocotb.start_soon(master.write(REG_DEC_CTRL, new.to_bytes(4, "little")))
        enable = cocotb.start_soon(env.enable_ring(DECODE_RING))
        response = int((await write).resp)
        await enable
        ctrl_cycle = self.watch.accept_cycle(REG_DEC_CTRL, start)
        enable_cycle = self.watch.accept_cycle(ring_register(DECODE_RING, RING_CTRL), start)
        self.logger.info("DEC_CTRL accepted at cycle %s, CTRL enable at %s, answered %d", ctrl_cycle, enable_cycle,
                         response)
        assert ctrl_cycle is not None and enable_cycle is not None and ctrl_cycle < enable_cycle
        assert response == OKAY, f"DEC_CTRL write ahead of the enable answered {response}"
        self.corr = new
        await self.check_ctrl("written ahead of the enable")
        await env.settle(items)
        tail = await env.registers.read(ring_register(DECODE_RING, RING_TAIL))
        self.logger.info("enable race: jobs bit-exact with DEC_CTRL %#x, TAIL %d of ring %d", self.corr,
                         tail & 0xFFFF, ring.number)
