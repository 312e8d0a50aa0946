"""Register port driver, path stand-ins and ring software model for the job queue testbench."""
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dma"))
from dma_tb import AxiMemoryModel, Memory  # noqa: E402

REG_ID, REG_VERSION, REG_CAPS = 0x000, 0x004, 0x008
REG_IRQ_STATUS, REG_IRQ_ENABLE = 0x010, 0x014
REG_STAT_JOBS, REG_STAT_CBS, REG_STAT_CB_FAIL, REG_STAT_ITERS, REG_STAT_ERRORS = 0x020, 0x024, 0x028, 0x02C, 0x030
REG_STAT_SKIPPED, REG_STAT_LEFT_OUT = 0x034, 0x038
REG_DEC_STATUS, REG_OFFSET_BG1, REG_OFFSET_BG2 = 0x018, 0x300, 0x320
REG_DEC_CTRL, DEC_CTRL_RESET = 0x01C, 0x3
OKAY, SLVERR_RESP = 0, 2
OFFSET_WORDS, BG1_ROWS, BG2_ROWS = 6, 46, 42
RING_DESC_LO, RING_DESC_HI, RING_SIZE, RING_HEAD, RING_TAIL = 0x00, 0x04, 0x08, 0x0C, 0x10
RING_CPL_LO, RING_CPL_HI, RING_CPL_HEAD, RING_CPL_TAIL = 0x14, 0x18, 0x1C, 0x20
RING_CTRL, RING_STATUS, RING_ERR_SLOT, RING_ERR_INFO = 0x24, 0x28, 0x2C, 0x30

OP_DECODE, OP_ENCODE = 1, 2
ST_OK, ST_PARAM_ERR, ST_DMA_RD_ERR, ST_ABORTED, ST_FLUSHED = 0, 1, 2, 4, 5
STATE_IDLE, STATE_RUNNING, STATE_STOPPED, STATE_ERROR = 0, 1, 2, 3

DESC_AREA = 0x0200_0000
CPL_AREA = 0x0400_0000


def ring_reg(ring, offset):
    return 0x100 + 0x40 * ring + offset


def table_mask(word, rows):
    """Bits of a table word that hold entries: four per row, rows past the last read as zero."""
    entries = max(0, min(8, rows - 8 * word))
    return (1 << (4 * entries)) - 1


def make_desc(tag, opcode, cookie):
    words = [0] * 16
    words[0] = (tag & 0xFFFF) | (opcode << 16)
    words[12] = cookie & 0xFFFFFFFF
    words[13] = cookie >> 32
    return b"".join(w.to_bytes(4, "little") for w in words)


def make_record(tag, opcode, ring, status, index, cookie):
    value = (tag & 0xFFFF) | (opcode << 16) | (ring << 20) | (status << 24)
    value |= 1 << 40  # C = 1
    value |= (index & 0xFFFF) << 160
    value |= cookie << 192
    return value


def parse_record(raw):
    value = int.from_bytes(raw, "little")
    return {"tag": value & 0xFFFF, "opcode": (value >> 16) & 0xF, "ring": (value >> 20) & 7,
            "status": (value >> 24) & 0xFF, "index": (value >> 160) & 0xFFFF, "cookie": (value >> 192) & ((1 << 64) - 1)}


