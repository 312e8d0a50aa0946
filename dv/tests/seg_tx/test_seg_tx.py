"""Transmit segmentation tests against py3gpp."""
import random
import re
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import ROOT, run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

KCB = {1: 8448, 2: 3840}


def tbp_fields():
    text = (ROOT / "rtl" / "common" / "nrv_defs.vh").read_text()
    return {name: (int(high), int(low or high))
            for name, high, low in re.findall(r"`define NRV_TBP_(\w+) (\d+)(?::(\d+))?\s*$", text, re.M)}


TBP = tbp_fields()


def pack_tbp(**values):
    word = 0
    for name, value in values.items():
        high, low = TBP[name]
        assert 0 <= value < (1 << (high - low + 1)), f"{name}={value} does not fit"
        word |= value << low
    return word


class Job:
    """One TB with its parameter word and expected code-block words from py3gpp."""

    def __init__(self, bg, a, rng):
        self.bg, self.a = bg, a
        self.data = bytes(rng.getrandbits(8) for _ in range(a // 8))
        crc_name = "24A" if a > 3824 else "16"
        info = getCBSInfo(a + (24 if a > 3824 else 16), bg)
        self.c, self.k, self.f = int(info["C"]), int(info["K"]), int(info["F"])
        self.kprime = self.k - self.f
        self.tbp = pack_tbp(BG2=int(bg == 2), ZC=int(info["Zc"]), C=self.c, KPRIME=self.kprime, K=self.k,
                            F=self.f, CRC24A=int(a > 3824), LCB=int(self.c > 1), A=a)
        bits = np.unpackbits(np.frombuffer(self.data, dtype=np.uint8)).astype(int)
        blocks = nrCodeBlockSegmentLDPC(nrCRCEncode(bits, crc_name)[:, 0], bg)
        blocks[blocks < 0] = 0
        self.words = []
        per_block = (self.k + 63) // 64
        for r in range(self.c):
            padded = np.zeros(per_block * 64, dtype=np.uint8)
            padded[:self.k] = blocks[:, r]
            raw = np.packbits(padded).tobytes()
            for w in range(per_block):
                last = w == per_block - 1
                self.words.append((int.from_bytes(raw[8 * w:8 * w + 8], "little"), last,
                                   last and r == self.c - 1))

    def beats(self):
        chunks = [self.data[i:i + 64] for i in range(0, len(self.data), 64)]
        return [(int.from_bytes(chunk, "little"), i == len(chunks) - 1) for i, chunk in enumerate(chunks)]

    def __repr__(self):
        return f"TB(BG{self.bg}, A={self.a}, C={self.c}, K'={self.kprime}, K={self.k})"


def legal_a(bg, c, rng):
    """A TB size that splits into C byte-aligned code blocks."""
    unit = KCB[bg] - 24
    while True:
        if c == 1:
            a = 8 * rng.randint(3, (KCB[bg] - 24) // 8)
        else:
            per_block = 8 * rng.randint(((c - 1) * unit) // c // 8 + 1, unit // 8)
            a = c * per_block - 24
        b = a + (24 if a > 3824 else 16)
        info = getCBSInfo(b, bg)
        if int(info["C"]) == c and (c == 1 or b % (8 * c) == 0):
            return a


class Bench:
    """Job and TB drivers with random gaps, and an output monitor with random backpressure."""

    def __init__(self, dut, clk, rng, valid_rate=0.8, ready_rate=0.7):
        self.dut, self.clk, self.rng = dut, clk, rng
        self.valid_rate, self.ready_rate = valid_rate, ready_rate
        self.received = []
        self.tasks = []

    def idle(self):
        dut = self.dut
        dut.s_job_valid.value = 0
        dut.s_job_tbp.value = 0
        dut.s_tb_valid.value = 0
        dut.s_tb_data.value = 0
        dut.s_tb_last.value = 0
        dut.m_bits_ready.value = 0

    async def drive_jobs(self, jobs):
        dut = self.dut
        for job in jobs:
            while self.rng.random() > self.valid_rate:
                await RisingEdge(self.clk)
            dut.s_job_tbp.value = job.tbp
            dut.s_job_valid.value = 1
            await ReadOnly()
            while not dut.s_job_ready.value:
                await RisingEdge(self.clk)
                await ReadOnly()
            await RisingEdge(self.clk)
            dut.s_job_valid.value = 0

    async def drive_beats(self, jobs):
        dut = self.dut
        for job in jobs:
            for data, last in job.beats():
                while self.rng.random() > self.valid_rate:
                    await RisingEdge(self.clk)
                dut.s_tb_data.value = data
                dut.s_tb_last.value = int(last)
                dut.s_tb_valid.value = 1
                await ReadOnly()
                while not dut.s_tb_ready.value:
                    await RisingEdge(self.clk)
                    await ReadOnly()
                await RisingEdge(self.clk)
                dut.s_tb_valid.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            dut.m_bits_ready.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if dut.m_bits_valid.value and dut.m_bits_ready.value:
                self.received.append((int(dut.m_bits_data.value), bool(dut.m_bits_last.value),
                                      bool(dut.m_bits_tb_last.value)))
            await RisingEdge(self.clk)

    def start(self, jobs):
        self.tasks = [cocotb.start_soon(self.drive_jobs(jobs)), cocotb.start_soon(self.drive_beats(jobs)),
                      cocotb.start_soon(self.monitor())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.idle()

    async def wait_words(self, count, limit):
        for _ in range(limit):
            if len(self.received) >= count:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"only {len(self.received)} of {count} words after {limit} cycles")


def check_jobs(dut, jobs, received):
    position = 0
    for number, job in enumerate(jobs):
        for index, want in enumerate(job.words):
            got = received[position]
            assert got == want, (f"{job} word {index}: got {got[0]:016x} last {got[1]} tb_last {got[2]}, "
                                 f"expected {want[0]:016x} last {want[1]} tb_last {want[2]}")
            position += 1
        if number % 10 == 9 or number == len(jobs) - 1:
            dut._log.info("checked %d TBs", number + 1)
    assert position == len(received), f"{len(received) - position} extra words"


async def start(dut, seed):
    clk = start_clock(dut)
    rng = random.Random(seed)
    bench = Bench(dut, clk, rng)
    bench.idle()
    await reset(dut, clk)
    return clk, rng, bench


@cocotb.test()
async def seg_tx_random_tbs(dut):
    """Random TBs with C = 1 and C > 1 on both graphs, random valid and ready on every port."""
    clk, rng, bench = await start(dut, 31)
    start_watchdog(clk, 400000, "seg_tx_random_tbs")
    jobs = [Job(1, 24, rng), Job(2, 24, rng), Job(2, 3824, rng), Job(1, 3832, rng)]
    for _ in range(16):
        bg = rng.choice((1, 2))
        jobs.append(Job(bg, legal_a(bg, 1, rng), rng))
    for c in (2, 3, 5, 8):
        for bg in (1, 2):
            jobs.append(Job(bg, legal_a(bg, c, rng), rng))

    # Keep the largest TB on graph 2, the py3gpp reference takes about a second per 60 kbit
    jobs.append(Job(1, legal_a(1, 16, rng), rng))
    jobs.append(Job(2, legal_a(2, 64, rng), rng))
    dut._log.info("random TBs: %d jobs, %d words expected", len(jobs), sum(len(j.words) for j in jobs))
    bench.start(jobs)
    await bench.wait_words(sum(len(j.words) for j in jobs), 380000)
    bench.stop()
    check_jobs(dut, jobs, bench.received)


@cocotb.test()
async def seg_tx_every_cut(dut):
    """Small TBs whose code-block cuts and CRC spills fall at every byte offset of a word."""
    clk, rng, bench = await start(dut, 32)
    start_watchdog(clk, 400000, "seg_tx_every_cut")
    jobs = []
    offsets = set()
    while len(offsets) < 8 or len(jobs) < 24:
        bg = rng.choice((1, 2))
        job = Job(bg, legal_a(bg, rng.choice((2, 3, 4)), rng), rng)
        offset = ((job.kprime - 24) // 8) % 8
        if offset not in offsets or rng.random() < 0.2:
            offsets.add(offset)
            jobs.append(job)
    dut._log.info("cuts: %d jobs covering payload offsets %s", len(jobs), sorted(offsets))
    bench.start(jobs)
    await bench.wait_words(sum(len(j.words) for j in jobs), 380000)
    bench.stop()
    check_jobs(dut, jobs, bench.received)


@cocotb.test()
async def seg_tx_reset_mid_tb(dut):
    """Reset in the middle of a multi-block TB, then new TBs from the first cycle after reset."""
    clk, rng, bench = await start(dut, 33)
    start_watchdog(clk, 200000, "seg_tx_reset_mid_tb")
    first = [Job(1, legal_a(1, 3, rng), rng)]
    bench.start(first)
    await bench.wait_words(len(first[0].words) // 2, 20000)
    dut.rst_n.value = 0
    bench.stop()
    await ClockCycles(clk, 2)
    await ReadOnly()
    assert not dut.m_bits_valid.value and not dut.s_tb_ready.value and not dut.s_job_ready.value
    await RisingEdge(clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert not dut.s_job_ready.value, "job taken in the cycle reset is released"
    await RisingEdge(clk)
    await ReadOnly()
    assert dut.s_job_ready.value, "not ready in the first cycle after reset"
    await FallingEdge(clk)
    dut._log.info("reset after %d of %d words", len(bench.received), len(first[0].words))

    # Offer the next jobs within the first cycle after reset
    bench.received = []
    jobs = [Job(2, legal_a(2, 2, rng), rng), Job(1, 200, rng)]
    bench.valid_rate = 1.0
    bench.start(jobs)
    await ReadOnly()
    assert dut.s_job_valid.value and dut.s_job_ready.value, "first job not offered after reset"
    await bench.wait_words(sum(len(j.words) for j in jobs), 100000)
    bench.stop()
    check_jobs(dut, jobs, bench.received)


@cocotb.test()
async def seg_tx_throughput(dut):
    """Words per cycle with no backpressure on a large multi-block TB."""
    clk, rng, bench = await start(dut, 34)
    start_watchdog(clk, 100000, "seg_tx_throughput")
    jobs = [Job(1, legal_a(1, 6, rng), rng)]
    bench.valid_rate, bench.ready_rate = 1.0, 1.0
    bench.start(jobs)
    cycles = 0
    while not bench.received:
        await RisingEdge(clk)
    while len(bench.received) < len(jobs[0].words):
        await RisingEdge(clk)
        cycles += 1
    bench.stop()
    check_jobs(dut, jobs, bench.received)
    words = len(jobs[0].words)
    dut._log.info("throughput: %d words in %d cycles from the first word, %.3f words per cycle, C=%d",
                  words, cycles + 1, words / (cycles + 1), jobs[0].c)
    assert words / (cycles + 1) > 0.95, "below one word a cycle in steady state"


def test_seg_tx():
    run("seg_tx", "nrv_seg_tx", "test_seg_tx",
        sources=["rtl/tx/nrv_crc.v", "rtl/tx/nrv_seg_tx.v", "rtl/sva/nrv_hs_checker.sv",
                 "rtl/sva/nrv_seg_tx_sva.sv"],
        test_dir=Path(__file__).parent)
