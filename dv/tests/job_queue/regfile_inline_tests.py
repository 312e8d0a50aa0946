"""Register file tests in the inline build: command words, push, the dropped-command interrupt and statistics."""
import random
from collections import deque

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from jq_tb import (BG1_ROWS, DEC_CTRL_RESET, OFFSET_WORDS, OKAY, REG_CAPS, REG_DEC_CTRL, REG_DEC_STATUS,
                   REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_OFFSET_BG1, REG_OFFSET_BG2, SLVERR_RESP, LiteDriver, table_mask)
from tb.clock import reset, start_clock, start_watchdog

REG_CMD_WORD = 0x400
REG_CMD_PUSH = 0x440
REG_CMD_STATUS = 0x444
REG_STAT_SKIPPED = 0x034
REG_STAT_LEFT_OUT = 0x038
SKIP_CNT_W = 11


class RegfileBench:
    """Cycle loop for the register port with the ring and statistics inputs held idle."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.lite = LiteDriver(dut)
        self.pushes = []
        self.drop_pulses = 0
        self.cycle = 0
        self.pulses = {}
        self.actions = {}
        self.w1c_cycles = []
        self.write_cycles = []
        self.fifo_model = False
        self.queued = 0
        self.take_pulses = 0
        self.tlast_pulses = 0
        self.path_idle = 1
        self.stat_cycles = deque()

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
                     "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr",
                     "s_axil_arprot", "ring_tail", "ring_cpl_head", "ring_state", "ring_busy", "ring_err_cause",
                     "ring_err_slot", "ring_err_info", "irq_cpl_set", "irq_cpl_ring", "irq_err_set", "irq_cmd_drop",
                     "stat_job_valid", "stat_job_err", "stat_cb_valid", "stat_cb_good", "stat_cb_iters",
                     "stat_cb_skipped", "stat_left_out", "cmd_take", "dec_queued"):
            getattr(dut, name).value = 0
        dut.cmd_status.value = 0x105
        dut.dec_path_idle.value = 1

    async def run(self):
        dut = self.dut
        while True:
            for action in self.actions.pop(self.cycle, ()):
                action()
            self.lite.drive()
            pulse = self.pulses.pop(self.cycle, {})
            dut.irq_cmd_drop.value = int(self.drop_pulses > 0 or pulse.get("drop", 0))
            if self.drop_pulses:
                self.drop_pulses -= 1
            dut.irq_err_set.value = pulse.get("err", 0)
            dut.irq_cpl_set.value = int("cpl" in pulse)
            dut.irq_cpl_ring.value = pulse.get("cpl", 0)

            # Command FIFO count: a push counts from the cycle after its pulse, a take leaves at once
            take = self.fifo_model and self.take_pulses > 0 and self.queued > 0
            if take:
                self.take_pulses -= 1
            dut.cmd_take.value = int(take)
            dut.dec_path_idle.value = self.path_idle
            dut.stat_job_valid.value = int(self.tlast_pulses > 0)
            if self.tlast_pulses:
                self.tlast_pulses -= 1
            if self.fifo_model:
                dut.cmd_status.value = ((self.queued == 16) << 8) | self.queued
            cb_valid, skipped, left_out = self.stat_cycles.popleft() if self.stat_cycles else (0, 0, 0)
            dut.stat_cb_valid.value = cb_valid
            dut.stat_cb_skipped.value = skipped
            dut.stat_left_out.value = left_out
            await ReadOnly()
            self.lite.sample()
            if take:
                self.queued -= 1
            if dut.cmd_push.value:
                self.pushes.append(int(dut.cmd_desc.value))
                self.queued = min(16, self.queued + 1)
            if dut.do_write.value:
                self.write_cycles.append(self.cycle)
            if dut.do_write.value and int(dut.aw_addr_reg.value) == REG_IRQ_STATUS:
                self.w1c_cycles.append(self.cycle)
            await RisingEdge(self.clk)
            self.cycle += 1

    def write_op(self, addr, data, strb=0xF, check=True, follow=False):
        return {"kind": "write", "addr": addr, "data": data & 0xFFFFFFFF, "strb": strb, "event": Event(),
                "check": check, "follow": follow}

    async def write(self, addr, data, strb=0xF, check=True):
        op = self.write_op(addr, data, strb, check)
        self.lite.submit(op)
        await op["event"].wait()
        return op["resp"]

    async def write_pair(self, first, second):
        """Two writes back to back, the second presented as soon as the first is taken; returns both BRESPs."""
        ops = [self.write_op(*first, check=False), self.write_op(*second, check=False, follow=True)]
        start = len(self.write_cycles)
        for op in ops:
            self.lite.submit(op)
        for op in ops:
            await op["event"].wait()
        performed = self.write_cycles[start:]
        assert len(performed) == 2 and performed[1] - performed[0] == 2, f"writes performed in cycles {performed}"
        return [op["resp"] for op in ops]

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.clk)

    async def read(self, addr):
        op = {"kind": "read", "addr": addr, "event": Event()}
        self.lite.submit(op)
        await op["event"].wait()
        return op["result"]


@cocotb.test()
async def regfile_inline_commands(dut):
    """Sixteen command words read back, a push hands them over as one command, drop raises IRQ bit 16."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "regfile_inline_commands")
    rng = random.Random(31)
    bench = RegfileBench(dut, clk)
    bench.idle_inputs()
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    caps = await bench.read(REG_CAPS)
    assert (caps >> 17) & 1 == 1, f"CAPS {caps:#x} does not show the inline build"
    for round_index in range(3):
        words = [rng.getrandbits(32) for _ in range(16)]
        for k, word in enumerate(words):
            await bench.write(REG_CMD_WORD + 4 * k, word)
        await bench.write(REG_CMD_WORD + 4 * 3, 0xFFFFFFFF, strb=0x4)
        words[3] |= 0x00FF0000
        for k, word in enumerate(words):
            assert await bench.read(REG_CMD_WORD + 4 * k) == word
        await bench.write(REG_CMD_PUSH, 0)
        for _ in range(4):
            await RisingEdge(clk)
        assert len(bench.pushes) == round_index + 1, "CMD_PUSH did not push exactly one command"
        assert bench.pushes[-1] == sum(word << (32 * k) for k, word in enumerate(words))
        dut._log.info("inline: command %d pushed with its sixteen words", round_index)
    assert await bench.read(REG_CMD_STATUS) == 0x105
    await bench.write(REG_IRQ_ENABLE, 1 << 16)
    bench.drop_pulses = 1
    for _ in range(4):
        await RisingEdge(clk)
    assert (await bench.read(REG_IRQ_STATUS)) == 1 << 16 and dut.irq.value == 1
    await bench.write(REG_IRQ_STATUS, 1 << 16)
    for _ in range(2):
        await RisingEdge(clk)
    assert dut.irq.value == 0
    dut._log.info("inline: CMD_STATUS read through, dropped command raised and cleared IRQ bit 16")