class LiteDriver:
    """AXI4-Lite manager that runs accesses in order from a queue.

    A write whose op has "follow" set is presented as soon as the address and data of the write before it have
    been taken, without waiting for its B response, which gives the closest spacing the port allows. Every other
    access starts once the one before it has ended. A write op's BRESP is kept in op["resp"] and must be OKAY
    unless the op has "check" cleared.
    """

    def __init__(self, dut):
        self.dut = dut
        self.reset()

    def reset(self):
        self.ops = deque()
        self.current = None
        self.waiting_b = deque()
        self.aw_done = self.w_done = self.ar_done = False

    def submit(self, op):
        self.ops.append(op)

    def drive(self):
        dut = self.dut
        if self.current is None and self.ops and (not self.waiting_b or self.ops[0].get("follow")):
            self.current = self.ops.popleft()
            self.aw_done = self.w_done = self.ar_done = False
        op = self.current
        is_write = op is not None and op["kind"] == "write"
        is_read = op is not None and op["kind"] == "read"
        dut.s_axil_awvalid.value = int(is_write and not self.aw_done)
        dut.s_axil_wvalid.value = int(is_write and not self.w_done)
        dut.s_axil_bready.value = int(is_write or bool(self.waiting_b))
        dut.s_axil_arvalid.value = int(is_read and not self.ar_done)
        dut.s_axil_rready.value = int(is_read)
        if is_write:
            dut.s_axil_awaddr.value = op["addr"]
            dut.s_axil_wdata.value = op["data"]
            dut.s_axil_wstrb.value = op["strb"]
        if is_read:
            dut.s_axil_araddr.value = op["addr"]

    def sample(self):
        dut, op = self.dut, self.current
        if self.waiting_b and dut.s_axil_bvalid.value:
            done = self.waiting_b.popleft()
            done["resp"] = int(dut.s_axil_bresp.value)
            if done.get("check", True):
                assert done["resp"] == 0, f"write to {done['addr']:#x} answered {done['resp']}"
            done["event"].set()
        if op is None:
            return
        if op["kind"] == "write":
            if dut.s_axil_awvalid.value and dut.s_axil_awready.value:
                self.aw_done = True
            if dut.s_axil_wvalid.value and dut.s_axil_wready.value:
                self.w_done = True
            if self.aw_done and self.w_done:
                self.waiting_b.append(op)
                self.current = None
        else:
            if dut.s_axil_arvalid.value and dut.s_axil_arready.value:
                self.ar_done = True
            if dut.s_axil_rvalid.value:
                assert int(dut.s_axil_rresp.value) == 0
                op["result"] = int(dut.s_axil_rdata.value)
                self.current = None
                op["event"].set()


class PathStandIn:
    """Decode or encode path: takes jobs, returns one record per job in the order it took them."""

    def __init__(self, dut, prefix, rng, latency=(5, 60), p_ready=0.7):
        self.dut = dut
        self.job = prefix
        self.cpl = "s_" + prefix[2:5] + "_cpl"
        self.rng = rng
        self.latency = latency
        self.p_ready = p_ready
        self.stalled = False
        self.status_for = None
        self.reset()

    def reset(self):
        self.inflight = deque()
        self.seen = []
        self.presented = False
        self.cycle = 0

    def abort(self, ring):
        for k, job in enumerate(self.inflight):
            if job["ring"] == ring and not (k == 0 and self.presented):
                job["status"] = ST_ABORTED

    def drive(self):
        dut = self.dut
        if self.job == "m_dec_job":
            dut.dec_path_idle.value = int(not self.inflight)
        getattr(dut, self.job + "_ready").value = int(not self.stalled and self.rng.random() < self.p_ready)
        if not self.presented and self.inflight and self.inflight[0]["due"] <= self.cycle and not self.stalled:
            self.presented = True
        if self.presented:
            job = self.inflight[0]
            getattr(dut, self.cpl + "_valid").value = 1
            getattr(dut, self.cpl + "_record").value = make_record(job["tag"], job["opcode"], job["ring"],
                                                                    job["status"], job["index"], job["cookie"])
        else:
            getattr(dut, self.cpl + "_valid").value = 0

    def sample(self):
        dut = self.dut
        if getattr(dut, self.job + "_valid").value and getattr(dut, self.job + "_ready").value:
            desc = int(getattr(dut, self.job + "_desc").value)
            ring = int(getattr(dut, self.job + "_ring").value)
            index = int(getattr(dut, self.job + "_index").value)
            tag, opcode, cookie = desc & 0xFFFF, (desc >> 16) & 0xF, (desc >> 384) & ((1 << 64) - 1)
            status = self.status_for(tag) if self.status_for else ST_OK
            self.inflight.append({"ring": ring, "index": index, "tag": tag, "opcode": opcode, "cookie": cookie,
                                  "status": status, "due": self.cycle + self.rng.randint(*self.latency)})
            self.seen.append((ring, index, tag))
        if self.presented and getattr(dut, self.cpl + "_ready").value:
            self.inflight.popleft()
            self.presented = False
        self.cycle += 1


