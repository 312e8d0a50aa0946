"""AXI4 memory model and client drivers for the DMA engine testbench."""
import random
from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge

BEAT = 64
OKAY, SLVERR, DECERR = 0, 2, 3
MASK512 = (1 << 512) - 1


class Memory:
    """Sparse byte memory in 4 KB pages with error ranges."""

    def __init__(self, fill=None):
        self.pages = {}
        self.fill = fill or (lambda addr: (addr * 7 + (addr >> 8)) & 0xFF)
        self.errors = []

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            base = number << 12
            page = bytearray(self.fill(base + i) for i in range(4096))
            self.pages[number] = page
        return page

    def read(self, addr, length):
        out = bytearray()
        while length:
            page = self._page(addr >> 12)
            offset = addr & 0xFFF
            take = min(length, 4096 - offset)
            out += page[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write_beat(self, addr, data, strb):
        page = self._page(addr >> 12)
        offset = addr & 0xFFF
        raw = data.to_bytes(BEAT, "little")
        for i in range(BEAT):
            if (strb >> i) & 1:
                page[offset + i] = raw[i]

    def add_error(self, low, high, resp):
        self.errors.append((low, high, resp))

    def resp_for(self, addr, length):
        for low, high, resp in self.errors:
            if addr < high and low < addr + length:
                return resp
        return OKAY


class AxiMemoryModel:
    """AXI4 subordinate with random latency, backpressure and read interleaving by ID."""

    def __init__(self, dut, mem, rng, latency=(2, 40), p_ready=0.7, p_valid=0.8):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.latency = latency
        self.p_ready = p_ready
        self.p_valid = p_valid
        self.cycle = 0
        self.reset()

    def reset(self):
        self.reads = {}
        self.writes_aw = deque()
        self.writes_w = deque()
        self.bresp = {}
        self.r_beat = None
        self.b_resp = None
        self.rd_inflight = 0
        self.wr_inflight = 0
        self.max_rd_inflight = 0
        self.max_wr_inflight = 0
        self.w_beats = 0
        self.ar_bursts = 0

    def _delay(self):
        return self.cycle + self.rng.randint(*self.latency)

    def drive(self):
        dut, rng = self.dut, self.rng
        dut.m_axi_arready.value = int(rng.random() < self.p_ready)
        dut.m_axi_awready.value = int(rng.random() < self.p_ready)
        dut.m_axi_wready.value = int(rng.random() < self.p_ready)

        # Pick a read beat, interleaving IDs beat by beat
        if self.r_beat is None and rng.random() < self.p_valid:
            ready_ids = [i for i, q in self.reads.items() if q and q[0]["due"] <= self.cycle]
            if ready_ids:
                ident = rng.choice(ready_ids)
                burst = self.reads[ident][0]
                addr = burst["addr"] + BEAT * burst["beat"]
                data = int.from_bytes(self.mem.read(addr, BEAT), "little")
                self.r_beat = (ident, data, burst["resp"], burst["beat"] == burst["len"] - 1)
        if self.r_beat is not None:
            ident, data, resp, last = self.r_beat
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = ident
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(last)
        else:
            dut.m_axi_rvalid.value = 0

        # Pick a write response
        if self.b_resp is None and rng.random() < self.p_valid:
            ready_ids = [i for i, q in self.bresp.items() if q and q[0][0] <= self.cycle]
            if ready_ids:
                ident = rng.choice(ready_ids)
                self.b_resp = (ident, self.bresp[ident][0][1])
        if self.b_resp is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.b_resp[0]
            dut.m_axi_bresp.value = self.b_resp[1]
        else:
            dut.m_axi_bvalid.value = 0

    def sample(self):
        dut = self.dut
        if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
            addr = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value) + 1
            assert int(dut.m_axi_arsize.value) == 6 and int(dut.m_axi_arburst.value) == 1
            assert (addr & 0xFFF) + BEAT * length <= 4096, f"read burst at {addr:#x} crosses 4 KB"
            ident = int(dut.m_axi_arid.value)
            resp = self.mem.resp_for(addr, BEAT * length)
            self.reads.setdefault(ident, deque()).append(
                {"due": self._delay(), "addr": addr, "len": length, "beat": 0, "resp": resp})
            self.rd_inflight += 1
            self.ar_bursts += 1
            self.max_rd_inflight = max(self.max_rd_inflight, self.rd_inflight)
        if self.r_beat is not None and dut.m_axi_rready.value:
            ident = self.r_beat[0]
            burst = self.reads[ident][0]
            burst["beat"] += 1
            if burst["beat"] == burst["len"]:
                self.reads[ident].popleft()
                self.rd_inflight -= 1
            self.r_beat = None
        if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
            addr = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value) + 1
            assert int(dut.m_axi_awsize.value) == 6 and int(dut.m_axi_awburst.value) == 1
            assert (addr & 0xFFF) + BEAT * length <= 4096, f"write burst at {addr:#x} crosses 4 KB"
            self.writes_aw.append({"id": int(dut.m_axi_awid.value), "addr": addr, "len": length, "beat": 0,
                                   "resp": self.mem.resp_for(addr, BEAT * length), "beats": []})
            self.wr_inflight += 1
            self.max_wr_inflight = max(self.max_wr_inflight, self.wr_inflight)
        if dut.m_axi_wvalid.value and dut.m_axi_wready.value:
            self.writes_w.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value),
                                  int(dut.m_axi_wlast.value)))
            self.w_beats += 1
        if self.b_resp is not None and dut.m_axi_bready.value:
            self.bresp[self.b_resp[0]].popleft()
            self.b_resp = None
            self.wr_inflight -= 1
        self._apply_writes()

    def _apply_writes(self):
        while self.writes_aw and self.writes_w:
            burst = self.writes_aw[0]
            data, strb, last = self.writes_w.popleft()
            assert last == (burst["beat"] == burst["len"] - 1), "WLAST does not match AWLEN"
            burst["beats"].append((burst["addr"] + BEAT * burst["beat"], data, strb))
            burst["beat"] += 1
            if burst["beat"] == burst["len"]:
                self.writes_aw.popleft()
                if burst["resp"] == OKAY:
                    for addr, beat_data, beat_strb in burst["beats"]:
                        self.mem.write_beat(addr, beat_data, beat_strb)
                self.bresp.setdefault(burst["id"], deque()).append((self._delay(), burst["resp"]))