@cocotb.test()
async def regfile_irq_clear_race(dut):
    """Every kind of IRQ_STATUS event against a W1C of its bit from two cycles before to two cycles after it.

    The event wins when both fall in one cycle, and a W1C in any later cycle clears the bit. The offset is the
    cycle in which the write is performed, the one after its address and data are accepted, less the cycle of
    the event pulse.
    """
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "regfile_irq_clear_race")
    bench = RegfileBench(dut, clk)
    bench.idle_inputs()
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    await bench.write(REG_IRQ_ENABLE, 0x1FFFF)
    sources = (("completion ring 3", {"cpl": 3}, 1 << 3), ("error ring 5", {"err": 1 << 5}, 1 << 13),
               ("command drop", {"drop": 1}, 1 << 16))
    for name, pulse, bit in sources:
        for offset in range(-2, 3):
            event = bench.cycle + 10
            op = {"kind": "write", "addr": REG_IRQ_STATUS, "data": bit, "strb": 0xF, "event": Event()}
            bench.pulses[event] = pulse
            bench.actions.setdefault(event + offset - 1, []).append(lambda op=op: bench.lite.submit(op))
            await op["event"].wait()
            for _ in range(4):
                await RisingEdge(clk)
            assert bench.w1c_cycles[-1] - event == offset, \
                f"{name}: W1C performed {bench.w1c_cycles[-1] - event} cycles from the event, not {offset}"

            # Check the outcome against the rule
            want = bit if offset <= 0 else 0
            status = await bench.read(REG_IRQ_STATUS)
            assert status == want, f"{name}, W1C at offset {offset}: IRQ_STATUS {status:#x}, expected {want:#x}"
            assert int(dut.irq.value) == int(want != 0), f"{name}, W1C at offset {offset}: irq {dut.irq.value}"
            await bench.write(REG_IRQ_STATUS, 0x1FFFF)
            dut._log.info("irq race: %s, W1C at offset %+d leaves the bit %s", name, offset,
                          "set" if want else "clear")