class JobQueueBench:
    """Cycle loop for the register port, the memory model and both path stand-ins."""

    def __init__(self, dut, clk, rng, **model_args):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.mem = Memory(fill=lambda addr: 0)
        self.axi = AxiMemoryModel(dut, self.mem, rng, **model_args)
        self.lite = LiteDriver(dut)
        self.dec = PathStandIn(dut, "m_dec_job", rng)
        self.enc = PathStandIn(dut, "m_enc_job", rng)
        self.cycle = 0
        self.aborts = []
        self.cb_pulses = deque()
        self.cb_expected = [0, 0, 0, 0]
        self.left_out_pulses = deque()
        self.left_out_expected = 0
        self.paused = False
        self.actions = {}
        self.watchers = []

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
                     "s_axil_awaddr", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr", "m_axi_arready",
                     "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid", "m_axi_rid", "m_axi_rdata",
                     "m_axi_rresp", "m_axi_rlast", "m_axi_bid", "m_axi_bresp", "m_dec_job_ready", "m_enc_job_ready",
                     "s_dec_cpl_valid", "s_enc_cpl_valid", "s_dec_cpl_record", "s_enc_cpl_record", "stat_cb_valid",
                     "stat_cb_good", "stat_cb_iters", "stat_cb_skipped", "stat_left_out"):
            getattr(dut, name).value = 0
        dut.dec_path_idle.value = 1

    def reset_models(self):
        self.axi.reset()
        self.lite.reset()
        self.dec.reset()
        self.enc.reset()
        self.cb_pulses.clear()
        self.left_out_pulses.clear()

    async def run(self):
        while True:
            if self.paused:
                await RisingEdge(self.clk)
                continue
            for action in self.actions.pop(self.cycle, ()):
                action()
            self.axi.cycle = self.cycle
            self.axi.drive()
            self.lite.drive()
            self.dec.drive()
            self.enc.drive()
            pulse = self.cb_pulses.popleft() if self.cb_pulses else None
            self.dut.stat_cb_valid.value = int(pulse is not None)
            if pulse is not None:
                self.dut.stat_cb_good.value = pulse[0]
                self.dut.stat_cb_iters.value = pulse[1]
                self.dut.stat_cb_skipped.value = pulse[2]
            self.dut.stat_left_out.value = self.left_out_pulses.popleft() if self.left_out_pulses else 0
            await ReadOnly()
            self.axi.sample()
            self.lite.sample()
            self.dec.sample()
            self.enc.sample()
            if self.dut.abort_valid.value:
                ring = int(self.dut.abort_ring.value)
                self.aborts.append(ring)
                self.dec.abort(ring)
                self.enc.abort(ring)
            for watcher in self.watchers:
                watcher(self.cycle)
            await RisingEdge(self.clk)
            self.cycle += 1

    def start(self):
        return cocotb.start_soon(self.run())

    def stat_pulse(self, good, iters, skipped=0):
        self.cb_pulses.append((good, iters, skipped))
        self.cb_expected[0] += 1
        self.cb_expected[1] += 0 if good else 1
        self.cb_expected[2] += iters
        self.cb_expected[3] += skipped

    def left_out_pulse(self, pulses):
        """Queue one cycle of the two cores' left-out pulses, bit c for core c."""
        self.left_out_pulses.append(pulses)
        self.left_out_expected += bin(pulses).count("1")

    def at_cycle(self, cycle, action):
        """Run action at the start of a given cycle, before the inputs of that cycle are driven."""
        assert cycle > self.cycle, f"cycle {cycle} is already past"
        self.actions.setdefault(cycle, []).append(action)

    def write_op(self, addr, data, strb=0xF, check=True, follow=False):
        return {"kind": "write", "addr": addr, "data": data & 0xFFFFFFFF, "strb": strb, "event": Event(),
                "check": check, "follow": follow}

    async def write(self, addr, data, strb=0xF, check=True):
        """Write one register and return its BRESP."""
        op = self.write_op(addr, data, strb, check)
        self.lite.submit(op)
        await op["event"].wait()
        return op["resp"]

    async def write_pair(self, first, second):
        """Two writes back to back, the second presented as soon as the first is taken; returns both BRESPs."""
        ops = [self.write_op(*first, check=False), self.write_op(*second, check=False, follow=True)]
        performed = []

        def watch(cycle):
            if self.dut.u_regfile.do_write.value:
                performed.append(cycle)

        self.watchers.append(watch)
        for op in ops:
            self.lite.submit(op)
        for op in ops:
            await op["event"].wait()
        self.watchers.remove(watch)
        assert len(performed) == 2 and performed[1] - performed[0] == 2, f"writes performed in cycles {performed}"
        return [op["resp"] for op in ops]

    async def read(self, addr):
        op = {"kind": "read", "addr": addr, "event": Event()}
        self.lite.submit(op)
        await op["event"].wait()
        return op["result"]

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"timed out waiting for {what}")


