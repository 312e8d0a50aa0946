"""Decoder hard-decision output tests."""
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "model"))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

LANES = int(cocotb.top.LANES.value) if getattr(cocotb, "top", None) is not None else 384
HD_W = 64
COLUMNS = 22
ABORTED_BIT = 6
TAG_LSB = 7


def pack_stream(bits):
    """64-bit words in bit-stream order: stream bit j of a word sits at 8*(j//8) + 7 - j%8."""
    words = []
    for start in range(0, len(bits), HD_W):
        word = 0
        for j, bit in enumerate(bits[start:start + HD_W]):
            word |= int(bit) << (8 * (j // 8) + 7 - j % 8)
        words.append(word)
    return words


def lane_word(lanes):
    word = 0
    for lane, bit in enumerate(lanes):
        word |= int(bit) << lane
    return word


class Block:
    """Hard decisions of one code block as the engine writes them, and the stream they must give."""

    def __init__(self, rng, zc, kprime, tag, aborted=False):
        self.zc = zc
        self.kprime = kprime
        self.aborted = aborted
        iterations = rng.randrange(1, 32)
        converged = rng.randrange(2)
        self.result = iterations | converged << 5 | int(aborted) << ABORTED_BIT | tag << TAG_LSB
        columns = -(-kprime // zc)
        natural = np.array([rng.randrange(2) for _ in range(columns * zc)], dtype=np.uint8)

        # Column writes in a random order and frame, some preceded by a stale write
        self.writes = []
        for column in rng.sample(range(columns), columns):
            if rng.random() < 0.2:
                self.writes.append((column, rng.getrandbits(LANES), rng.randrange(zc)))
            shift = rng.choice((0, zc - 1, rng.randrange(zc)))
            rotated = np.roll(natural[column * zc:(column + 1) * zc], -shift)
            garbage = [rng.randrange(2) for _ in range(LANES - zc)]
            self.writes.append((column, lane_word(list(rotated) + garbage), shift))
        if aborted:
            self.writes = self.writes[:rng.randrange(len(self.writes) + 1)]
        self.words = [0] if aborted else pack_stream(natural[:kprime])


def random_block(rng, tag, aborted=False, zc=None):
    sizes = [size for size in (2, 7, 15, 52, 64, 72, 96, 176, 352, 384) if size <= LANES]
    zc = min(zc or rng.choice(sizes), LANES)
    kb = rng.choice((22, 10, 6))
    low = max(1, kb * zc - 2 * zc)
    return Block(rng, zc, rng.randrange(low, kb * zc + 1), tag, aborted)


class Traffic:
    """Writes blocks into free slots and commits them; collects and checks the output stream."""

    def __init__(self, dut, rng, blocks, ready_rate, write_rate=0.8, commit_order=None, name="traffic"):
        self.dut = dut
        self.rng = rng
        self.pending = list(blocks)
        self.ready_rate = ready_rate
        self.write_rate = write_rate
        self.commit_order = commit_order
        self.name = name
        self.filling = {}
        self.expected = []
        self.busy = [False, False]
        self.received = []
        self.done_blocks = 0
        self.total = len(blocks)
        self.beat_cycles = []
        self.commit_cycles = []

    def plan_cycle(self, slot_free):
        """Choose this cycle's write or commit."""
        action = None
        if self.pending and len(self.filling) < 2 and self.rng.random() < 0.5:
            free = [slot for slot in (0, 1) if slot_free[slot] and slot not in self.filling]
            if free and self.commit_order is None:
                slot = self.rng.choice(free)
                self.filling[slot] = [self.pending.pop(0), 0]
        busy_fill = [slot for slot in self.filling]
        if busy_fill and self.rng.random() < self.write_rate:
            slot = self.rng.choice(busy_fill)
            block, index = self.filling[slot]
            if index < len(block.writes):
                action = ("write", slot, block.writes[index])
                self.filling[slot][1] += 1
            elif self.commit_order is None or self.commit_order[0] == slot:
                action = ("commit", slot, block)
                del self.filling[slot]
                if self.commit_order is not None:
                    self.commit_order.pop(0)
        return action

    def drive(self, action):
        dut = self.dut
        dut.hd_wr_en.value = 0
        dut.hd_commit_valid.value = 0
        dut.hd_wr_data.value = self.rng.getrandbits(LANES)
        if action is None:
            return
        kind, slot, payload = action
        if kind == "write":
            column, data, shift = payload
            dut.hd_wr_en.value = 1
            dut.hd_wr_slot.value = slot
            dut.hd_wr_col.value = column
            dut.hd_wr_data.value = data
            dut.hd_wr_shift.value = shift
        else:
            dut.hd_commit_valid.value = 1
            dut.hd_commit_slot.value = slot
            dut.hd_commit_result.value = payload.result
            dut.hd_commit_kprime.value = payload.kprime
            dut.hd_commit_zc.value = payload.zc

    def take_beat(self, cycle):
        dut = self.dut
        block, slot = self.expected[0]
        index = len(self.received)
        data = int(dut.m_hd_data.value)
        last = int(dut.m_hd_last.value)
        result = int(dut.m_hd_result.value)
        name = f"{self.name}: block {self.done_blocks} (zc {block.zc}, K' {block.kprime})"
        assert result == block.result, f"{name}: beat {index} result {result:#x}, expected {block.result:#x}"
        assert index < len(block.words), f"{name}: more than {len(block.words)} beats"
        if not block.aborted:
            assert data == block.words[index], f"{name}: beat {index} is {data:#018x}, expected {block.words[index]:#018x}"
        assert last == (index == len(block.words) - 1), f"{name}: m_hd_last wrong on beat {index}"
        self.received.append(data)
        self.beat_cycles.append(cycle)
        if last:
            self.expected.pop(0)
            self.busy[slot] = False
            self.received = []
            self.done_blocks += 1
            if self.done_blocks % 4 == 0 or self.done_blocks == self.total:
                self.dut._log.info("%s: %d of %d blocks out", self.name, self.done_blocks, self.total)

    async def run(self, max_cycles, stop_after=None):
        dut = self.dut
        cycle = 0
        while self.done_blocks < self.total and cycle < max_cycles:
            if stop_after is not None and self.done_blocks >= stop_after:
                break
            await ReadOnly()
            slot_free = [int(dut.slot_free.value) >> slot & 1 for slot in (0, 1)]
            for slot in (0, 1):
                assert slot_free[slot] == (not self.busy[slot]), f"{self.name}: slot_free[{slot}] wrong"
            await FallingEdge(dut.clk)
            action = self.plan_cycle(slot_free)
            self.drive(action)
            dut.m_hd_ready.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if dut.m_hd_valid.value and dut.m_hd_ready.value:
                assert self.expected, f"{self.name}: beat with no commit outstanding"
                self.take_beat(cycle)
            if action is not None:
                self.busy[action[1]] = True
                if action[0] == "commit":
                    self.expected.append((action[2], action[1]))
                    self.commit_cycles.append(cycle)
            await RisingEdge(dut.clk)
            cycle += 1
        await FallingEdge(dut.clk)
        dut.hd_wr_en.value = 0
        dut.hd_commit_valid.value = 0
        return cycle


def idle_inputs(dut):
    dut.hd_wr_en.value = 0
    dut.hd_wr_slot.value = 0
    dut.hd_wr_col.value = 0
    dut.hd_wr_data.value = 0
    dut.hd_wr_shift.value = 0
    dut.hd_commit_valid.value = 0
    dut.hd_commit_slot.value = 0
    dut.hd_commit_result.value = 0
    dut.hd_commit_kprime.value = 0
    dut.hd_commit_zc.value = 0
    dut.m_hd_ready.value = 0


async def start(dut, watchdog, name):
    clk = start_clock(dut)
    start_watchdog(clk, watchdog, name)
    idle_inputs(dut)
    await reset(dut, clk)
    return clk


@cocotb.test()
async def random_blocks(dut):
    """Random Zc and K', rotated and overwritten columns, random m_hd_ready."""
    await start(dut, 60000, "random_blocks")
    rng = random.Random(3)
    blocks = [random_block(rng, tag) for tag in range(24)]
    blocks += [random_block(rng, 100, zc=2), random_block(rng, 101, zc=384)]
    traffic = Traffic(dut, rng, blocks, ready_rate=0.6, name="random_blocks")
    await traffic.run(50000)
    assert traffic.done_blocks == len(blocks), f"random_blocks: {traffic.done_blocks} of {len(blocks)} blocks out"


@cocotb.test()
async def aborted_and_order(dut):
    """Aborted blocks give one beat, and slots leave in commit order."""
    await start(dut, 20000, "aborted_and_order")
    rng = random.Random(4)
    blocks = [random_block(rng, 0, zc=384), random_block(rng, 1, zc=52), random_block(rng, 2, aborted=True),
              random_block(rng, 3, zc=7), random_block(rng, 4, aborted=True), random_block(rng, 5, zc=176)]
    traffic = Traffic(dut, rng, [], ready_rate=0.5, name="aborted_and_order")

    # Fill both slots, then commit slot 1 before slot 0
    for pair, order in ((blocks[0:2], [1, 0]), (blocks[2:4], [0, 1]), (blocks[4:6], [1, 0])):
        traffic.filling = {0: [pair[0], 0], 1: [pair[1], 0]}
        traffic.commit_order = list(order)
        traffic.total += 2
        await traffic.run(8000)
        dut._log.info("aborted_and_order: pair committed in slot order %s came out in that order", order)
    assert traffic.done_blocks == 6


@cocotb.test()
async def full_rate(dut):
    """With m_hd_ready high, a block streams one beat per cycle once it starts."""
    await start(dut, 20000, "full_rate")
    rng = random.Random(6)
    for zc, kprime in ((384, 8448), (352, 7744), (72, 1584), (64, 1408), (52, 520)):
        if zc > LANES:
            continue
        block = Block(rng, zc, kprime, zc)
        traffic = Traffic(dut, rng, [block], ready_rate=1.0, write_rate=1.0, name=f"full_rate zc {zc}")
        await traffic.run(4000)
        assert traffic.done_blocks == 1
        span = traffic.beat_cycles[-1] - traffic.beat_cycles[0] + 1
        beats = len(block.words)
        latency = traffic.beat_cycles[0] - traffic.commit_cycles[0]
        dut._log.info("full_rate: zc %d K' %d, first beat %d cycles after commit, %d beats in %d cycles",
                      zc, kprime, latency, beats, span)
        if zc >= HD_W:
            assert span == beats, f"full_rate: zc {zc} took {span} cycles for {beats} beats"


async def collect(dut, beats):
    """Take every beat with m_hd_ready high."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.m_hd_valid.value:
            beats.append((int(dut.m_hd_data.value), int(dut.m_hd_last.value), int(dut.m_hd_result.value)))


@cocotb.test()
async def commit_timing(dut):
    """Commit the second slot at every offset from the first, so it meets the first block's last beat."""
    clk = await start(dut, 20000, "commit_timing")
    rng = random.Random(10)
    dut.m_hd_ready.value = 1
    beats = []
    cocotb.start_soon(collect(dut, beats))
    for delay in range(24):
        first = Block(rng, 7, rng.randrange(1, 100), 2 * delay)
        second = Block(rng, 52, rng.randrange(1, 300), 2 * delay + 1)
        order = ((delay % 2, first), (1 - delay % 2, second))
        await FallingEdge(clk)
        for slot, block in order:
            for column, data, shift in block.writes:
                dut.hd_wr_en.value = 1
                dut.hd_wr_slot.value = slot
                dut.hd_wr_col.value = column
                dut.hd_wr_data.value = data
                dut.hd_wr_shift.value = shift
                await FallingEdge(clk)
        dut.hd_wr_en.value = 0
        for slot, block in order:
            dut.hd_commit_valid.value = 1
            dut.hd_commit_slot.value = slot
            dut.hd_commit_result.value = block.result
            dut.hd_commit_kprime.value = block.kprime
            dut.hd_commit_zc.value = block.zc
            await FallingEdge(clk)
            dut.hd_commit_valid.value = 0
            if block is first:
                for _ in range(delay):
                    await FallingEdge(clk)

        # Wait for both slots to drain and compare the stream
        for _ in range(200):
            await FallingEdge(clk)
            if int(dut.slot_free.value) == 3:
                break
        expected = [(word, int(index == len(block.words) - 1), block.result)
                    for block in (first, second) for index, word in enumerate(block.words)]
        assert beats == expected, f"commit_timing: offset {delay} stream differs"
        beats.clear()
    dut._log.info("commit_timing: 24 offsets, every stream in commit order")


@cocotb.test()
async def reset_mid_drain(dut):
    """Reset while a block drains and the other slot fills, then run clean traffic."""
    clk = await start(dut, 30000, "reset_mid_drain")
    rng = random.Random(8)
    blocks = [random_block(rng, tag, zc=384) for tag in range(4)]
    traffic = Traffic(dut, rng, blocks, ready_rate=0.5, name="reset_mid_drain")
    await traffic.run(20000, stop_after=1)
    for _ in range(rng.randrange(3, 20)):
        await FallingEdge(clk)
    dut._log.info("reset_mid_drain: reset after %d blocks", traffic.done_blocks)
    dut.rst_n.value = 0
    dut.m_hd_ready.value = 1
    for _ in range(4):
        await RisingEdge(clk)
        await ReadOnly()
        assert not dut.m_hd_valid.value, "m_hd_valid during reset"
    await FallingEdge(clk)
    dut.rst_n.value = 1
    await RisingEdge(clk)
    await ReadOnly()
    assert int(dut.slot_free.value) == 3 and not dut.m_hd_valid.value, "slots not free after reset"
    await FallingEdge(clk)

    fresh = [random_block(rng, 50 + tag) for tag in range(6)]
    traffic = Traffic(dut, rng, fresh, ready_rate=0.7, name="after reset")
    await traffic.run(20000)
    assert traffic.done_blocks == len(fresh)


def _run(lanes, name):
    run(name, "nrv_dec_output", "test_dec_output",
        sources=["rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo.v", "rtl/core/nrv_cyclic_shift.v",
                 "rtl/core/nrv_dec_output.v", "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv",
                 "rtl/sva/nrv_dec_output_sva.sv"],
        parameters={"LANES": lanes}, test_dir=Path(__file__).parent)


def test_dec_output_lanes64():
    _run(64, "dec_io_output_lanes64")