class TableImage:
    """Expected BG1 and BG2 words from the writes that the specification accepts."""

    def __init__(self):
        self.words = {REG_OFFSET_BG1: [0] * OFFSET_WORDS, REG_OFFSET_BG2: [0] * OFFSET_WORDS}

    def accept(self, base, word, data):
        rows = BG1_ROWS if base == REG_OFFSET_BG1 else 42
        self.words[base][word] = data & table_mask(word, rows)

    async def check(self, bench, what):
        for base, words in self.words.items():
            for word, want in enumerate(words):
                got = await bench.read(base + 4 * word)
                assert got == want, f"{what}: word {base + 4 * word:#x} reads {got:#x}, expected {want:#x}"


async def table_write(bench, image, word, want_resp, what):
    value = random.getrandbits(32)
    status = await bench.read(REG_DEC_STATUS)
    assert status == int(want_resp == OKAY), f"{what}: DEC_STATUS {status:#x}"
    resp = await bench.write(REG_OFFSET_BG1 + 4 * word, value, check=False)
    assert resp == want_resp, f"{what}: table write answered {resp}, expected {want_resp}"
    if resp == OKAY:
        image.accept(REG_OFFSET_BG1, word, value)
    await image.check(bench, what)
    bench.dut._log.info("inline tables: %s, DEC_STATUS %d, write %s", what, status,
                        "accepted" if resp == OKAY else "refused with SLVERR")


@cocotb.test()
async def regfile_inline_offset_tables(dut):
    """Tables in the inline build: reset value, refusal while a command is queued or open, and push races."""
    clk = start_clock(dut)
    start_watchdog(clk, 40000, "regfile_inline_offset_tables")
    random.seed(32)
    bench = RegfileBench(dut, clk)
    bench.idle_inputs()
    bench.fifo_model = True
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    image = TableImage()
    await image.check(bench, "after reset")
    last = [(await bench.write(base + 20, 0xFFFFFFFF)) for base in (REG_OFFSET_BG1, REG_OFFSET_BG2)]
    assert last == [OKAY, OKAY]
    image.accept(REG_OFFSET_BG1, 5, 0xFFFFFFFF)
    image.accept(REG_OFFSET_BG2, 5, 0xFFFFFFFF)
    await image.check(bench, "last words written with ones")
    await table_write(bench, image, 0, OKAY, "idle after reset")

    # A queued command, then one taken whose TLAST has not been sent
    await bench.write(0x440, 0)
    await bench.idle(2)
    await table_write(bench, image, 1, SLVERR_RESP, "one command queued")
    bench.take_pulses = 1
    await bench.idle(2)
    assert bench.queued == 0
    await table_write(bench, image, 1, SLVERR_RESP, "command taken, TLAST not sent")
    bench.path_idle = 0
    bench.tlast_pulses = 1
    await bench.idle(2)
    await table_write(bench, image, 1, SLVERR_RESP, "TLAST sent, code blocks still in the decode path")
    bench.path_idle = 1
    await bench.idle(1)
    await table_write(bench, image, 1, OKAY, "decode path drained")

    # CMD_PUSH right ahead of a table write, and a table write right ahead of CMD_PUSH
    value = random.getrandbits(32)
    resps = await bench.write_pair((0x440, 0), (REG_OFFSET_BG2 + 8, value))
    assert resps == [OKAY, SLVERR_RESP], f"push then table write answered {resps}"
    await image.check(bench, "table write right behind a push")
    dut._log.info("inline tables: a table write right behind CMD_PUSH gets SLVERR")
    bench.take_pulses = 1
    bench.tlast_pulses = 1
    await bench.idle(4)
    resps = await bench.write_pair((REG_OFFSET_BG2 + 12, value), (0x440, 0))
    assert resps == [OKAY, OKAY], f"table write then push answered {resps}"
    image.accept(REG_OFFSET_BG2, 3, value)
    await image.check(bench, "table write right ahead of a push")
    dut._log.info("inline tables: a table write right ahead of CMD_PUSH is accepted")

    # A push on a full FIFO is dropped, and the full FIFO still holds the path
    bench.queued = 16
    await bench.idle(2)
    await table_write(bench, image, 2, SLVERR_RESP, "full command FIFO")
    bench.queued = 0
    await bench.idle(2)
    await table_write(bench, image, 2, OKAY, "command FIFO emptied")


