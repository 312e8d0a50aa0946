"""Decoder core stimulus, monitors and expected values."""
import random
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "scripts"))

from py3gpp.nrLDPCEncode import nrLDPCEncode  # noqa: E402

import gen_schedule  # noqa: E402
from nrv_model import decoder as model_decoder  # noqa: E402
from nrv_model.encode import encode as model_encode  # noqa: E402
from nrv_model.graph import COLUMNS, SYSTEMATIC, set_index, syndrome  # noqa: E402
from nrv_model.params import CBP_FIELDS  # noqa: E402

CBR_ITERS = (4, 0)
CBR_CONVERGED = 5
CBR_ABORTED = 6
CBR_TAG = (22, 7)
ITER_W = 5
TAG_W = 16
HALF_NAMES = "AB"


def pack_cbp(**fields):
    word = 0
    for name, value in fields.items():
        msb, lsb = CBP_FIELDS[name.upper()]
        assert 0 <= value < (1 << (msb - lsb + 1)), name
        word |= value << lsb
    return word


class Block:
    """One code block: transmitted bits, loaded LLRs and parameters."""

    def __init__(self, rng, bg, zc, max_iter=8, et=False, pool=False, cap=None, shift=2, offset=1,
                 flips=0, tag=0, fillers=0, noise=0.0):
        self.bg, self.zc = bg, zc
        self.kprime = SYSTEMATIC[bg] * zc - fillers
        info = rng.integers(0, 2, SYSTEMATIC[bg] * zc).astype(np.uint8)
        info[self.kprime:] = 0
        if bg == 1 or zc > 64:
            tail = nrLDPCEncode(info.reshape(-1, 1).astype(int), bg)[:, 0]
            tail = np.where(tail < 0, 0, tail)
            self.codeword = np.concatenate([info[:2 * zc], tail]).astype(np.uint8)
        else:
            self.codeword = model_encode(info, bg, zc)
        assert not syndrome(self.codeword, bg, zc).any(), "encoder produced a non-codeword"
        length = COLUMNS[bg] * zc
        llr = np.where(self.codeword == 0, 100, -100).astype(np.int64)
        if noise:
            llr = np.clip(llr + rng.normal(0, noise, length).round().astype(np.int64), -127, 127)
        for position in rng.choice(np.arange(2 * zc, length), size=flips, replace=False):
            llr[position] = -llr[position] // 3
        llr[:2 * zc] = 0
        self.filler = np.zeros(length, dtype=bool)
        self.filler[self.kprime:SYSTEMATIC[bg] * zc] = True
        llr[self.filler] = 127
        self.llr = llr
        self.max_iter, self.et, self.pool = max_iter, et, pool
        self.cap = max_iter if cap is None else cap
        self.shift, self.offset, self.tag = shift, offset, tag
        self.half = None
        self.load_end = None
        self.params = pack_cbp(bg2=bg - 1, zc=zc, ils=set_index(zc), kprime=self.kprime, max_iter=max_iter,
                               iter_cap=self.cap, et_en=int(et), pool_en=int(pool), shift=shift,
                               offset=offset, tag=tag)

    def expected(self, extra=0):
        return model_decoder.decode(self.llr, self.filler, self.bg, self.zc, self.kprime, self.max_iter,
                                    self.shift, self.offset, et_en=self.et, extra=extra)


def half_field(word, half, width):
    return (word >> (width * half)) & ((1 << width) - 1)


