"""Command FIFO tests: order, full and dropped pushes, CMD_STATUS, and CMD_CTRL flush and abort."""
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.clock import reset, start_clock, start_watchdog

DEPTH = 16


class Command:
    def __init__(self, desc):
        self.desc = desc
        self.flushed = False
        self.aborted = False


class CmdFifoBench:
    """Cycle loop with a queue model of the specification: CMD_CTRL ends the commands held after the pop of its
    cycle, an abort wins over a flush, and a push on a full FIFO is dropped."""

    def __init__(self, dut, clk, rng):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.queue = deque()
        self.pushes = deque()
        self.ctrl = deque()
        self.ready = 0.0
        self.popped = []
        self.drops = 0
        self.cycle = 0
        self.next_desc = 1

    def idle_inputs(self):
        for name in ("push", "push_desc", "ctrl_abort", "ctrl_flush", "m_ready"):
            getattr(self.dut, name).value = 0

    def write_ctrl(self, ctrl, ready=None):
        """Queue a CMD_CTRL write, optionally with m_ready forced in its cycle."""
        self.ctrl.append((ctrl, ready))

    def push(self, count=1):
        for _ in range(count):
            self.pushes.append(self.next_desc * 0x1_0000_0001 + (self.next_desc << 448))
            self.next_desc += 1

    async def run(self):
        dut = self.dut
        while True:
            desc = self.pushes.popleft() if self.pushes else None
            ctrl, ready = self.ctrl.popleft() if self.ctrl else (None, None)
            dut.push.value = int(desc is not None)
            dut.push_desc.value = desc or 0
            dut.ctrl_abort.value = int(ctrl == "abort")
            dut.ctrl_flush.value = int(ctrl == "flush")
            dut.m_ready.value = ready if ready is not None else int(self.rng.random() < self.ready)
            await ReadOnly()
            self.check(desc, ctrl)
            await RisingEdge(self.clk)
            self.cycle += 1

    def check(self, desc, ctrl):
        dut = self.dut
        status = int(dut.status.value)
        assert status & 0x1F == len(self.queue), f"cycle {self.cycle}: CMD_STATUS {status:#x}, {len(self.queue)} held"
        assert (status >> 8) & 1 == int(len(self.queue) == DEPTH), f"cycle {self.cycle}: full bit of {status:#x}"
        full = len(self.queue) == DEPTH
        assert int(dut.drop.value) == int(desc is not None and full), f"cycle {self.cycle}: drop {dut.drop.value}"

        # Check the head and take it on a pop
        if dut.m_valid.value:
            assert self.queue, f"cycle {self.cycle}: command presented while none is held"
            head = self.queue[0]
            assert int(dut.m_cancel.value) == int(head.flushed or head.aborted), \
                f"cycle {self.cycle}: m_cancel {dut.m_cancel.value} for flushed {head.flushed} aborted {head.aborted}"
            assert int(dut.m_cancel_abort.value) == int(head.aborted), \
                f"cycle {self.cycle}: m_cancel_abort {dut.m_cancel_abort.value} for aborted {head.aborted}"
            if dut.m_ready.value:
                assert int(dut.m_data.value) == head.desc, f"cycle {self.cycle}: command out of order"
                self.popped.append(self.queue.popleft())

        # Mark what stays held, then append the push
        for command in self.queue:
            if ctrl == "abort":
                command.aborted = True
            elif ctrl == "flush":
                command.flushed = True
        if desc is not None:
            if full:
                self.drops += 1
            else:
                self.queue.append(Command(desc))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clk)

    async def drain(self, limit=2000):
        self.ready = 1.0
        for _ in range(limit):
            if not self.queue and not self.pushes:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"{len(self.queue)} commands not drained")


async def start(dut, seed, name, cycles=20000):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    bench = CmdFifoBench(dut, clk, random.Random(seed))
    bench.idle_inputs()
    await reset(dut, clk)
    cocotb.start_soon(bench.run())
    return bench