class RingSoftware:
    """Software side of one ring: posts descriptors, consumes records and checks them."""

    def __init__(self, bench, ring, size_log2, opcode, prio=0):
        self.bench = bench
        self.ring = ring
        self.size = 1 << size_log2
        self.size_log2 = size_log2
        self.opcode = opcode
        self.prio = prio
        self.desc_base = DESC_AREA + 0x10000 * ring
        self.cpl_base = CPL_AREA + 0x10000 * ring
        self.head = 0
        self.cpl_tail = 0
        self.expected = {}
        self.checked = 0

    @property
    def ctrl_value(self):
        return (0 if self.opcode == OP_DECODE else 2) | (self.prio << 4)

    async def setup(self, enable=True):
        bench, ring = self.bench, self.ring
        await bench.write(ring_reg(ring, RING_DESC_LO), self.desc_base & 0xFFFFFFFF)
        await bench.write(ring_reg(ring, RING_DESC_HI), self.desc_base >> 32)
        await bench.write(ring_reg(ring, RING_CPL_LO), self.cpl_base & 0xFFFFFFFF)
        await bench.write(ring_reg(ring, RING_CPL_HI), self.cpl_base >> 32)
        await bench.write(ring_reg(ring, RING_SIZE), self.size_log2)
        if enable:
            await self.enable()

    async def enable(self):
        await self.bench.write(ring_reg(self.ring, RING_CTRL), self.ctrl_value | 1)

    async def stop(self):
        await self.bench.write(ring_reg(self.ring, RING_CTRL), self.ctrl_value)

    async def abort(self):
        await self.bench.write(ring_reg(self.ring, RING_CTRL), self.ctrl_value | 0x100)

    async def flush(self):
        await self.bench.write(ring_reg(self.ring, RING_CTRL), self.ctrl_value | 0x200)

    def room(self):
        return self.size - (self.head - self.cpl_tail)

    async def post(self, count, opcode=None):
        self.stage(count, opcode)
        await self.bench.write(ring_reg(self.ring, RING_HEAD), self.head & 0xFFFF)

    def stage(self, count, opcode=None):
        """Write descriptors to memory and advance the software HEAD without writing the register."""
        for _ in range(count):
            assert self.room() > 0
            index = self.head
            tag = (self.ring << 12) | (index & 0xFFF)
            cookie = (0xC0DE << 48) | (self.ring << 32) | index
            op = opcode if opcode is not None else self.opcode
            slot = index % self.size
            raw = make_desc(tag, op, cookie)
            page = self.bench.mem._page((self.desc_base + 64 * slot) >> 12)
            offset = (self.desc_base + 64 * slot) & 0xFFF
            page[offset:offset + 64] = raw
            self.expected[index] = {"tag": tag, "opcode": op, "cookie": cookie}
            self.head += 1

    async def read(self, offset):
        return await self.bench.read(ring_reg(self.ring, offset))

    def record(self, index):
        slot = index % self.size
        return parse_record(self.bench.mem.read(self.cpl_base + 64 * slot, 64))

    async def consume(self, statuses=None, log=None):
        """Check every record below CPL_HEAD and hand the slots back."""
        cpl_head = await self.read(RING_CPL_HEAD)
        while (self.cpl_tail & 0xFFFF) != cpl_head:
            index = self.cpl_tail
            rec = self.record(index)
            want = self.expected.pop(index)
            assert rec["tag"] == want["tag"] and rec["cookie"] == want["cookie"] and rec["ring"] == self.ring \
                and rec["index"] == index & 0xFFFF and rec["opcode"] == want["opcode"], \
                f"ring {self.ring} record {index} below CPL_HEAD {cpl_head}: {rec} for {want}"
            if statuses is not None:
                statuses.append((index, rec["status"]))
            self.cpl_tail += 1
            self.checked += 1
        await self.bench.write(ring_reg(self.ring, RING_CPL_TAIL), self.cpl_tail & 0xFFFF)
        return cpl_head