def pack_field(value, index, width, field):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((field & ((1 << width) - 1)) << (index * width))


class ReadClients:
    """Drivers for the four read clients; each checks its own stream against memory."""

    def __init__(self, dut, mem, rng, p_ready=0.8):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.p_ready = p_ready
        self.stalled = set()
        self.reset()

    def reset(self):
        self.queue = [deque() for _ in range(4)]
        self.pending = [deque() for _ in range(4)]
        self.beats = [[] for _ in range(4)]
        self.done_per_client = [0] * 4
        self.done = 0
        self.errors_seen = 0
        self.codes_seen = [{SLVERR: 0, DECERR: 0} for _ in range(4)]
        self.ready = 0

    def request(self, client, addr, length, expect_resp=OKAY):
        """Queue a read; expect_resp is the code of its first failing beat, OKAY when none fails."""
        self.queue[client].append((addr, length, expect_resp))

    def busy(self):
        return any(self.queue) or any(self.pending)

    def drive(self):
        dut = self.dut
        valid, addrs, lens = 0, 0, 0
        for c in range(4):
            if self.queue[c]:
                addr, length, _ = self.queue[c][0]
                valid |= 1 << c
                addrs = pack_field(addrs, c, 64, addr)
                lens = pack_field(lens, c, 32, length)
        dut.rd_req_valid.value = valid
        dut.rd_req_addr.value = addrs
        dut.rd_req_len.value = lens
        self.ready = sum(1 << c for c in range(4) if c not in self.stalled and self.rng.random() < self.p_ready)
        dut.rd_ready.value = self.ready

    def sample(self, log):
        dut = self.dut
        accepted = int(dut.rd_req_ready.value) & int(dut.rd_req_valid.value)
        for c in range(4):
            if (accepted >> c) & 1:
                self.pending[c].append(self.queue[c].popleft())
        beats = int(dut.rd_valid.value) & self.ready
        if not beats:
            return
        data_all = int(dut.rd_data.value)
        last_all = int(dut.rd_last.value)
        resp_all = int(dut.rd_resp.value)
        for c in range(4):
            if not (beats >> c) & 1:
                continue
            assert self.pending[c], f"read client {c}: beat without a request"
            self.beats[c].append((data_all >> (512 * c)) & MASK512)
            last, resp = (last_all >> c) & 1, (resp_all >> (2 * c)) & 3
            addr, length, expect_resp = self.pending[c][0]
            count = (length + BEAT - 1) // BEAT
            if not last:
                assert resp == OKAY, f"read client {c}: response {resp} before the last beat"
                assert len(self.beats[c]) < count, f"read client {c}: stream longer than {count} beats"
                continue
            self.pending[c].popleft()
            assert len(self.beats[c]) == count, \
                f"read client {c}: {len(self.beats[c])} beats for {length} bytes at {addr:#x}"
            assert resp == expect_resp, f"read client {c}: response {resp}, expected {expect_resp} at {addr:#x}"
            if expect_resp == OKAY:
                got = b"".join(b.to_bytes(BEAT, "little") for b in self.beats[c])[:length]
                want = self.mem.read(addr, length)
                assert got == want, f"read client {c}: data mismatch for {length} bytes at {addr:#x}"
            else:
                self.codes_seen[c][resp] += 1
            self.errors_seen += resp != OKAY
            self.beats[c] = []
            self.done += 1
            self.done_per_client[c] += 1
            if self.done % 100 == 0:
                log.info("reads: %d requests checked", self.done)