class CoreEnv:
    """Drives the load and pool ports of both halves and collects hard decisions, done pulses and writes."""

    def __init__(self, dut, clk, rng, load_gap=0.0, hd_ready=1.0):
        self.dut, self.clk, self.rng = dut, clk, rng
        self.load_gap, self.hd_ready = load_gap, hd_ready
        self.results, self.done = [], []
        self.grant_plan = {}
        self.granted = {}
        self.pool_requests = []
        self.cycle = 0
        self.writes = []
        self.record_writes = False
        self.loaded = []
        self.free = (0, 0)
        self.pool_ready = [1, 1]
        dut.s_load_valid.value = 0
        dut.s_load_half.value = 0
        dut.s_load_params.value = 0
        dut.s_load_llr.value = 0
        dut.s_load_filler.value = 0
        dut.s_load_last.value = 0
        dut.abort_valid.value = 0
        dut.abort_ring.value = 0
        dut.offset_adj_bg1.value = 0
        dut.offset_adj_bg2.value = 0
        dut.min1_corr_en.value = 3
        dut.pool_req_ready.value = 0
        dut.pool_grant_valid.value = 0
        dut.pool_grant.value = 0
        dut.m_hd_ready.value = 0

    def start(self):
        cocotb.start_soon(self._monitor())
        for half in (0, 1):
            cocotb.start_soon(self._pool(half))

    async def choose_half(self):
        """Wait for a half whose load_free bit is set; prefer one with a free hard-decision slot, then half A."""
        while True:
            await ReadOnly()
            load_free, hd_free = self.free
            free = [h for h in (0, 1) if (load_free >> h) & 1]
            with_slot = [h for h in free if (hd_free >> h) & 1]
            await RisingEdge(self.clk)
            if free:
                return (with_slot or free)[0]

    async def load(self, block):
        """Send one code block, 64 LLRs a beat, with random gaps, into the half that the dispatch rule picks."""
        dut = self.dut
        block.half = await self.choose_half()
        dut.s_load_half.value = block.half
        length = len(block.llr)
        beats = (length + 63) // 64
        for beat in range(beats):
            llr_word, filler_word = 0, 0
            for i in range(64):
                position = beat * 64 + i
                if position < length:
                    llr_word |= (int(block.llr[position]) & 0xFF) << (8 * i)
                    filler_word |= int(block.filler[position]) << i
            while self.load_gap and self.rng.random() < self.load_gap:
                dut.s_load_valid.value = 0
                await RisingEdge(self.clk)
            dut.s_load_valid.value = 1
            dut.s_load_params.value = block.params
            dut.s_load_llr.value = llr_word
            dut.s_load_filler.value = filler_word
            dut.s_load_last.value = int(beat == beats - 1)
            while True:
                await ReadOnly()
                accepted = bool(dut.s_load_ready.value)
                await RisingEdge(self.clk)
                if accepted:
                    break
        dut.s_load_valid.value = 0
        dut.s_load_last.value = 0
        block.load_end = self.cycle - 1
        self.loaded.append(block)

    async def _monitor(self):
        dut = self.dut
        words = []
        sched = dut.u_sched
        while True:
            dut.m_hd_ready.value = int(self.rng.random() < self.hd_ready)
            await ReadOnly()
            if not int(dut.rst_n.value):
                words = []
            self.free = (int(dut.load_free.value), int(dut.hd_free.value))
            if self.record_writes and int(sched.wb_valid.value) and int(sched.wb_half_en.value):
                enables, iterations = int(sched.wb_half_en.value), int(sched.wb_iter.value)
                slots = int(sched.wb_hslot.value)
                self.writes.append((self.cycle, enables, int(sched.wb_col.value),
                                    tuple(half_field(iterations, h, ITER_W) for h in (0, 1)),
                                    tuple((slots >> h) & 1 for h in (0, 1))))
            done = int(dut.done_valid.value)
            for half in (0, 1):
                if (done >> half) & 1:
                    self.done.append({"cycle": self.cycle, "half": half,
                                      "tag": half_field(int(dut.done_tag.value), half, TAG_W),
                                      "iters": half_field(int(dut.done_iters.value), half, ITER_W),
                                      "converged": bool((int(dut.done_converged.value) >> half) & 1)})
                    dut._log.info("core: code block tag %d done in half %s at cycle %d, %d iterations, "
                                  "converged %d", self.done[-1]["tag"], HALF_NAMES[half], self.cycle,
                                  self.done[-1]["iters"], self.done[-1]["converged"])
            if int(dut.m_hd_valid.value) and int(dut.m_hd_ready.value):
                words.append(int(dut.m_hd_data.value))
                if int(dut.m_hd_last.value):
                    self.results.append((int(dut.m_hd_result.value), words, int(dut.m_hd_half.value)))
                    words = []
            await RisingEdge(self.clk)
            self.cycle += 1

    def set_pool_ready(self, half, value):
        self.pool_ready[half] = value
        self.dut.pool_req_ready.value = self.pool_ready[0] | self.pool_ready[1] << 1

    async def _pool(self, half):
        """Answer each request of one half with one grant a few cycles later."""
        dut = self.dut
        while True:
            self.set_pool_ready(half, 1)
            await ReadOnly()
            if (int(dut.pool_req_valid.value) >> half) & 1:
                tag = half_field(int(dut.pool_req_tag.value), half, TAG_W)
                iters = half_field(int(dut.pool_req_iters.value), half, ITER_W)
                self.pool_requests.append((tag, iters))
                plan = self.grant_plan.get(tag, [])
                grant = plan.pop(0) if plan else 0
                self.granted[tag] = self.granted.get(tag, 0) + grant
                dut._log.info("pool: tag %d of half %s asks after %d iterations, grant %d", tag, HALF_NAMES[half],
                              iters, grant)
                await RisingEdge(self.clk)
                self.set_pool_ready(half, 0)
                for _ in range(self.rng.randrange(0, 4)):
                    await RisingEdge(self.clk)
                self.grant(half, 1, grant)
                await RisingEdge(self.clk)
                self.grant(half, 0, 0)
                continue
            await RisingEdge(self.clk)

    def grant(self, half, valid, grant):
        mask = 1 << half
        valid_word = int(self.dut.pool_grant_valid.value) & ~mask | (valid << half)
        grant_word = int(self.dut.pool_grant.value) & ~mask | (grant << half)
        self.dut.pool_grant_valid.value = valid_word
        self.dut.pool_grant.value = grant_word

    def block_writes(self, block):
        """Cycles and own iterations of the enabled writes of a block in its half.

        The block's first write is the half's first write of an own iteration 1 after its load, and it owns the
        later writes of its half on the same hard-decision slot up to its done pulse. The half's block before it
        writes on the other slot, and a later block takes that slot only after this one's results have left.
        """
        half = block.half
        own = next(d["cycle"] for d in self.done if d["half"] == half and d["tag"] == block.tag
                   and d["cycle"] > block.load_end)
        mine = [(cycle, iterations[half], slots[half]) for cycle, enables, _, iterations, slots in self.writes
                if block.load_end < cycle <= own and (enables >> half) & 1]
        first = next(i for i, (_, iteration, _) in enumerate(mine) if iteration == 1)
        slot = mine[first][2]
        return [(cycle, iteration) for cycle, iteration, used in mine[first:] if used == slot]

    async def wait_results(self, count, limit):
        for _ in range(limit):
            if len(self.results) >= count:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"only {len(self.results)} of {count} code blocks came back")