async def dec_ctrl_write(bench, expected, want_resp, what, data=None, strb=0xF):
    """Write DEC_CTRL, check the answer, the register and the port, and return the value now expected."""
    if data is None:
        data = expected ^ random.randint(1, 3) | (random.getrandbits(30) << 2)
    status = await bench.read(REG_DEC_STATUS)
    assert status == int(want_resp == OKAY), f"{what}: DEC_STATUS {status:#x}"
    resp = await bench.write(REG_DEC_CTRL, data, strb, check=False)
    assert resp == want_resp, f"{what}: DEC_CTRL write answered {resp}, expected {want_resp}"
    if resp == OKAY and strb & 1:
        expected = data & 0x3
    await check_dec_ctrl(bench, expected, what)
    bench.dut._log.info("inline DEC_CTRL: %s, write %s, value %#x", what,
                        "accepted" if resp == OKAY else "refused with SLVERR", expected)
    return expected


async def check_dec_ctrl(bench, expected, what):
    got = await bench.read(REG_DEC_CTRL)
    assert got == expected, f"{what}: DEC_CTRL reads {got:#x}, expected {expected:#x}"
    port = int(bench.dut.min1_corr_en.value)
    assert port == expected, f"{what}: min1_corr_en {port:#x}, expected {expected:#x}"


@cocotb.test()
async def regfile_inline_dec_ctrl(dut):
    """DEC_CTRL in the inline build: reset value, fields, refusal while a command is queued or open, push races."""
    clk = start_clock(dut)
    start_watchdog(clk, 40000, "regfile_inline_dec_ctrl")
    random.seed(33)
    bench = RegfileBench(dut, clk)
    bench.idle_inputs()
    bench.fifo_model = True
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    expected = DEC_CTRL_RESET
    await check_dec_ctrl(bench, expected, "after reset")
    for value in (0, 1, 2, 3, 0xFFFFFFFC, 0xFFFFFFFF):
        expected = await dec_ctrl_write(bench, expected, OKAY, f"written {value:#x}", data=value)
    expected = await dec_ctrl_write(bench, expected, OKAY, "byte 0 not strobed", data=0, strb=0xE)
    expected = await dec_ctrl_write(bench, expected, OKAY, "byte 0 alone", data=0x100, strb=0x1)

    # A queued command, one taken whose TLAST has not been sent, and code blocks still in the path
    await bench.write(0x440, 0)
    await bench.idle(2)
    expected = await dec_ctrl_write(bench, expected, SLVERR_RESP, "one command queued")
    expected = await dec_ctrl_write(bench, expected, SLVERR_RESP, "one command queued, no strobes", strb=0x0)
    bench.take_pulses = 1
    await bench.idle(2)
    assert bench.queued == 0
    expected = await dec_ctrl_write(bench, expected, SLVERR_RESP, "command taken, TLAST not sent")
    bench.path_idle = 0
    bench.tlast_pulses = 1
    await bench.idle(2)
    expected = await dec_ctrl_write(bench, expected, SLVERR_RESP, "TLAST sent, code blocks still in the path")
    bench.path_idle = 1
    await bench.idle(1)
    expected = await dec_ctrl_write(bench, expected, OKAY, "decode path drained")

    # CMD_PUSH right ahead of a DEC_CTRL write, and a DEC_CTRL write right ahead of CMD_PUSH
    resps = await bench.write_pair((0x440, 0), (REG_DEC_CTRL, expected ^ 3))
    assert resps == [OKAY, SLVERR_RESP], f"push then DEC_CTRL write answered {resps}"
    await check_dec_ctrl(bench, expected, "DEC_CTRL write right behind a push")
    bench.take_pulses = 1
    bench.tlast_pulses = 1
    await bench.idle(4)
    resps = await bench.write_pair((REG_DEC_CTRL, expected ^ 3), (0x440, 0))
    assert resps == [OKAY, OKAY], f"DEC_CTRL write then push answered {resps}"
    expected ^= 3
    await check_dec_ctrl(bench, expected, "DEC_CTRL write right ahead of a push")
    dut._log.info("inline DEC_CTRL: refused right behind CMD_PUSH, accepted right ahead of it")

    # A reset returns DEC_CTRL to 0x3
    bench.take_pulses = 1
    bench.tlast_pulses = 1
    await bench.idle(4)
    expected = await dec_ctrl_write(bench, expected, OKAY, "cleared before the reset", data=0)
    await RisingEdge(clk)
    await reset(dut, clk)
    await check_dec_ctrl(bench, DEC_CTRL_RESET, "after a second reset")
    dut._log.info("inline DEC_CTRL: 0x3 again after a reset")