class WriteClients:
    """Drivers for the four write clients; each checks memory after its response."""

    def __init__(self, dut, mem, rng, p_valid=0.8, p_ready=0.8):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.p_valid = p_valid
        self.p_ready = p_ready
        self.stalled = set()
        self.reset()

    def reset(self):
        self.queue = [deque() for _ in range(4)]
        self.stream = [deque() for _ in range(4)]
        self.pending = [deque() for _ in range(4)]
        self.done = 0
        self.done_per_client = [0] * 4
        self.errors_seen = 0
        self.codes_seen = [{SLVERR: 0, DECERR: 0} for _ in range(4)]
        self.offer = 0
        self.resp_ready = 0

    def request(self, client, addr, data, expect_resp=OKAY):
        """Queue a write; expect_resp is the code of its first failing burst, OKAY when none fails."""
        guard = (self.mem.read(addr - BEAT, BEAT), self.mem.read(addr + len(data), BEAT))
        entry = (addr, data, expect_resp, guard)
        self.queue[client].append(entry)
        count = (len(data) + BEAT - 1) // BEAT
        for k in range(count):
            chunk = data[BEAT * k:BEAT * (k + 1)]
            self.stream[client].append((int.from_bytes(chunk, "little"), int(k == count - 1)))

    def busy(self):
        return any(self.queue) or any(self.pending)

    def drive(self):
        dut = self.dut
        valid, addrs, lens = 0, 0, 0
        for c in range(4):
            if self.queue[c]:
                addr, data, _, _ = self.queue[c][0]
                valid |= 1 << c
                addrs = pack_field(addrs, c, 64, addr)
                lens = pack_field(lens, c, 32, len(data))
        dut.wr_req_valid.value = valid
        dut.wr_req_addr.value = addrs
        dut.wr_req_len.value = lens
        offer, data_all, last_all = 0, 0, 0
        for c in range(4):
            if self.stream[c] and ((self.offer >> c) & 1 or self.rng.random() < self.p_valid):
                offer |= 1 << c
                data_all |= self.stream[c][0][0] << (512 * c)
                last_all |= self.stream[c][0][1] << c
        self.offer = offer
        dut.wr_valid.value = offer
        dut.wr_data.value = data_all
        dut.wr_last.value = last_all
        self.resp_ready = sum(1 << c for c in range(4) if c not in self.stalled and self.rng.random() < self.p_ready)
        dut.wr_resp_ready.value = self.resp_ready

    def sample(self, log):
        dut = self.dut
        accepted = int(dut.wr_req_ready.value) & int(dut.wr_req_valid.value)
        taken = int(dut.wr_ready.value) & self.offer
        resp = int(dut.wr_resp_valid.value) & self.resp_ready
        resp_code = int(dut.wr_resp_code.value)
        for c in range(4):
            if (accepted >> c) & 1:
                self.pending[c].append(self.queue[c].popleft())
            if (taken >> c) & 1:
                self.stream[c].popleft()
                self.offer &= ~(1 << c)
            if (resp >> c) & 1:
                assert self.pending[c], f"write client {c}: response without a request"
                addr, data, expect_resp, guard = self.pending[c].popleft()
                code = (resp_code >> (2 * c)) & 3
                assert code == expect_resp, \
                    f"write client {c}: response {code}, expected {expect_resp} at {addr:#x}"
                if expect_resp == OKAY:
                    assert self.mem.read(addr, len(data)) == data, \
                        f"write client {c}: memory differs after {len(data)} bytes at {addr:#x}"
                    assert self.mem.read(addr - BEAT, BEAT) == guard[0], f"write client {c}: bytes before {addr:#x}"
                    assert self.mem.read(addr + len(data), BEAT) == guard[1], \
                        f"write client {c}: bytes after {addr + len(data):#x}"
                else:
                    self.codes_seen[c][code] += 1
                self.errors_seen += code != OKAY
                self.done += 1
                self.done_per_client[c] += 1
                if self.done % 100 == 0:
                    log.info("writes: %d requests checked", self.done)


class DmaBench:
    """One cycle loop that runs the memory model and all eight clients."""

    def __init__(self, dut, clk, rng, **model_args):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.mem = Memory()
        self.axi = AxiMemoryModel(dut, self.mem, rng, **model_args)
        self.reads = ReadClients(dut, self.mem, rng)
        self.writes = WriteClients(dut, self.mem, rng)
        self.cycle = 0

    def idle_inputs(self):
        dut = self.dut
        for name in ("rd_req_valid", "rd_ready", "wr_req_valid", "wr_valid", "wr_last", "wr_resp_ready",
                     "m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid",
                     "rd_req_addr", "rd_req_len", "wr_req_addr", "wr_req_len", "wr_data", "m_axi_rid",
                     "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_bid", "m_axi_bresp"):
            getattr(dut, name).value = 0

    async def step(self):
        self.axi.cycle = self.cycle
        self.axi.drive()
        self.reads.drive()
        self.writes.drive()
        await ReadOnly()
        self.axi.sample()
        self.reads.sample(self.dut._log)
        self.writes.sample(self.dut._log)
        await RisingEdge(self.clk)
        self.cycle += 1

    async def run_until_idle(self, limit):
        start = self.cycle
        while self.reads.busy() or self.writes.busy():
            await self.step()
            assert self.cycle - start < limit, "traffic did not drain"
