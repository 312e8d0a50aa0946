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
        self.params = pack_cbp(bg2=bg - 1, zc=zc, ils=set_index(zc), kprime=self.kprime, max_iter=max_iter,
                               iter_cap=self.cap, et_en=int(et), pool_en=int(pool), shift=shift,
                               offset=offset, tag=tag)

    def expected(self, extra=0):
        return model_decoder.decode(self.llr, self.filler, self.bg, self.zc, self.kprime, self.max_iter,
                                    self.shift, self.offset, et_en=self.et, extra=extra)


class CoreEnv:
    """Drives the load and pool ports and collects hard decisions and done pulses."""

    def __init__(self, dut, clk, rng, load_gap=0.0, hd_ready=1.0):
        self.dut, self.clk, self.rng = dut, clk, rng
        self.load_gap, self.hd_ready = load_gap, hd_ready
        self.results, self.done = [], []
        self.grant_plan = {}
        self.granted = {}
        self.pool_requests = []
        self.cycle = 0
        self.fires = []
        self.record_fires = False
        dut.s_load_valid.value = 0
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
        cocotb.start_soon(self._pool())

    async def load(self, block):
        """Send one code block, 64 LLRs a beat, with random gaps."""
        dut = self.dut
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

    async def _monitor(self):
        dut = self.dut
        words = []
        sched = dut.u_sched
        while True:
            dut.m_hd_ready.value = int(self.rng.random() < self.hd_ready)
            await ReadOnly()
            if not int(dut.rst_n.value):
                words = []
            if self.record_fires and int(sched.r0_fire.value):
                self.fires.append((self.cycle, int(sched.u_issue.r0_index.value), int(sched.eff_iter.value)))
            if int(dut.done_valid.value):
                self.done.append({"cycle": self.cycle, "tag": int(dut.done_tag.value),
                                  "iters": int(dut.done_iters.value),
                                  "converged": bool(int(dut.done_converged.value))})
                dut._log.info("core: code block tag %d done at cycle %d, %d iterations, converged %d",
                              self.done[-1]["tag"], self.cycle, self.done[-1]["iters"],
                              self.done[-1]["converged"])
            if int(dut.m_hd_valid.value) and int(dut.m_hd_ready.value):
                words.append(int(dut.m_hd_data.value))
                if int(dut.m_hd_last.value):
                    self.results.append((int(dut.m_hd_result.value), words))
                    words = []
            await RisingEdge(self.clk)
            self.cycle += 1

    async def _pool(self):
        dut = self.dut
        while True:
            dut.pool_req_ready.value = 1
            dut.pool_grant_valid.value = 0
            await ReadOnly()
            if int(dut.pool_req_valid.value):
                tag = int(dut.pool_req_tag.value)
                self.pool_requests.append((tag, int(dut.pool_req_iters.value)))
                plan = self.grant_plan.get(tag, [])
                grant = plan.pop(0) if plan else 0
                self.granted[tag] = self.granted.get(tag, 0) + grant
                dut._log.info("pool: tag %d asks after %d iterations, grant %d", tag,
                              int(dut.pool_req_iters.value), grant)
                await RisingEdge(self.clk)
                dut.pool_req_ready.value = 0
                for _ in range(self.rng.randrange(0, 4)):
                    await RisingEdge(self.clk)
                dut.pool_grant_valid.value = 1
                dut.pool_grant.value = grant
                await RisingEdge(self.clk)
                continue
            await RisingEdge(self.clk)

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
    word, words = result
    assert field(word, CBR_TAG) == block.tag, f"tag {field(word, CBR_TAG)} != {block.tag}"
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
    log.info("check: tag %d, BG%d Zc %d, %d iterations, converged %d, %d bit errors against the codeword",
             block.tag, block.bg, block.zc, iters, converged,
             np.count_nonzero(hard != block.codeword[:block.kprime]))
    return hard, iters, converged


def predicted(bg, iterations=8, blocks=3):
    """Read issue cycles and commit cycles that the schedule generator predicts."""
    sched = gen_schedule.load_rom()[bg]
    reads, _, starts, ends = gen_schedule.simulate(sched, iterations, blocks)
    commits = [w + gen_schedule.FINISH_AFTER_LAST_WRITE for _, w in ends]
    return reads, starts, commits, sched
