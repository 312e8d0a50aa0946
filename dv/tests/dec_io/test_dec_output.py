"""Decoder hard-decision output tests, two lane halves."""
import random
import sys
from collections import deque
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
CBR_W = 23
ABORTED_BIT = 6
TAG_LSB = 7
HALF_NAME = "AB"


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


def write_plan(rng, columns, zc):
    """Column writes in a random order and frame, some preceded by a stale write: (column, shift, stale)."""
    plan = []
    for column in rng.sample(range(columns), columns):
        if rng.random() < 0.2:
            plan.append((column, rng.randrange(zc), True))
        plan.append((column, rng.choice((0, zc - 1, rng.randrange(zc))), False))
    return plan


class Block:
    """Hard decisions of one code block in one half, the writes that carry them and the stream they must give."""

    def __init__(self, rng, zc, kprime, tag, half, aborted=False, plan=None):
        self.rng = rng
        self.zc = zc
        self.kprime = kprime
        self.tag = tag
        self.half = half
        self.aborted = aborted
        self.slot = None
        iterations = rng.randrange(1, 32)
        converged = rng.randrange(2)
        self.result = iterations | converged << 5 | int(aborted) << ABORTED_BIT | tag << TAG_LSB
        self.columns = -(-kprime // zc)
        self.natural = np.array([rng.randrange(2) for _ in range(self.columns * zc)], dtype=np.uint8)
        self.plan = list(plan) if plan is not None else write_plan(rng, self.columns, zc)
        if aborted:
            self.plan = self.plan[:rng.randrange(len(self.plan) + 1)]
        self.words = [0] if aborted else pack_stream(self.natural[:kprime])

    def column_word(self, column, shift, stale=False):
        """The lanes a write of this column in frame shift carries; past the block's columns anything goes."""
        if stale or column >= self.columns:
            return self.rng.getrandbits(LANES)
        zc = self.zc
        rotated = np.roll(self.natural[column * zc:(column + 1) * zc], -shift)
        garbage = [self.rng.randrange(2) for _ in range(LANES - zc)]
        return lane_word(list(rotated) + garbage)

    def label(self):
        return f"block {self.tag} (half {HALF_NAME[self.half]}, zc {self.zc}, K' {self.kprime})"


def lifting_sizes():
    return [size for size in (2, 7, 15, 52, 64, 72, 96, 176, 352, 384) if size <= LANES]


def random_block(rng, tag, half, aborted=False, zc=None):
    zc = min(zc or rng.choice(lifting_sizes()), LANES)
    kb = rng.choice((22, 10, 6))
    low = max(1, kb * zc - 2 * zc)
    return Block(rng, zc, rng.randrange(low, kb * zc + 1), tag, half, aborted)


class Stream:
    """Checks the output stream against the load order, beat by beat, and keeps the slot model."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.expected = deque()
        self.busy = [[False, False], [False, False]]
        self.received = 0
        self.done = []
        self.beat_cycles = []
        self.first_beat = {}

    def loaded(self, block):
        self.expected.append(block)

    def check_slots(self):
        free = int(self.dut.slot_free.value)
        for half in (0, 1):
            for slot in (0, 1):
                seen = free >> (2 * half + slot) & 1
                assert seen == (not self.busy[half][slot]), \
                    f"{self.name}: slot_free bit {2 * half + slot} is {seen}, slot busy {self.busy[half][slot]}"

    def take_beat(self, cycle):
        """Check the beat on the port, called in ReadOnly of a cycle with valid and ready high."""
        dut = self.dut
        assert self.expected, f"{self.name}: beat with no code block loaded and committed"
        block = self.expected[0]
        index = self.received
        data = int(dut.m_hd_data.value)
        last = int(dut.m_hd_last.value)
        result = int(dut.m_hd_result.value)
        half = int(dut.m_hd_half.value)
        name = f"{self.name}: {block.label()}"
        assert half == block.half, f"{name}: beat {index} names half {HALF_NAME[half]}"
        assert result == block.result, f"{name}: beat {index} result {result:#x}, expected {block.result:#x}"
        assert index < len(block.words), f"{name}: more than {len(block.words)} beats"
        if not block.aborted:
            assert data == block.words[index], \
                f"{name}: beat {index} is {data:#018x}, expected {block.words[index]:#018x}"
        else:
            assert data == 0, f"{name}: aborted beat carries {data:#x}"
        assert last == (index == len(block.words) - 1), f"{name}: m_hd_last wrong on beat {index}"
        self.first_beat.setdefault(block.tag, cycle)
        self.beat_cycles.append(cycle)
        self.received += 1
        if last:
            self.expected.popleft()
            self.busy[block.half][block.slot] = False
            self.received = 0
            self.done.append(block)


class Traffic:
    """Loads blocks into their halves, writes and commits them like the core, and checks the stream."""

    def __init__(self, dut, rng, blocks, ready_rate, write_rate=0.8, name="traffic", overlap=0.3,
                 commit_gate=None, load_rate=0.3):
        self.dut = dut
        self.rng = rng
        self.to_load = deque(blocks)
        self.ready_rate = ready_rate
        self.write_rate = write_rate if isinstance(write_rate, (list, tuple)) else (write_rate, write_rate)
        self.overlap = overlap
        self.commit_gate = commit_gate or (lambda block, cycle: True)
        self.load_rate = load_rate
        self.name = name
        self.stream = Stream(dut, name)
        self.waiting = [deque(), deque()]
        self.filling = [[], []]
        self.reserved = [[False, False], [False, False]]
        self.total = len(blocks)
        self.commit_cycles = {}
        self.shared_writes = 0
        self.double_commits = 0
        self.slot_samples = []

    def add(self, blocks):
        self.to_load.extend(blocks)
        self.total += len(blocks)

    def plan_cycle(self, cycle):
        """Choose this cycle's load push, writes and commits."""
        rng = self.rng
        busy = self.stream.busy
        action = {"load": None, "write": [None, None], "commit": [None, None]}

        # Start a loaded block in a free slot of its half
        for half in (0, 1):
            if not self.waiting[half] or rng.random() >= 0.5:
                continue
            if self.filling[half] and rng.random() >= self.overlap:
                continue
            free = [slot for slot in (0, 1) if not busy[half][slot] and not self.reserved[half][slot]]
            if free:
                block = self.waiting[half].popleft()
                block.slot = rng.choice(free)
                self.reserved[half][block.slot] = True
                self.filling[half].append([block, 0])

        # Push the next block of the load order into its half's input buffer
        if self.to_load and rng.random() < self.load_rate:
            block = self.to_load[0]
            if not self.waiting[block.half]:
                action["load"] = self.to_load.popleft()

        # Commit the oldest block of a half once its writes are done. A ready block often waits for the
        # other half's oldest block, so that both halves commit in one cycle.
        ready = [bool(self.filling[half]) and self.filling[half][0][1] == len(self.filling[half][0][0].plan) and
                 self.commit_gate(self.filling[half][0][0], cycle) for half in (0, 1)]
        both = ready[0] and ready[1] and rng.random() < 0.7
        for half in (0, 1):
            other_writing = bool(self.filling[1 - half]) and not ready[1 - half]
            if ready[half] and (both or (rng.random() < 0.6 and not (other_writing and rng.random() < 0.7))):
                action["commit"][half] = self.filling[half].pop(0)[0]

        for half in (0, 1):

            # Write a column of a block still filling
            open_entries = [entry for entry in self.filling[half] if entry[1] < len(entry[0].plan)]
            if open_entries and rng.random() < self.write_rate[half]:
                entry = open_entries[0] if rng.random() < 0.7 else rng.choice(open_entries)
                action["write"][half] = entry

        # Both halves write one column and frame in a cycle; a half of another Zc waits
        writes = action["write"]
        if writes[0] is not None and writes[1] is not None:
            same_zc = writes[0][0].zc == writes[1][0].zc
            if same_zc and rng.random() < 0.7:
                column, shift, _ = writes[0][0].plan[writes[0][1]]
                writes[1] = (writes[1], column, shift)
                self.shared_writes += 1
            else:
                writes[rng.randrange(2)] = None
        for half in (0, 1):
            entry = writes[half]
            if isinstance(entry, list):
                block, index = entry
                column, shift, stale = block.plan[index]
                entry[1] += 1
                writes[half] = (block, column, shift, block.column_word(column, shift, stale))
            elif isinstance(entry, tuple):
                (block, _), column, shift = entry
                writes[half] = (block, column, shift, block.column_word(column, shift))
        return action

    def drive(self, action):
        drive_cycle(self.dut, self.rng, action)

    def note(self, action, cycle):
        """Update the slot model and the expected order for what was driven this cycle."""
        busy = self.stream.busy
        if action["load"] is not None:
            block = action["load"]
            self.waiting[block.half].append(block)
            self.stream.loaded(block)
        for half in (0, 1):
            write = action["write"][half]
            if write is not None:
                busy[half][write[0].slot] = True
            block = action["commit"][half]
            if block is not None:
                busy[half][block.slot] = True
                self.reserved[half][block.slot] = False
                self.commit_cycles[block.tag] = cycle
        if action["commit"][0] is not None and action["commit"][1] is not None:
            self.double_commits += 1

    async def run(self, max_cycles):
        dut = self.dut
        stream = self.stream
        cycle = 0
        while len(stream.done) < self.total and cycle < max_cycles:
            await FallingEdge(dut.clk)
            stream.check_slots()
            self.slot_samples.append(int(dut.slot_free.value))
            action = self.plan_cycle(cycle)
            self.drive(action)
            dut.m_hd_ready.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if dut.m_hd_valid.value and dut.m_hd_ready.value:
                stream.take_beat(cycle)
                if stream.received == 0 and (len(stream.done) % 4 == 0 or len(stream.done) == self.total):
                    dut._log.info("%s: %d of %d blocks out", self.name, len(stream.done), self.total)
            self.note(action, cycle)
            cycle += 1
        await FallingEdge(dut.clk)
        drive_cycle(dut, self.rng, None)
        return cycle


def drive_cycle(dut, rng, action):
    """Drive one cycle of loads, writes and commits; None drives nothing."""
    wr_en = wr_slot = commit_valid = commit_slot = 0
    data = rng.getrandbits(2 * LANES)
    results = kprimes = zcs = 0
    dut.load_push.value = 0
    if action is not None:
        if action["load"] is not None:
            dut.load_push.value = 1
            dut.load_half.value = action["load"].half
        column = shift = None
        for half in (0, 1):
            write = action["write"][half]
            if write is not None:
                block, col, frame, word = write
                assert column is None or (column, shift) == (col, frame), "halves must write one column and frame"
                column, shift = col, frame
                wr_en |= 1 << half
                wr_slot |= block.slot << half
                data &= ~(((1 << LANES) - 1) << (half * LANES))
                data |= word << (half * LANES)
            block = action["commit"][half]
            if block is not None:
                commit_valid |= 1 << half
                commit_slot |= block.slot << half
                results |= block.result << (half * CBR_W)
                kprimes |= block.kprime << (half * 14)
                zcs |= block.zc << (half * 9)
        if column is not None:
            dut.hd_wr_col.value = column
            dut.hd_wr_shift.value = shift
    dut.hd_wr_en.value = wr_en
    dut.hd_wr_slot.value = wr_slot
    dut.hd_wr_data.value = data
    dut.hd_commit_valid.value = commit_valid
    dut.hd_commit_slot.value = commit_slot
    dut.hd_commit_result.value = results
    dut.hd_commit_kprime.value = kprimes
    dut.hd_commit_zc.value = zcs


def no_action():
    return {"load": None, "write": [None, None], "commit": [None, None]}


def idle_inputs(dut):
    for name in ("hd_wr_en", "hd_wr_slot", "hd_wr_col", "hd_wr_data", "hd_wr_shift", "hd_commit_valid",
                 "hd_commit_slot", "hd_commit_result", "hd_commit_kprime", "hd_commit_zc", "load_push", "load_half",
                 "m_hd_ready"):
        getattr(dut, name).value = 0


async def start(dut, watchdog, name):
    clk = start_clock(dut)
    start_watchdog(clk, watchdog, name)
    idle_inputs(dut)
    await reset(dut, clk)
    return clk


async def collect(dut, stream, cycle_box):
    """Take every beat with m_hd_ready high and check it against the stream's load order."""
    while True:
        await RisingEdge(dut.clk)
        cycle_box[0] += 1
        await ReadOnly()
        if dut.m_hd_valid.value and dut.m_hd_ready.value:
            stream.take_beat(cycle_box[0])


class Driver:
    """Cycle-by-cycle driving for the directed cases, with the slot model kept in the stream."""

    def __init__(self, dut, rng, stream):
        self.dut = dut
        self.rng = rng
        self.stream = stream

    async def cycle(self, action):
        await FallingEdge(self.dut.clk)
        drive_cycle(self.dut, self.rng, action)
        if action["load"] is not None:
            self.stream.loaded(action["load"])
        for half in (0, 1):
            if action["write"][half] is not None:
                self.stream.busy[half][action["write"][half][0].slot] = True
            if action["commit"][half] is not None:
                self.stream.busy[half][action["commit"][half].slot] = True

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.cycle(no_action())

    async def load(self, block):
        action = no_action()
        action["load"] = block
        await self.cycle(action)

    async def write_all(self, blocks):
        """Write blocks of both halves; blocks in the two halves share one plan and write in lockstep."""
        plans = [block.plan for block in blocks]
        for step in range(max(len(plan) for plan in plans)):
            action = no_action()
            for block in blocks:
                if step < len(block.plan):
                    column, shift, stale = block.plan[step]
                    action["write"][block.half] = (block, column, shift, block.column_word(column, shift, stale))
            await self.cycle(action)

    async def commit(self, blocks):
        action = no_action()
        for block in blocks:
            action["commit"][block.half] = block
        await self.cycle(action)

    async def drain(self, limit=400):
        """Idle until every loaded block has left and its slot has been freed."""
        for _ in range(limit):
            await self.idle()
            if not self.stream.expected:
                await self.idle()
                return
        raise AssertionError(f"{self.stream.name}: {len(self.stream.expected)} blocks never left")


@cocotb.test()
async def random_blocks(dut):
    """Random halves, Zc and K', rotated and overwritten columns, commits of both halves, random m_hd_ready."""
    await start(dut, 80000, "random_blocks")
    rng = random.Random(3)
    # Runs of four blocks share a Zc, as blocks of one stream do, so both halves often write together
    sizes = lifting_sizes()
    blocks = [random_block(rng, tag, rng.randrange(2), zc=sizes[(tag // 4 * 3) % len(sizes)]) for tag in range(32)]
    blocks += [random_block(rng, 100, 0, zc=2), random_block(rng, 101, 1, zc=384)]
    blocks += [random_block(rng, 102 + tag, tag % 2, aborted=rng.random() < 0.5) for tag in range(6)]
    traffic = Traffic(dut, rng, blocks, ready_rate=0.6, name="random_blocks")
    await traffic.run(70000)
    done = len(traffic.stream.done)
    dut._log.info("random_blocks: %d shared-column writes, %d cycles with both halves committing",
                  traffic.shared_writes, traffic.double_commits)
    assert done == len(blocks), f"random_blocks: {done} of {len(blocks)} blocks out"
    assert traffic.shared_writes > 0, "random_blocks: no cycle wrote both halves"
    assert traffic.double_commits > 0, "random_blocks: no cycle committed both halves"


@cocotb.test()
async def one_stream_pairs(dut):
    """Both halves fill in lockstep from one stream, commit in one cycle, leave in load order."""
    await start(dut, 40000, "one_stream_pairs")
    rng = random.Random(5)
    stream = Stream(dut, "one_stream_pairs")
    driver = Driver(dut, rng, stream)
    box = [0]
    cocotb.start_soon(collect(dut, stream, box))
    dut.m_hd_ready.value = 1
    tag = 0
    for pair in range(12):
        zc = rng.choice([size for size in (7, 52, 64, 176, 384) if size <= LANES])
        kprime = rng.randrange(max(1, 8 * zc), 10 * zc + 1)
        first_half = pair % 2
        plan = write_plan(rng, -(-kprime // zc), zc)
        aborted = [pair % 5 == 3 and half == first_half for half in (0, 1)]
        blocks = [Block(rng, zc, kprime, tag + half, half, aborted=aborted[half], plan=plan) for half in (0, 1)]
        tag += 2
        for block in blocks:
            block.slot = rng.randrange(2)

        # Load in the pair's order, then write and commit both halves together
        for half in (first_half, 1 - first_half):
            await driver.load(blocks[half])
        await driver.write_all(blocks)
        await driver.commit(blocks)
        await driver.drain()
        await ReadOnly()
        stream.check_slots()
        dut._log.info("one_stream_pairs: pair %d (zc %d, K' %d) left in load order, half %s first%s", pair, zc,
                      kprime, HALF_NAME[first_half], ", one aborted" if any(aborted) else "")
    assert len(stream.done) == 24


@cocotb.test()
async def younger_half_first(dut):
    """The younger code block in the other half finishes first; the stream still follows the load order."""
    await start(dut, 40000, "younger_half_first")
    rng = random.Random(7)
    checks = 0
    for round_index in range(6):
        old_half = round_index % 2
        zc = min(rng.choice((64, 176, 384)), LANES)
        older = random_block(rng, 2 * round_index, old_half, zc=zc)
        if round_index == 5:
            younger = Block(rng, zc, zc, 2 * round_index + 1, 1 - old_half, aborted=True)
        else:
            younger = random_block(rng, 2 * round_index + 1, 1 - old_half, zc=zc)
        box = []

        # The older block may commit only some cycles after the younger one
        def gate(block, cycle, box=box, older=older, younger=younger):
            if block is not older:
                return True
            seen = box[0].commit_cycles.get(younger.tag)
            return seen is not None and cycle > seen + 40

        traffic = Traffic(dut, rng, [older, younger], ready_rate=0.8, write_rate=(0.9, 0.9),
                          name=f"younger_half_first {round_index}", commit_gate=gate, load_rate=1.0)
        box.append(traffic)
        await traffic.run(8000)
        assert len(traffic.stream.done) == 2, f"round {round_index}: blocks did not leave"
        first = traffic.stream.first_beat[older.tag]
        assert first > traffic.commit_cycles[older.tag], f"round {round_index}: a beat left before the older commit"
        assert traffic.commit_cycles[younger.tag] < traffic.commit_cycles[older.tag]
        dut._log.info("younger_half_first: round %d, younger half %s committed %d cycles before the older, "
                      "stream in load order", round_index, HALF_NAME[1 - old_half],
                      traffic.commit_cycles[older.tag] - traffic.commit_cycles[younger.tag])
        checks += 1
    assert checks == 6


@cocotb.test()
async def full_half_behind_older(dut):
    """Both slots of one half hold committed blocks while the other half's older block still decodes."""
    await start(dut, 60000, "full_half_behind_older")
    rng = random.Random(9)
    for round_index in range(4):
        slow_half = round_index % 2
        fast_half = 1 - slow_half
        zc = min(rng.choice((52, 64, 384)), LANES)
        base = 10 * round_index
        older = random_block(rng, base, slow_half, zc=zc, aborted=round_index == 3)
        fast = [random_block(rng, base + 1, fast_half, zc=zc), random_block(rng, base + 2, fast_half, zc=zc)]
        later = [random_block(rng, base + 3 + index, rng.randrange(2), zc=zc) for index in range(3)]
        box = []

        def gate(block, cycle, box=box, older=older, fast=fast):
            if block is not older:
                return True
            traffic = box[0]
            return all(other.tag in traffic.commit_cycles for other in fast) and \
                cycle > max(traffic.commit_cycles[other.tag] for other in fast) + 30

        traffic = Traffic(dut, rng, [older] + fast + later, ready_rate=0.7, write_rate=(0.9, 0.9),
                          name=f"full_half_behind_older {round_index}", commit_gate=gate, load_rate=0.5, overlap=0.0)
        box.append(traffic)
        await traffic.run(20000)
        assert len(traffic.stream.done) == 6, f"round {round_index}: {len(traffic.stream.done)} of 6 blocks out"
        both_full = sum(1 for sample in traffic.slot_samples if (sample >> (2 * fast_half)) & 3 == 0)
        assert both_full > 20, f"round {round_index}: half {HALF_NAME[fast_half]} never held two committed blocks"
        assert traffic.stream.first_beat[older.tag] > traffic.commit_cycles[older.tag]
        for other in fast:
            assert traffic.stream.first_beat[other.tag] > traffic.commit_cycles[older.tag], \
                f"round {round_index}: block {other.tag} left ahead of the older block"
        dut._log.info("full_half_behind_older: round %d, half %s full for %d cycles, older block%s left first",
                      round_index, HALF_NAME[fast_half], both_full, " (aborted)" if older.aborted else "")


@cocotb.test()
async def abort_beats(dut):
    """Aborted blocks of either half leave as one zero beat with m_hd_last, in load order among full blocks."""
    await start(dut, 40000, "abort_beats")
    rng = random.Random(4)
    blocks = []
    for tag in range(16):
        half = rng.randrange(2)
        aborted = tag % 3 != 1
        zc = rng.choice([size for size in (7, 52, 176, 384) if size <= LANES])
        blocks.append(random_block(rng, tag, half, aborted=aborted, zc=zc))
    traffic = Traffic(dut, rng, blocks, ready_rate=0.5, write_rate=0.9, name="abort_beats", load_rate=0.6)
    await traffic.run(30000)
    aborted = sum(block.aborted for block in blocks)
    assert len(traffic.stream.done) == len(blocks)
    dut._log.info("abort_beats: %d aborted and %d full blocks in load order", aborted, len(blocks) - aborted)


@cocotb.test()
async def full_rate(dut):
    """With m_hd_ready high, a block streams one beat per cycle once it starts, from either half."""
    await start(dut, 20000, "full_rate")
    rng = random.Random(6)
    for index, (zc, kprime) in enumerate(((384, 8448), (352, 7744), (72, 1584), (64, 1408), (52, 520))):
        if zc > LANES:
            continue
        block = Block(rng, zc, kprime, zc, index % 2)
        traffic = Traffic(dut, rng, [block], ready_rate=1.0, write_rate=1.0, name=f"full_rate zc {zc}",
                          load_rate=1.0)
        await traffic.run(4000)
        assert len(traffic.stream.done) == 1
        cycles = traffic.stream.beat_cycles
        span = cycles[-1] - cycles[0] + 1
        beats = len(block.words)
        latency = cycles[0] - traffic.commit_cycles[block.tag]
        dut._log.info("full_rate: half %s zc %d K' %d, first beat %d cycles after commit, %d beats in %d cycles",
                      HALF_NAME[block.half], zc, kprime, latency, beats, span)
        if zc >= HD_W:
            assert span == beats, f"full_rate: zc {zc} took {span} cycles for {beats} beats"


@cocotb.test()
async def commit_timing(dut):
    """Commit the second block at every offset from the first, so it meets the first block's last beat."""
    await start(dut, 30000, "commit_timing")
    rng = random.Random(10)
    stream = Stream(dut, "commit_timing")
    driver = Driver(dut, rng, stream)
    box = [0]
    cocotb.start_soon(collect(dut, stream, box))
    dut.m_hd_ready.value = 1
    for delay in range(24):
        first_half = delay % 2
        second_half = first_half if delay % 4 >= 2 else 1 - first_half
        first = Block(rng, 7, rng.randrange(1, 100), 2 * delay, first_half)
        second = Block(rng, 7, rng.randrange(1, 150), 2 * delay + 1, second_half)
        first.slot = delay % 2
        second.slot = 1 - first.slot if second_half == first_half else rng.randrange(2)
        await driver.load(first)
        await driver.load(second)
        await driver.write_all([first])
        await driver.write_all([second])
        await driver.commit([first])
        await driver.idle(delay)
        await driver.commit([second])
        await driver.drain()
        await ReadOnly()
        stream.check_slots()
    assert len(stream.done) == 48
    dut._log.info("commit_timing: 24 offsets over both halves, every stream in load order")


@cocotb.test()
async def reset_mid_drain(dut):
    """Reset while a block drains and the other half fills, then run clean traffic."""
    clk = await start(dut, 40000, "reset_mid_drain")
    rng = random.Random(8)
    blocks = [random_block(rng, tag, tag % 2, zc=min(384, LANES)) for tag in range(4)]
    traffic = Traffic(dut, rng, blocks, ready_rate=0.5, name="reset_mid_drain", load_rate=0.8)
    traffic.total = 1
    await traffic.run(20000)
    for _ in range(rng.randrange(3, 20)):
        await FallingEdge(clk)
    dut._log.info("reset_mid_drain: reset after %d blocks", len(traffic.stream.done))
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
    assert int(dut.slot_free.value) == 15 and not dut.m_hd_valid.value, "slots not free after reset"

    # A load and a write in the first cycle after reset
    fresh = [random_block(rng, 50 + tag, rng.randrange(2)) for tag in range(8)]
    traffic = Traffic(dut, rng, fresh, ready_rate=0.7, name="after reset", load_rate=1.0)
    await traffic.run(20000)
    assert len(traffic.stream.done) == len(fresh)


def _run(lanes, name):
    run(name, "nrv_dec_output", "test_dec_output",
        sources=["rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo.v", "rtl/core/nrv_cyclic_shift.v",
                 "rtl/core/nrv_dec_output.v", "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv",
                 "rtl/sva/nrv_dec_output_sva.sv"],
        parameters={"LANES": lanes}, test_dir=Path(__file__).parent)


def test_dec_output_lanes64():
    _run(64, "dec_io_output_lanes64")