def unpack_hd(words, count):
    """Bits of the hard-decision stream in bit-stream order."""
    bits = []
    for word in words:
        for i in range(64):
            bits.append((word >> (8 * (i // 8) + 7 - (i % 8))) & 1)
    return np.array(bits[:count], dtype=np.uint8)


def field(word, bits):
    msb, lsb = bits
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def check_result(log, block, result, expect_model=True, extra=0):
    """Compare one returned code block with the transmitted bits and the reference model."""
    word, words, half = result
    assert field(word, CBR_TAG) == block.tag, f"tag {field(word, CBR_TAG)} != {block.tag}"
    assert half == block.half, f"tag {block.tag}: m_hd_half {half}, loaded into half {block.half}"
    assert not (word >> CBR_ABORTED) & 1, "unexpected aborted flag"
    assert len(words) == (block.kprime + 63) // 64, f"{len(words)} hard-decision beats"
    hard = unpack_hd(words, block.kprime)
    iters = field(word, CBR_ITERS)
    converged = bool((word >> CBR_CONVERGED) & 1)
    if expect_model:
        ref = block.expected(extra)
        assert np.array_equal(hard, ref["hard"]), \
            f"tag {block.tag}: {np.count_nonzero(hard != ref['hard'])} bits differ from the model"
        assert iters == ref["iterations"], f"tag {block.tag}: {iters} iterations, model {ref['iterations']}"
        assert converged == ref["converged"], f"tag {block.tag}: converged {converged}, model {ref['converged']}"
    log.info("check: tag %d, BG%d Zc %d, half %s, %d iterations, converged %d, %d bit errors against the codeword",
             block.tag, block.bg, block.zc, HALF_NAMES[half], iters, converged,
             np.count_nonzero(hard != block.codeword[:block.kprime]))
    return hard, iters, converged


def predicted(bg, iterations=8):
    """Write cycles and iteration starts of one stream that the schedule generator predicts."""
    sched = gen_schedule.load_rom()[bg]
    _, writes, starts, _ = gen_schedule.simulate(sched, iterations, 1)
    return writes, starts, sched


def compare_stream(log, bg, cycles, label):
    """Every write of a stream that never paused lands on the generator's cycle, relative to the first."""
    sched = gen_schedule.load_rom()[bg]
    edges = sum(len(r) for r in sched.rows)
    assert cycles and len(cycles) % edges == 0, f"{label}: {len(cycles)} writes, not whole iterations of {edges}"
    iterations = len(cycles) // edges
    writes, _, _ = predicted(bg, iterations)
    measured = [c - cycles[0] for c in cycles]
    expected = [w - writes[0] for w in writes]
    mismatch = [i for i, (m, p) in enumerate(zip(measured, expected)) if m != p]
    assert not mismatch, (f"{label}: write {mismatch[0]} (iteration {mismatch[0] // edges + 1}) at cycle "
                          f"{measured[mismatch[0]]}, generator {expected[mismatch[0]]}")
    log.info("%s: all %d writes of %d stream iterations on the generator's cycles", label, len(cycles), iterations)
    return iterations