async def ctrl_at_pop(bench, ctrl, held):
    """Write CMD_CTRL in the exact cycle the head leaves, with held commands queued."""
    bench.ready = 0.0
    bench.push(held)
    await bench.cycles(held + 6)
    assert len(bench.queue) == held
    taken = len(bench.popped)
    bench.write_ctrl(ctrl, ready=1)
    await bench.cycles(3)
    assert len(bench.popped) == taken + 1, "the head did not leave in the CMD_CTRL cycle"
    first = bench.popped[-1]
    assert not first.flushed and not first.aborted, "the command taken in the CMD_CTRL cycle was cancelled"
    marks = [(c.flushed, c.aborted) for c in bench.queue]
    want = (ctrl == "flush", ctrl == "abort")
    assert marks == [want] * (held - 1), f"{ctrl} in the pop cycle left marks {marks}"
    await bench.drain()


@cocotb.test()
async def cmd_fifo_full(dut):
    """Sixteen commands fill the FIFO, two more are dropped, and all sixteen leave in order."""
    bench = await start(dut, 41, "cmd_fifo_full")
    bench.push(DEPTH + 2)
    await bench.cycles(DEPTH + 8)
    assert len(bench.queue) == DEPTH and bench.drops == 2, f"{len(bench.queue)} held, {bench.drops} dropped"
    dut._log.info("full: %d held, %d pushes dropped", len(bench.queue), bench.drops)
    bench.ready = 0.5
    await bench.drain()
    assert len(bench.popped) == DEPTH and not any(c.flushed or c.aborted for c in bench.popped)
    bench.push(3)
    await bench.drain()
    assert len(bench.popped) == DEPTH + 3
    dut._log.info("full: %d commands left in order, the FIFO accepts pushes again", len(bench.popped))


@cocotb.test()
async def cmd_fifo_ctrl_in_pop_cycle(dut):
    """A flush or an abort written in the cycle the head leaves marks only the commands still held."""
    bench = await start(dut, 42, "cmd_fifo_ctrl_in_pop_cycle")
    for ctrl in ("flush", "abort"):
        for held in (2, 5, DEPTH):
            await ctrl_at_pop(bench, ctrl, held)
            dut._log.info("ctrl in pop cycle: %s with %d held", ctrl, held)


@cocotb.test()
async def cmd_fifo_abort_after_flush(dut):
    """An abort written after a flush covers every flushed command and the ones pushed in between."""
    bench = await start(dut, 43, "cmd_fifo_abort_after_flush")
    bench.push(4)
    await bench.cycles(8)
    bench.write_ctrl("flush")
    await bench.cycles(2)
    bench.push(2)
    await bench.cycles(4)
    bench.write_ctrl("abort")
    await bench.cycles(2)
    bench.push(2)
    await bench.cycles(6)
    marks = [(c.flushed, c.aborted) for c in bench.queue]
    assert marks == [(True, True)] * 4 + [(False, True)] * 2 + [(False, False)] * 2, f"marks {marks}"
    await bench.drain()
    dut._log.info("abort after flush: six commands aborted, two later ones clean")

    # Flush after abort leaves the aborted commands aborted
    bench.ready = 0.0
    bench.push(3)
    await bench.cycles(6)
    bench.write_ctrl("abort")
    await bench.cycles(1)
    bench.write_ctrl("flush")
    bench.push(1)
    await bench.cycles(6)
    marks = [(c.flushed, c.aborted) for c in bench.queue]
    assert marks == [(True, True)] * 3 + [(False, False)], f"marks {marks}"
    await bench.drain()
    dut._log.info("flush after abort: the aborted commands stay aborted")


@cocotb.test()
async def cmd_fifo_random(dut):
    """Random pushes, CMD_CTRL writes and backpressure against the queue model."""
    bench = await start(dut, 44, "cmd_fifo_random", cycles=60000)
    rng = bench.rng
    for phase in range(8):
        bench.ready = rng.choice((0.1, 0.3, 0.6, 0.9))
        for _ in range(1500):
            if rng.random() < 0.35:
                bench.push()
            if rng.random() < 0.02:
                bench.write_ctrl(rng.choice(("flush", "abort")))
            await RisingEdge(bench.clk)
        dut._log.info("random phase %d: ready %.1f, %d popped, %d dropped", phase, bench.ready, len(bench.popped),
                      bench.drops)
    await bench.drain()
    cancelled = sum(1 for c in bench.popped if c.flushed or c.aborted)
    assert bench.drops > 0 and cancelled > 0, f"{bench.drops} dropped, {cancelled} cancelled"
    dut._log.info("random: %d commands, %d cancelled, %d dropped", len(bench.popped), cancelled, bench.drops)