async def read_statistics(bench):
    return await bench.read(REG_STAT_SKIPPED), await bench.read(REG_STAT_LEFT_OUT)


@cocotb.test()
async def regfile_inline_skip_statistics(dut):
    """STAT_SKIPPED and STAT_LEFT_OUT: sums of random pulses, read-only, 32-bit wrap and clear on reset."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "regfile_inline_skip_statistics")
    rng = random.Random(35)
    bench = RegfileBench(dut, clk)
    bench.idle_inputs()
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    assert await read_statistics(bench) == (0, 0), "statistics not zero after reset"

    # Random code-block and left-out pulses, with the skip count driven also while no code block finishes
    expected_skipped = expected_left_out = 0
    for _ in range(300):
        cb_valid = int(rng.random() < 0.4)
        skipped = rng.choice((0, 1, (1 << SKIP_CNT_W) - 1, rng.randrange(1 << SKIP_CNT_W)))
        left_out = rng.randrange(4)
        bench.stat_cycles.append((cb_valid, skipped, left_out))
        expected_skipped += skipped if cb_valid else 0
        expected_left_out += bin(left_out).count("1")
    await bench.idle(310)
    await bench.write(REG_STAT_SKIPPED, 0x1234)
    await bench.write(REG_STAT_LEFT_OUT, 0x1234)
    got = await read_statistics(bench)
    assert got == (expected_skipped, expected_left_out), f"statistics {got}, expected " \
        f"{(expected_skipped, expected_left_out)}"
    dut._log.info("inline statistics: %d skipped and %d left out after 300 random cycles, writes ignored", *got)

    # Both counters wrap at 32 bits
    await RisingEdge(clk)
    dut.stat_skipped_reg.value = 0xFFFFFFF0
    dut.stat_left_out_reg.value = 0xFFFFFFFF
    await RisingEdge(clk)
    bench.stat_cycles.extend([(1, 0x20, 0b11), (0, 0, 0b10)])
    await bench.idle(4)
    got = await read_statistics(bench)
    assert got == (0x10, 2), f"statistics {got} after the wrap, expected (16, 2)"
    dut._log.info("inline statistics: both counters wrap at 32 bits")

    # A reset in mid-count clears both
    bench.stat_cycles.extend([(1, 7, 0b11)] * 40)
    await bench.idle(10)
    dut.rst_n.value = 0
    await bench.idle(4)
    bench.stat_cycles.clear()
    await bench.idle(4)
    dut.rst_n.value = 1
    await RisingEdge(clk)
    assert await read_statistics(bench) == (0, 0), "statistics not zero after a reset in mid-count"
    dut._log.info("inline statistics: cleared by a reset in mid-count")
