"""Register file tests in the inline build: command words, push and the dropped-command interrupt."""
import random

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from jq_tb import REG_CAPS, REG_IRQ_ENABLE, REG_IRQ_STATUS, LiteDriver
from tb.clock import reset, start_clock, start_watchdog

REG_CMD_WORD = 0x400
REG_CMD_PUSH = 0x440
REG_CMD_STATUS = 0x444


class RegfileBench:
    """Cycle loop for the register port with the ring and statistics inputs held idle."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.lite = LiteDriver(dut)
        self.pushes = []
        self.drop_pulses = 0

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
                     "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr",
                     "s_axil_arprot", "ring_tail", "ring_cpl_head", "ring_state", "ring_busy", "ring_err_cause",
                     "ring_err_slot", "ring_err_info", "irq_cpl_set", "irq_cpl_ring", "irq_err_set", "irq_cmd_drop",
                     "stat_job_valid", "stat_job_err", "stat_cb_valid", "stat_cb_good", "stat_cb_iters"):
            getattr(dut, name).value = 0
        dut.cmd_status.value = 0x105

    async def run(self):
        while True:
            self.lite.drive()
            self.dut.irq_cmd_drop.value = int(self.drop_pulses > 0)
            if self.drop_pulses:
                self.drop_pulses -= 1
            await ReadOnly()
            self.lite.sample()
            if self.dut.cmd_push.value:
                self.pushes.append(int(self.dut.cmd_desc.value))
            await RisingEdge(self.clk)

    async def write(self, addr, data, strb=0xF):
        op = {"kind": "write", "addr": addr, "data": data & 0xFFFFFFFF, "strb": strb, "event": Event()}
        self.lite.submit(op)
        await op["event"].wait()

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
