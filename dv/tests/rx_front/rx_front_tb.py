"""Testbench for the receive front end: drivers, HARQ memory model and checks."""
import random
from collections import deque

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge
from nrv_model import harq, params, raterecover
from py3gpp.nrRateRecoverLDPC import _rateRecover, nrRateRecoverLDPC

MEMORY_BYTES = 1 << 21
BEAT = 64
MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
FORMAT_NAMES = {harq.FMT_8: "8-bit", harq.FMT_5: "5-bit", harq.FMT_4: "4-bit"}


def pack_bytes(values):
    return int.from_bytes(bytes(np.asarray(values, dtype=np.int64).astype(np.uint8).tobytes()), "little")


def unpack_bytes(value, count=BEAT):
    return np.frombuffer(int(value).to_bytes(count, "little"), dtype=np.int8).astype(np.int64)


def make_tag(ring, job, index):
    return (ring << 13) | ((job & 0x7F) << 6) | index


def py3gpp_sums(soft, tbp):
    """Repetition sums from py3gpp's rate recovery, before any saturation."""
    e = len(soft)
    qm = tbp["QM"]
    values = raterecover.soft_bits(soft).astype(float)
    # Deinterleave as TS 38.212 clause 5.4.2.2 writes it, then recover with Qm = 1
    rows = values.reshape(e // qm, qm).T.reshape(-1)
    zc = tbp["ZC"]
    info = {"K": tbp["K"], "Zc": zc, "F": tbp["F"], "N": tbp["N"]}
    selected = tbp["NCB"] - tbp["F"]
    # py3gpp fails on a whole number of passes over the buffer, so a zero is appended
    if e > selected and e % selected == 0:
        rows = np.append(rows, 0.0)
    out = _rateRecover(rows, info, tbp["K0"], tbp["NCB"], 1)[:tbp["NCB"]]
    start, stop = tbp["KPRIME"] - 2 * zc, tbp["K"] - 2 * zc
    out[start:stop] = 0
    return out.astype(np.int64)


def py3gpp_tb_sums(desc, tbp, soft):
    """Repetition sums of every code block from py3gpp's nrRateRecoverLDPC, where it applies.

    It has no limited buffer, picks the graph from the code rate (0.2 gives BG2, 0.9 gives BG1
    above A = 292) and fails on a whole number of passes over the buffer, so other TBs get None.
    """
    rate = 0.2 if tbp["BG2"] else 0.9
    selected = tbp["NCB"] - tbp["F"]
    if desc["lbrm_en"] or (not tbp["BG2"] and tbp["A"] <= 292):
        return None
    if any(e > selected and e % selected == 0 for e in tbp["e"]):
        return None
    values = raterecover.soft_bits(soft).astype(float)
    out = nrRateRecoverLDPC(values, tbp["A"], rate, tbp["RV"], MODULATIONS[tbp["QM"]], tbp["NL"])
    start, stop = tbp["KPRIME"] - 2 * tbp["ZC"], tbp["K"] - 2 * tbp["ZC"]
    sums = []
    for r in range(tbp["C"]):
        column = out[:tbp["NCB"], r].copy()
        column[start:stop] = 0
        sums.append(column.astype(np.int64))
    return sums


class CodeBlock:
    """One command and everything expected from it."""

    def __init__(self, tbp, cbp, soft, e, last_cb, harq_addr, new_data, harq_en, drop, tag):
        self.tbp = tbp
        self.fmt = tbp["HARQ_FMT"]
        self.harq_bytes = tbp["HARQ_BYTES"]
        self.stride = params.harq_stride(tbp["NCB"], self.fmt)
        self.cbp = cbp
        self.soft = soft
        self.e = e
        self.last_cb = last_cb
        self.harq_addr = harq_addr
        self.new_data = new_data
        self.harq_en = harq_en
        self.drop = drop
        self.tag = tag
        self.aborted = False
        self.fetch_err = 0
        self.wr_err = 0
        self.reference = None


class RxFrontEnv:
    """Drives every port of nrv_rx_front once a cycle and records what leaves it."""

    def __init__(self, dut, clk, seed, pressure=0.3, latency=(4, 40)):
        self.dut = dut
        self.clk = clk
        self.rng = random.Random(seed)
        self.pressure = pressure
        self.latency = latency
        # Fill memory with a pattern, so that a byte written past a buffer shows
        self.memory = np.random.default_rng(seed).integers(0, 256, MEMORY_BYTES).astype(np.uint8)
        self.expected_memory = self.memory.copy()
        self.undefined = np.zeros(MEMORY_BYTES, dtype=bool)
        # HARQ buffer address to AXI error code (2 SLVERR, 3 DECERR), or to (code, beat) to corrupt that beat
        self.rd_error_addrs = {}
        self.wr_error_addrs = {}
        self.cycle = 0
        self.abort_at = {}
        self.public_checks = 0
        self.probe = None
        self.clear()

    def clear(self):
        """Forget all traffic, as after a reset of the block and its peers."""
        self.cmds = deque()
        self.beats = deque()
        self.blocks = []
        self.rd_pending = deque()
        self.rd_beats = deque()
        self.wr_requests = deque()
        self.wr_current = None
        self.wr_resps = deque()
        self.loads = []
        self.load_current = []
        self.statuses = []
        self.fetches = []
        self.writes = []
        self.load_first = {}
        self.load_last = {}
        self.accepted = {}
        self.wr_outstanding = deque()
        self.rd_beat_count = {}
        self.wr_beat_count = {}
        self.fetches_checked = 0
        self.writes_checked = 0

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------

    def submit_tb(self, desc, soft, job=0, ring=0, harq_base=0, drop=()):
        """Queue the commands and soft bits of one TB and work out the expected results."""
        tbp = params.derive(desc)
        assert not tbp["ERR"], tbp["error"]
        cbp_fields = {"BG2": tbp["BG2"], "ZC": tbp["ZC"], "ILS": tbp["ILS"], "KPRIME": tbp["KPRIME"],
                      "MAX_ITER": 8}
        stride = params.harq_stride(tbp["NCB"], tbp["HARQ_FMT"])
        references = py3gpp_tb_sums(desc, tbp, soft)
        start = 0
        for r in range(tbp["C"]):
            e = tbp["e"][r]
            tag = make_tag(ring, job, r)
            cbp = params.pack_cbp(dict(cbp_fields, TAG=tag, SKIP_THR=tag % 31 + 1))
            block = CodeBlock(tbp, cbp, soft[start:start + e], e, r == tbp["C"] - 1, harq_base + r * stride,
                              bool(desc["new_data"]), bool(desc["harq_en"]), r in drop, tag)
            start += e
            block.reference = None if references is None else references[r]
            block.fetch_err = self.read_error(block.harq_addr)[0] if block.harq_en and not block.new_data else 0
            block.wr_err = self.wr_error_addrs.get(block.harq_addr, 0) if block.harq_en else 0
            self.cmds.append(block)
            self.blocks.append(block)
        assert start == len(soft)
        data = np.concatenate([soft, np.array([self.rng.randrange(256) for _ in range(-len(soft) % BEAT)],
                                               dtype=np.uint8)])
        for offset in range(0, len(data), BEAT):
            self.beats.append(pack_bytes(data[offset:offset + BEAT]))
        return tbp

    def read_error(self, addr):
        """Response code and corrupted beat of a fetch at addr; the beat is None for the last one."""
        error = self.rd_error_addrs.get(addr, 0)
        return error if isinstance(error, tuple) else (error, None)

    def plant(self, addr, data):
        """Put a buffer into memory as software would, ahead of a fetch."""
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        self.memory[addr:addr + len(data)] = data
        self.expected_memory[addr:addr + len(data)] = data
        self.undefined[addr:addr + len(data)] = False

    def expect(self, block):
        """Expected combined buffer of a code block, from the model and checked against py3gpp."""
        tbp = block.tbp
        sums = raterecover.recover(block.soft, tbp)
        reference = py3gpp_sums(block.soft, tbp)
        assert np.array_equal(sums, reference), "model and py3gpp disagree on the repetition sums"
        if block.reference is not None:
            assert np.array_equal(sums, block.reference), "model and py3gpp nrRateRecoverLDPC disagree"
            self.public_checks += 1
        held = None
        if block.harq_en and not block.new_data:
            stored = self.expected_memory[block.harq_addr:block.harq_addr + block.harq_bytes]
            held = harq.load(stored, tbp["NCB"], block.fmt)
        return raterecover.combine(sums, tbp, held)

    # ------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------

    def drive_idle(self):
        dut = self.dut
        dut.s_cmd_valid.value = 0
        dut.s_soft_valid.value = 0
        dut.abort_valid.value = 0
        dut.abort_ring.value = 0
        dut.m_harq_rd_req_ready.value = 0
        dut.m_harq_rd_valid.value = 0
        dut.m_harq_rd_last.value = 0
        dut.m_harq_rd_resp.value = 0
        dut.m_harq_wr_req_ready.value = 0
        dut.m_harq_wr_ready.value = 0
        dut.m_harq_wr_resp_valid.value = 0
        dut.m_harq_wr_resp_code.value = 0
        dut.m_load_ready.value = 0
        dut.m_status_ready.value = 0
        for name in ("s_cmd_tbp", "s_cmd_cbp", "s_cmd_e", "s_cmd_last_cb", "s_cmd_harq_addr", "s_cmd_new_data",
                     "s_cmd_harq_en", "s_cmd_drop", "s_cmd_aborted", "s_soft_data", "m_harq_rd_data"):
            getattr(dut, name).value = 0

    def _go(self):
        return self.rng.random() >= self.pressure

    async def step(self):
        """Drive one cycle, then record the transfers of the coming clock edge."""
        dut = self.dut
        rng = self.rng
        now = self.cycle

        # Abort pulses
        if now in self.abort_at:
            dut.abort_valid.value = 1
            dut.abort_ring.value = self.abort_at[now]
        else:
            dut.abort_valid.value = 0

        # Commands
        cmd_valid = bool(self.cmds) and (self._go() or dut.s_cmd_valid.value == 1)
        if cmd_valid:
            block = self.cmds[0]
            dut.s_cmd_tbp.value = params.pack(block.tbp)
            dut.s_cmd_cbp.value = block.cbp
            dut.s_cmd_e.value = block.e
            dut.s_cmd_last_cb.value = int(block.last_cb)
            dut.s_cmd_harq_addr.value = block.harq_addr
            dut.s_cmd_new_data.value = int(block.new_data)
            dut.s_cmd_harq_en.value = int(block.harq_en)
            dut.s_cmd_drop.value = int(block.drop)
        dut.s_cmd_valid.value = int(cmd_valid)

        # Soft bits
        soft_valid = bool(self.beats) and (self._go() or dut.s_soft_valid.value == 1)
        if soft_valid:
            dut.s_soft_data.value = self.beats[0]
        dut.s_soft_valid.value = int(soft_valid)

        # HARQ fetch: requests, then data after a random latency
        dut.m_harq_rd_req_ready.value = int(self._go())
        rd_valid = bool(self.rd_beats) and self.rd_beats[0][0] <= now and (
            self._go() or dut.m_harq_rd_valid.value == 1)
        if rd_valid:
            _, data, last, err, _ = self.rd_beats[0]
            dut.m_harq_rd_data.value = data
            dut.m_harq_rd_last.value = int(last)
            dut.m_harq_rd_resp.value = err
        dut.m_harq_rd_valid.value = int(rd_valid)

        # HARQ write-back: requests, data and responses
        dut.m_harq_wr_req_ready.value = int(self._go())
        dut.m_harq_wr_ready.value = int(self.wr_current is not None and self._go())
        resp_valid = bool(self.wr_resps) and self.wr_resps[0][0] <= now and (
            self._go() or dut.m_harq_wr_resp_valid.value == 1)
        if resp_valid:
            dut.m_harq_wr_resp_code.value = self.wr_resps[0][1]
        dut.m_harq_wr_resp_valid.value = int(resp_valid)

        dut.m_load_ready.value = int(self._go())
        dut.m_status_ready.value = int(self._go())

        await ReadOnly()
        self._sample(now)
        await RisingEdge(self.clk)
        self.cycle += 1

    def _sample(self, now):
        dut = self.dut
        if dut.s_cmd_valid.value == 1 and dut.s_cmd_ready.value == 1:
            self.accepted[self.cmds.popleft().tag] = now
        if dut.s_soft_valid.value == 1 and dut.s_soft_ready.value == 1:
            self.beats.popleft()

        if dut.m_harq_rd_req_valid.value == 1 and dut.m_harq_rd_req_ready.value == 1:
            addr = int(dut.m_harq_rd_req_addr.value)
            length = int(dut.m_harq_rd_req_len.value)
            # A fetch waits for the response of every earlier write-back, which may be taken in the same cycle
            responded = int(dut.m_harq_wr_resp_valid.value == 1 and dut.m_harq_wr_resp_ready.value == 1)
            assert len(self.wr_outstanding) <= responded, \
                f"cycle {now}: fetch of {addr:#x} issued while the write-back of {self.wr_outstanding[0][0]:#x} waits"
            self.fetches.append((now, addr, length))
            ready_at = now + self.rng.randint(*self.latency)
            err, bad_beat = self.read_error(addr)
            count = -(-length // BEAT)
            for index in range(count):
                chunk = self.memory[addr + index * BEAT:addr + (index + 1) * BEAT]
                if err and index == (count - 1 if bad_beat is None else bad_beat):
                    chunk = np.array([self.rng.randrange(256) for _ in range(BEAT)], dtype=np.uint8)
                self.rd_beats.append((ready_at, pack_bytes(chunk), index == count - 1, err if index == count - 1 else 0,
                                      addr))
        if dut.m_harq_rd_valid.value == 1 and dut.m_harq_rd_ready.value == 1:
            addr = self.rd_beats.popleft()[4]
            self.rd_beat_count[addr] = self.rd_beat_count.get(addr, 0) + 1

        if dut.m_harq_wr_req_valid.value == 1 and dut.m_harq_wr_req_ready.value == 1:
            self.wr_requests.append((int(dut.m_harq_wr_req_addr.value), int(dut.m_harq_wr_req_len.value), now))
            self.wr_outstanding.append(self.wr_requests[-1])
        if dut.m_harq_wr_valid.value == 1 and dut.m_harq_wr_ready.value == 1:
            addr, length, _ = self.wr_current
            data = unpack_bytes(dut.m_harq_wr_data.value).astype(np.uint8)
            offset = self.wr_offset
            take = min(BEAT, length - offset)
            self.memory[addr + offset:addr + offset + take] = data[:take]
            self.wr_offset += BEAT
            self.wr_beat_count[addr] = self.wr_beat_count.get(addr, 0) + 1
            last = dut.m_harq_wr_last.value == 1
            assert last == (self.wr_offset >= length), "m_harq_wr_last on the wrong beat"
            if last:
                self.writes.append((now, addr, length))
                self.wr_resps.append((now + self.rng.randint(*self.latency), self.wr_error_addrs.get(addr, 0)))
                self.wr_current = None
        if self.wr_current is None and self.wr_requests:
            addr, length, _ = self.wr_requests.popleft()
            self.wr_current = (addr, length, now)
            self.wr_offset = 0
        if dut.m_harq_wr_resp_valid.value == 1 and dut.m_harq_wr_resp_ready.value == 1:
            self.wr_resps.popleft()
            self.wr_outstanding.popleft()

        if dut.m_load_valid.value == 1 and dut.m_load_ready.value == 1:
            params_value = int(dut.m_load_params.value)
            self.load_current.append((unpack_bytes(dut.m_load_llr.value), int(dut.m_load_filler.value),
                                      params_value))
            tag = params.unpack_cbp(params_value)["TAG"]
            self.load_first.setdefault(tag, now)
            if dut.m_load_last.value == 1:
                self.loads.append(self.load_current)
                self.load_current = []
                self.load_last[tag] = now
        if dut.m_status_valid.value == 1 and dut.m_status_ready.value == 1:
            self.statuses.append((int(dut.m_status_tag.value), int(dut.m_status_resp.value),
                                  int(dut.m_status_phase.value), now))
        if self.probe is not None:
            self.probe(now)

    async def run_until_done(self, limit, log_every=2000):
        """Step until every command has its status."""
        start = self.cycle
        while len(self.statuses) < len(self.blocks):
            await self.step()
            if (self.cycle - start) % log_every == 0:
                self.dut._log.info("cycle %d: %d of %d statuses, %d load streams", self.cycle,
                                   len(self.statuses), len(self.blocks), len(self.loads))
            assert self.cycle - start < limit, "traffic did not finish"
        for _ in range(20):
            await self.step()

    # ------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------

    def check(self, aborted_tags=()):
        """Compare status, load streams and HARQ memory with the model, in command order."""
        log = self.dut._log
        streamed = [block for block in self.blocks if not block.drop and block.tag not in aborted_tags]
        assert [s[0] for s in self.statuses] == [b.tag for b in self.blocks], "status order"
        assert len(self.loads) == len(streamed), f"{len(self.loads)} load streams for {len(streamed)} blocks"
        loads = iter(self.loads)
        last_writer = {block.harq_addr: block for block in streamed if block.harq_en}
        tail_bytes = 0
        for block, status in zip(self.blocks, self.statuses):
            tbp = block.tbp
            _, resp, phase, _ = status
            if block.drop or block.tag in aborted_tags:
                assert (resp, phase) == (0, 0), f"tag {block.tag:#x}: dropped block reports an error"
                continue
            combined = self.expect(block)
            beats = next(loads)
            # A fetch error comes first and wins over a write-back error of the same code block
            expected_resp = block.fetch_err or block.wr_err
            expected_phase = 3 if block.fetch_err else 4 if block.wr_err else 0
            assert (resp, phase) == (expected_resp, expected_phase), \
                f"tag {block.tag:#x}: status resp {resp} phase {phase}, expected {expected_resp} {expected_phase}"
            span = raterecover.COLUMNS[2 if tbp["BG2"] else 1] * tbp["ZC"]
            assert len(beats) == -(-span // BEAT), f"tag {block.tag:#x}: {len(beats)} load beats"
            assert all(b[2] == block.cbp for b in beats), f"tag {block.tag:#x}: m_load_params"
            if not block.fetch_err:
                llr, filler = raterecover.load_stream(combined, tbp)
                got = np.concatenate([b[0] for b in beats])[:span]
                got_filler = np.array([(b[1] >> lane) & 1 for b in beats for lane in range(BEAT)])[:span]
                bad = np.nonzero(got != llr)[0]
                assert bad.size == 0, (f"tag {block.tag:#x}: {bad.size} load positions differ, first {bad[0]} "
                                       f"got {got[bad[0]]} expected {llr[bad[0]]}")
                assert np.array_equal(got_filler.astype(bool), filler), f"tag {block.tag:#x}: filler flags"
            if block.harq_en:
                region = slice(block.harq_addr, block.harq_addr + block.harq_bytes)
                if block.fetch_err or block.wr_err:
                    self.undefined[region] = True
                else:
                    self.expected_memory[region] = np.frombuffer(harq.store(combined, block.fmt), dtype=np.uint8)
                    self.undefined[region] = False
                    if block is last_writer[block.harq_addr]:
                        self.check_buffer(block, combined)
                tail = slice(block.harq_addr + block.harq_bytes, block.harq_addr + block.stride)
                assert np.array_equal(self.memory[tail], self.expected_memory[tail]), \
                    f"tag {block.tag:#x}: bytes between the buffer end and the stride were written"
                tail_bytes += block.stride - block.harq_bytes
        self.check_requests(streamed)
        defined = ~self.undefined
        diff = np.nonzero((self.memory != self.expected_memory) & defined)[0]
        assert diff.size == 0, f"{diff.size} HARQ bytes differ, first at {diff[0]:#x}"
        formats = sorted({FORMAT_NAMES[b.fmt] for b in streamed if b.harq_en})
        log.info("checked %d code blocks, %d streamed, %d HARQ bytes, %d bytes past buffer ends untouched, formats %s, "
                 "%d also against nrRateRecoverLDPC", len(self.blocks), len(streamed), int(defined.sum()), tail_bytes,
                 formats or "none", self.public_checks)
        self.public_checks = 0
        self.blocks = []
        self.loads = []
        self.statuses = []

    def check_buffer(self, block, combined):
        """Compare one written-back buffer entry by entry, and the zero bits after its last entry."""
        tbp = block.tbp
        got = self.memory[block.harq_addr:block.harq_addr + block.harq_bytes]
        entries = harq.unpack(got, tbp["NCB"], block.fmt)
        want = harq.compress(combined, block.fmt)
        bad = np.nonzero(entries != want)[0]
        assert bad.size == 0, (f"tag {block.tag:#x}: {bad.size} of {tbp['NCB']} {FORMAT_NAMES[block.fmt]} entries "
                               f"differ, first {bad[0]} got {entries[bad[0]]:#x} expected {want[bad[0]]:#x} "
                               f"(combined {combined[bad[0]]})")
        used = (tbp["NCB"] * harq.entry_bits(block.fmt)) % 8
        if used:
            assert int(got[-1]) >> used == 0, \
                f"tag {block.tag:#x}: bits after the last entry are {int(got[-1]) >> used:#x}, not zero"

    def check_requests(self, streamed):
        """Fetch and write-back requests of the streamed code blocks, in order, with their byte counts."""
        want_fetches = [(b.harq_addr, b.harq_bytes) for b in streamed if b.harq_en and not b.new_data]
        want_writes = [(b.harq_addr, b.harq_bytes) for b in streamed if b.harq_en]
        got_fetches = [(addr, length) for _, addr, length in self.fetches[self.fetches_checked:]]
        got_writes = [(addr, length) for _, addr, length in self.writes[self.writes_checked:]]
        assert got_fetches == want_fetches, f"fetch requests {got_fetches}, expected {want_fetches}"
        assert got_writes == want_writes, f"write-back requests {got_writes}, expected {want_writes}"
        assert not self.rd_beats, f"{len(self.rd_beats)} fetched beats were never taken"
        self.fetches_checked = len(self.fetches)
        self.writes_checked = len(self.writes)
