"""Inline top testbench environment"""
import random
from collections import deque

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nrv_model import harq as model_harq
from tb.axi_mem import ErrorRange
from tb.clock import start_clock
from tb import inline_stim
from tb.inline_stim import compare

REG_ID = 0x000
REG_CAPS = 0x008
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_CMD_WORD = 0x400
REG_CMD_PUSH = 0x440
REG_CMD_STATUS = 0x444

SOFT_BYTES = 64
DEC_BYTES = 32
FULL_KEEP = (1 << SOFT_BYTES) - 1
RESP_OKAY = 0
RESP_SLVERR = 2

SIDEBAND_FIELDS = {
    "tag": (15, 0),
    "status": (23, 16),
    "tb_crc_ok": (24, 24),
    "resp": (27, 26),
    "phase": (31, 28),
    "C": (38, 32),
    "fail_count": (46, 40),
    "iter_min": (55, 48),
    "iter_max": (63, 56),
}

# Outputs that must stay low while the block is in reset
HANDSHAKE_OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_axis_soft_tready", "m_axis_dec_tvalid",
)


def unpack_sideband(word):
    return {name: (word >> lsb) & ((1 << (msb - lsb + 1)) - 1) for name, (msb, lsb) in SIDEBAND_FIELDS.items()}


def _int(handle):
    return int(handle.value)


class AxiLiteDriver:
    """Register writes and reads, one access at a time."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.busy = False
        self.address_wait = None
        self.idle()

    def idle(self):
        dut = self.dut
        dut.s_axil_awvalid.value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0
        dut.s_axil_bready.value = 0
        dut.s_axil_arvalid.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_rready.value = 0

    async def write(self, address, data, strobe=0xF, timeout=2000):
        """Write one register; the caller must be at a point just after a rising edge."""
        dut = self.dut
        assert not self.busy, "overlapping register accesses"
        self.busy = True
        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = address
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = data & 0xFFFFFFFF
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_bready.value = 1
        address_done = data_done = False
        response = None
        self.address_wait = None
        for cycle in range(timeout):
            await ReadOnly()
            address_now = not address_done and _int(dut.s_axil_awready)
            if address_now:
                self.address_wait = cycle
            data_now = not data_done and _int(dut.s_axil_wready)
            if _int(dut.s_axil_bvalid):
                response = _int(dut.s_axil_bresp)
            await RisingEdge(self.clk)
            if address_now:
                address_done = True
                dut.s_axil_awvalid.value = 0
            if data_now:
                data_done = True
                dut.s_axil_wvalid.value = 0
            if response is not None:
                break
        dut.s_axil_bready.value = 0
        self.busy = False
        assert response is not None, f"register write to {address:#05x} got no response"
        assert response == RESP_OKAY, f"register write to {address:#05x} answered {response}"

    async def read(self, address, timeout=2000):
        dut = self.dut
        assert not self.busy, "overlapping register accesses"
        self.busy = True
        dut.s_axil_arvalid.value = 1
        dut.s_axil_araddr.value = address
        dut.s_axil_rready.value = 1
        data = None
        for _ in range(timeout):
            await ReadOnly()
            address_now = _int(dut.s_axil_arready)
            if _int(dut.s_axil_rvalid):
                data = _int(dut.s_axil_rdata)
            await RisingEdge(self.clk)
            if address_now:
                dut.s_axil_arvalid.value = 0
            if data is not None:
                break
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 0
        self.busy = False
        assert data is not None, f"register read of {address:#05x} got no response"
        return data


class SoftSource:
    """Soft-bit stream source with random valid gaps."""

    def __init__(self, dut, clk, rng, gap=0.2):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.gap = gap
        self.queue = deque()
        self.sent_beats = 0
        self.offered = False
        self.junk = True
        self.idle()
        cocotb.start_soon(self._run())

    def idle(self):
        self.dut.s_axis_soft_tvalid.value = 0
        self.dut.s_axis_soft_tdata.value = 0
        self.dut.s_axis_soft_tkeep.value = 0
        self.dut.s_axis_soft_tlast.value = 0
        self.dut.s_axis_soft_tuser.value = 0

    def send(self, tag, soft, last=True):
        """Queue the soft bytes of one TB, with TLAST on its last beat unless last is False."""
        soft = bytes(soft)
        count = max(1, -(-len(soft) // SOFT_BYTES))
        for index in range(count):
            chunk = soft[index * SOFT_BYTES:(index + 1) * SOFT_BYTES]
            final = index == count - 1
            keep = FULL_KEEP if not final else (1 << len(chunk)) - 1
            # Fill bytes past TKEEP with noise so that a design that reads them is caught
            junk = bytes(self.rng.getrandbits(8) if self.junk else 0 for _ in range(SOFT_BYTES - len(chunk)))
            data = int.from_bytes(chunk + junk, "little")
            self.queue.append((data, keep, int(final and last), tag))

    def clear(self):
        self.queue.clear()
        self.offered = False
        self.idle()

    @property
    def pending(self):
        return len(self.queue)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            if not self.queue:
                dut.s_axis_soft_tvalid.value = 0
                continue
            # Insert a gap only while no beat is on offer, because TVALID must stay up until taken
            if not self.offered and self.rng.random() < self.gap:
                dut.s_axis_soft_tvalid.value = 0
                continue
            data, keep, last, tag = self.queue[0]
            dut.s_axis_soft_tvalid.value = 1
            dut.s_axis_soft_tdata.value = data
            dut.s_axis_soft_tkeep.value = keep
            dut.s_axis_soft_tlast.value = last
            dut.s_axis_soft_tuser.value = tag
            self.offered = True
            await ReadOnly()
            if _int(dut.s_axis_soft_tready) and _int(self.dut.rst_n):
                self.queue.popleft()
                self.offered = False
                self.sent_beats += 1


class DecodedSink:
    """Decoded-stream sink with random TREADY, one entry per TLAST beat."""

    def __init__(self, dut, clk, rng, ready=0.7, log=None):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.ready = ready
        self.log = log
        self.done = []
        self.errors = []
        self.payload = bytearray()
        self.beats = 0
        self.held = None
        dut.m_axis_dec_tready.value = 0
        cocotb.start_soon(self._run())

    def clear(self):
        self.payload = bytearray()
        self.beats = 0
        self.held = None

    async def wait_for(self, count, cycles=200000):
        """Wait until count commands have ended."""
        for _ in range(cycles):
            if len(self.done) >= count:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"{len(self.done)} of {count} commands ended within {cycles} cycles")

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            ready = int(self.rng.random() < self.ready)
            dut.m_axis_dec_tready.value = ready
            await ReadOnly()
            valid = _int(dut.m_axis_dec_tvalid) and _int(dut.rst_n)

            # Check that a beat on offer stays unchanged until taken
            beat = None
            if valid:
                beat = (_int(dut.m_axis_dec_tdata), _int(dut.m_axis_dec_tkeep), _int(dut.m_axis_dec_tlast),
                        _int(dut.m_axis_dec_tuser))
            if self.held is not None and beat != self.held and _int(dut.rst_n):
                self.errors.append("m_axis_dec beat changed or withdrawn before TREADY")
            self.held = beat if valid and not ready else None
            if not (ready and valid):
                continue
            data, keep, last, _ = beat
            count = bin(keep).count("1")
            if keep != (1 << count) - 1:
                self.errors.append(f"TKEEP {keep:#010x} is not a run of leading bytes")
            if count == 0 and not last:
                self.errors.append("beat without payload and without TLAST")
            self.payload += data.to_bytes(DEC_BYTES, "little")[:count]
            self.beats += 1
            if last:
                entry = unpack_sideband(_int(dut.m_axis_dec_tuser))
                entry.update(payload=bytes(self.payload), beats=self.beats, empty=keep == 0)
                self.done.append(entry)
                if self.log:
                    self.log.info("output: tag %d status %d, %d bytes in %d beats", entry["tag"], entry["status"],
                                  len(entry["payload"]), entry["beats"])
                self.payload = bytearray()
                self.beats = 0


class HarqMemory:
    """AXI4 subordinate for the HARQ buffers, with random latency, backpressure and error ranges."""

    def __init__(self, dut, clk, rng, size=1 << 20, ready=0.7, latency=(2, 20)):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.size = size
        self.ready = ready
        self.latency = latency
        self.memory = bytearray(rng.getrandbits(8) for _ in range(size))
        self.error_ranges = []
        self.error_rules = []
        self.error_events = []
        self.errors = []
        self.reads = []
        self.writes = []
        self.read_data = []
        self.holds = []
        self.observer = None
        self._reset_state()
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        cocotb.start_soon(self._run())

    def _reset_state(self):
        self.cycle = 0
        self.read_beats = deque()
        self.write_addresses = deque()
        self.write_beats = deque()
        self.responses = deque()
        self.read_offered = False
        self.held = {"ar": None, "aw": None}
        self.read_paused = False
        self.write_paused = False

    def beats_read(self, low, high):
        """Read beats passed so far on addresses in [low, high)."""
        return sum(1 for _, address, _ in self.read_data if low <= address < high)

    def in_error(self, address, length):
        return any(address < high and address + length > low for low, high in self.error_ranges)

    def add_error(self, low, high, resp=RESP_SLVERR, reads=True, writes=True, count=None, skip=0, per_beat=False,
                  owner=None):
        """Answer matching bursts with resp, as the lookaside memory's error ranges do."""
        rule = ErrorRange(low, high, resp, reads, writes, count, skip, per_beat, owner)
        self.error_rules.append(rule)
        return rule

    def responses_for(self, address, beats, is_write):
        """Per-beat responses of a burst and the rule that gave them."""
        for rule in self.error_rules:
            if rule.matches(address, 64 * beats, is_write):
                rule.seen += 1
                if rule.seen <= rule.skip:
                    continue
                rule.hits += 1
                return rule.beat_responses(address, beats), rule
        resp = RESP_SLVERR if self.in_error(address, 64 * beats) else RESP_OKAY
        return [resp] * beats, None

    def note_error(self, is_write, address, length, resp, rule):
        self.error_events.append({"cycle": self.cycle, "write": is_write, "addr": address, "length": length,
                                  "resp": resp, "owner": rule.owner if rule is not None else None})

    def hold_responses(self, select, cycles):
        """Give the B response of every write burst that select(burst) picks no earlier than cycles after its
        address was taken. Responses leave in order, so the held ones also hold those behind them."""
        hold = {"select": select, "cycles": cycles, "bursts": []}
        self.holds.append(hold)
        return hold

    def _response_due(self, burst):
        due = self.cycle + self.rng.randint(*self.latency)
        for hold in self.holds:
            if hold["select"](burst):
                hold["bursts"].append(burst)
                due = max(due, burst["aw_cycle"] + hold["cycles"])
        return due

    def _check_burst(self, kind, address, beats, size, burst):
        if size != 6:
            self.errors.append(f"{kind} size {size} at {address:#x}")
        if burst != 1:
            self.errors.append(f"{kind} burst type {burst} at {address:#x}")
        if beats > 16:
            self.errors.append(f"{kind} of {beats} beats at {address:#x}")
        if address % 64:
            self.errors.append(f"{kind} at unaligned address {address:#x}")
        if address // 4096 != (address + 64 * beats - 1) // 4096:
            self.errors.append(f"{kind} at {address:#x} crosses a 4 KB boundary")
        if address + 64 * beats > self.size:
            self.errors.append(f"{kind} at {address:#x} is outside the memory model")

    async def _run(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1

            # Hold every channel idle in reset
            if not _int(dut.rst_n):
                self._reset_state()
                for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid"):
                    getattr(dut, name).value = 0
                continue

            # Drive channel outputs for this cycle
            arready = int(rng.random() < self.ready)
            awready = int(rng.random() < self.ready and not self.write_paused)
            wready = int(rng.random() < self.ready and not self.write_paused)
            dut.m_axi_arready.value = arready
            dut.m_axi_awready.value = awready
            dut.m_axi_wready.value = wready

            # Offer no new read beat while paused, but keep one already on offer until it is taken
            read_beat = None
            offer = self.read_offered or (not self.read_paused and rng.random() < 0.8)
            if self.read_beats and self.read_beats[0][0] <= self.cycle and offer:
                read_beat = self.read_beats[0]
                _, ident, data, resp, last, _, _ = read_beat
                dut.m_axi_rvalid.value = 1
                dut.m_axi_rid.value = ident
                dut.m_axi_rdata.value = data
                dut.m_axi_rresp.value = resp
                dut.m_axi_rlast.value = last
            else:
                dut.m_axi_rvalid.value = 0
            response = None
            if self.responses and self.responses[0]["due"] <= self.cycle:
                response = self.responses[0]
                dut.m_axi_bvalid.value = 1
                dut.m_axi_bid.value = response["id"]
                dut.m_axi_bresp.value = response["resp"]
            else:
                dut.m_axi_bvalid.value = 0

            await ReadOnly()

            # Skip a cycle in which reset falls, because the block drops its requests with rst_n
            if not _int(dut.rst_n):
                self.held = {"ar": None, "aw": None}
                continue

            # Check that requests on offer stay until taken
            for channel in ("ar", "aw"):
                valid = _int(getattr(dut, f"m_axi_{channel}valid"))
                request = _int(getattr(dut, f"m_axi_{channel}addr")) if valid else None
                if self.held[channel] is not None and request != self.held[channel]:
                    self.errors.append(f"{channel.upper()} request at {self.held[channel]:#x} withdrawn before ready")
                taken = arready if channel == "ar" else awready
                self.held[channel] = request if valid and not taken else None

            # Take a read request
            if arready and _int(dut.m_axi_arvalid):
                address = _int(dut.m_axi_araddr)
                beats = _int(dut.m_axi_arlen) + 1
                ident = _int(dut.m_axi_arid)
                self._check_burst("read", address, beats, _int(dut.m_axi_arsize), _int(dut.m_axi_arburst))
                self.reads.append((address, beats))
                beat_resp, rule = self.responses_for(address, beats, False)
                start = max(self.cycle + rng.randint(*self.latency),
                            self.read_beats[-1][0] + 1 if self.read_beats else 0)
                for beat in range(beats):
                    offset = (address + 64 * beat) % self.size
                    data = int.from_bytes(self.memory[offset:offset + 64], "little")
                    self.read_beats.append((start + beat, ident, data, beat_resp[beat], int(beat == beats - 1),
                                            address + 64 * beat, rule))

            # Pass a read beat
            self.read_offered = read_beat is not None
            if read_beat is not None and _int(dut.m_axi_rready):
                self.read_beats.popleft()
                self.read_offered = False
                self.read_data.append((self.cycle, read_beat[5], read_beat[3]))
                if read_beat[3] != RESP_OKAY:
                    self.note_error(False, read_beat[5], 64, read_beat[3], read_beat[6])

            # Take a write request
            if awready and _int(dut.m_axi_awvalid):
                address = _int(dut.m_axi_awaddr)
                beats = _int(dut.m_axi_awlen) + 1
                self._check_burst("write", address, beats, _int(dut.m_axi_awsize), _int(dut.m_axi_awburst))
                beat_resp, rule = self.responses_for(address, beats, True)
                burst = {"addr": address, "beats": beats, "id": _int(dut.m_axi_awid), "resp": max(beat_resp),
                         "rule": rule, "aw_cycle": self.cycle, "data": [], "b_cycle": None, "owner": None}
                self.write_addresses.append(burst)
                if self.observer is not None:
                    self.observer.address(burst)

            # Take a write beat, which may come ahead of its address
            if wready and _int(dut.m_axi_wvalid):
                self.write_beats.append((_int(dut.m_axi_wdata).to_bytes(64, "little"), _int(dut.m_axi_wstrb),
                                         _int(dut.m_axi_wlast)))

            # Pair write beats with their bursts
            while self.write_addresses and self.write_beats:
                burst = self.write_addresses[0]
                data, strobe, last = self.write_beats.popleft()
                burst["data"].append((data, strobe))
                count = len(burst["data"])
                if last != int(count == burst["beats"]):
                    self.errors.append(f"WLAST {last} on beat {count} of {burst['beats']} at {burst['addr']:#x}")
                if count == burst["beats"]:
                    self.write_addresses.popleft()
                    self.writes.append((burst["addr"], burst["beats"]))
                    burst["due"] = self._response_due(burst)
                    self.responses.append(burst)

            # Pass a write response and only then store its data, so that a read ahead of B sees the old bytes
            if response is not None and _int(dut.m_axi_bready):
                self.responses.popleft()
                response["b_cycle"] = self.cycle
                if self.observer is not None:
                    self.observer.before_write(response)
                if response["resp"] == RESP_OKAY:
                    self._store(response)
                else:
                    self.note_error(True, response["addr"], 64 * response["beats"], response["resp"],
                                    response["rule"])
                if self.observer is not None:
                    self.observer.response(response)

            if self.observer is not None:
                self.observer.end_cycle(self.cycle)

    def _store(self, burst):
        for beat, (data, strobe) in enumerate(burst["data"]):
            address = burst["addr"] + 64 * beat
            if address + 64 > self.size:
                continue
            for byte in range(64):
                if strobe >> byte & 1:
                    self.memory[address + byte] = data[byte]


class HarqScoreboard:
    """Ties every HARQ write burst to its command and checks the command's buffers when its TLAST beat appears.

    A burst belongs to a command on its buffers that has not presented its TLAST beat and has not yet written
    those beats. Among several, the command of the newest burst on the same buffers keeps it while the burst
    lies above its last one, because a write-back pass runs in address order, and otherwise the oldest one
    takes it. A command cut short by a DMA error therefore leaves its unwritten beats to the next command. When
    a TLAST beat is first presented, every burst of that command must already have had its B response, and a
    command that ends with status ok must find each buffer equal, bit for bit, to the model's packed buffer in
    the command's format. Beats that a later command has already overwritten are compared as this command left
    them. Every write burst, whatever its response, may set strobes only on the ceil(Ncb b / 8) bytes of a
    buffer, never on the bytes after them up to the end of the stride.
    """

    def __init__(self, dut, memory, log):
        self.dut = dut
        self.memory = memory
        self.log = log
        self.commands = []
        self.problems = []
        self.compared = 0
        self.ordered = 0
        self.strobed = 0
        self.presented = None
        memory.observer = self

    def reset(self):
        self.commands = []
        self.presented = None

    def track(self, desc, want=None):
        """Follow the HARQ buffers of a command about to be pushed; want holds the model's buffers when it must
        end with status ok."""
        if not desc["harq_en"]:
            return None
        tbp = want["tbp"] if want is not None and "tbp" in want else inline_stim.derive(desc)
        if tbp["ERR"]:
            return None
        fmt = tbp["HARQ_FMT"]
        stride = inline_stim.params.harq_stride(tbp["NCB"], fmt)
        length = model_harq.buffer_bytes(tbp["NCB"], fmt)
        buffers = [(desc["harq_addr"] + block * stride, length) for block in range(tbp["C"])]
        entry = {"tag": desc["tag"], "low": desc["harq_addr"], "high": desc["harq_addr"] + tbp["C"] * stride,
                 "buffers": buffers, "want": want["harq"] if want is not None and want.get("harq") else None,
                 "fmt": fmt, "ncb": tbp["NCB"], "stride": stride,
                 "beats": sum(-(-length // 64) for _, length in buffers), "bursts": [], "written": set(),
                 "frozen": {}, "failed": False, "tlast": None, "last_b": None, "compared": False}
        self.commands.append(entry)
        return entry

    def entry(self, tag):
        return next(entry for entry in reversed(self.commands) if entry["tag"] == tag)

    def unseen(self, tags):
        """Problems for tracked commands among tags whose TLAST beat the scoreboard never saw."""
        return [f"tag {entry['tag']}: TLAST beat ended the command but the HARQ scoreboard never saw it"
                for entry in self.commands if entry["tlast"] is None and entry["tag"] in tags]

    def _live(self, low, high):
        return [entry for entry in self.commands
                if entry["tlast"] is None and entry["low"] < high and low < entry["high"]]

    def address(self, burst):
        low = burst["addr"]
        high = low + 64 * burst["beats"]
        beats = set(range(low, high, 64))
        fresh = [entry for entry in self._live(low, high) if not beats & entry["written"]]
        ahead = [entry for entry in fresh if not entry["written"] or low > max(entry["written"])]
        recent = self.recent(low, high)
        owner = recent if any(entry is recent for entry in ahead) else next(iter(ahead or fresh), None)
        if owner is None:
            ended = [entry["tag"] for entry in self.commands if entry["low"] < high and low < entry["high"]]
            where = f"the HARQ buffers of tag {ended[-1]} after its TLAST beat" if ended else "no tracked HARQ buffer"
            self.problems.append(f"write burst at {low:#x} of {burst['beats']} beats, cycle {self.memory.cycle}, "
                                 f"lands on {where}")
            return
        burst["owner"] = owner
        owner["bursts"].append(burst)
        owner["written"] |= beats

    def recent(self, low, high):
        """The command that owns the newest burst on these addresses, since one write-back pass runs unbroken."""
        owners = [entry for entry in self.commands if entry["bursts"] and entry["low"] < high and low < entry["high"]]
        return max(owners, key=lambda entry: entry["bursts"][-1]["aw_cycle"], default=None)

    def before_write(self, burst):
        # Keep the bytes an older command left on beats that a newer command overwrites before its TLAST
        owner = burst["owner"]
        if owner is None or burst["resp"] != RESP_OKAY:
            return
        low = burst["addr"]
        for entry in self.commands:
            if entry is owner:
                break
            if entry["tlast"] is None and entry["low"] < low + 64 * burst["beats"] and low < entry["high"]:
                for address in range(low, low + 64 * burst["beats"], 64):
                    entry["frozen"].setdefault(address, bytes(self.memory.memory[address:address + 64]))

    def response(self, burst):
        owner = burst["owner"]
        if owner is None:
            return
        self._check_strobes(owner, burst)
        owner["last_b"] = burst["b_cycle"]
        if burst["resp"] != RESP_OKAY:
            owner["failed"] = True

    def _check_strobes(self, entry, burst):
        """Report the first byte of a burst written outside the write-back bytes of its command's buffers."""
        self.strobed += 1
        for beat, (_, strobe) in enumerate(burst["data"]):
            address = burst["addr"] + 64 * beat
            for byte in range(64):
                if not strobe >> byte & 1:
                    continue
                where = address + byte
                if any(low <= where < low + length for low, length in entry["buffers"]):
                    continue
                block = (where - entry["low"]) // entry["stride"]
                self.problems.append(f"tag {entry['tag']}: write burst at {burst['addr']:#x} sets the strobe of byte "
                                     f"{where:#x}, byte {where - entry['low'] - block * entry['stride']} of the "
                                     f"stride of buffer {block}, past its {entry['buffers'][0][1]} write-back bytes")
                return

    def end_cycle(self, cycle):
        dut = self.dut
        if not (_int(dut.m_axis_dec_tvalid) and _int(dut.m_axis_dec_tlast)):
            self.presented = None
            return
        sideband = unpack_sideband(_int(dut.m_axis_dec_tuser))
        if self.presented == sideband["tag"]:
            if _int(dut.m_axis_dec_tready):
                self.presented = None
            return
        self.presented = None if _int(dut.m_axis_dec_tready) else sideband["tag"]
        entry = next((entry for entry in self.commands if entry["tlast"] is None and entry["tag"] == sideband["tag"]),
                     None)
        if entry is None:
            return
        entry["tlast"] = cycle
        self._check(entry, sideband["status"], cycle)

    def _check(self, entry, status, cycle):
        name = f"tag {entry['tag']}"
        open_bursts = [burst for burst in entry["bursts"] if burst["b_cycle"] is None or burst["b_cycle"] >= cycle]
        if open_bursts:
            first = open_bursts[0]
            self.problems.append(f"{name}: TLAST beat presented at cycle {cycle} with {len(open_bursts)} of its "
                                 f"{len(entry['bursts'])} HARQ write bursts still without a B response (first at "
                                 f"{first['addr']:#x}, address taken at cycle {first['aw_cycle']})")
        else:
            self.ordered += 1
        if entry["want"] is None or status != 0:
            self.log.info("%s: TLAST at cycle %d, status %d, after the B responses of %d HARQ write bursts, the last "
                          "at cycle %s", name, cycle, status, len(entry["bursts"]), entry["last_b"])
            return
        for block, (address, length) in enumerate(entry["buffers"]):
            seen = bytearray(self.memory.memory[address:address + length])
            for beat, data in entry["frozen"].items():
                if address <= beat < address + length:
                    seen[beat - address:beat - address + 64] = data[:address + length - beat]
            problem = buffer_mismatch(bytes(seen), entry["want"][block], entry["ncb"], entry["fmt"])
            if problem:
                self.problems.append(f"{name}: at its TLAST beat (cycle {cycle}) HARQ buffer {block} at {address:#x} "
                                     f"({model_harq.entry_bits(entry['fmt'])}-bit entries) {problem}")
                return
        self.compared += 1
        entry["compared"] = True
        self.log.info("%s: TLAST at cycle %d, %d HARQ buffers equal the model, last of %d B responses at cycle %s",
                      name, cycle, len(entry["buffers"]), len(entry["bursts"]), entry["last_b"])


def buffer_mismatch(seen, want, ncb, fmt):
    """How packed buffer bytes differ from the model's, or None when they are equal."""
    if seen == want:
        return None
    bits = model_harq.entry_bits(fmt)
    spare = 8 * len(want) - ncb * bits
    if spare and seen[-1] >> (8 - spare):
        return f"has {seen[-1] >> (8 - spare):#x} in the {spare} bits after its last entry, which must be zero"
    got = model_harq.unpack(seen, ncb, fmt)
    expected = model_harq.unpack(want, ncb, fmt)
    wrong = np.flatnonzero(got != expected)
    first = int(wrong[0])
    values = model_harq.expand(np.array([got[first], expected[first]]), fmt)
    return (f"differs from the model's stored buffer at {len(wrong)} of {ncb} entries, first entry {first} (seen "
            f"{int(got[first]):#x} reading {int(values[0])}, expected {int(expected[first]):#x} reading "
            f"{int(values[1])})")


class InlineEnv:
    """Agents and helpers around nrv_ldpc_inline_top."""

    def __init__(self, dut, seed, soft_gap=0.2, dec_ready=0.7):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.clk = start_clock(dut)
        dut.rst_n.value = 0
        self.axil = AxiLiteDriver(dut, self.clk)
        self.source = SoftSource(dut, self.clk, random.Random(seed + 1), soft_gap)
        self.sink = DecodedSink(dut, self.clk, random.Random(seed + 2), dec_ready, self.log)
        self.memory = HarqMemory(dut, self.clk, random.Random(seed + 3))
        self.harq = HarqScoreboard(dut, self.memory, self.log)
        self.reset_errors = []
        self.started = False

    async def reset(self, cycles=8):
        """Pulse rst_n and check that every handshake output is low until the edge that samples it high."""
        dut = self.dut
        self.source.clear()
        self.axil.idle()
        self.harq.reset()
        dut.rst_n.value = 0
        if self.started:
            await ReadOnly()
            high = [name for name in HANDSHAKE_OUTPUTS if _int(getattr(dut, name))]
            if high:
                self.reset_errors.append(f"asserted in the cycle rst_n fell: {', '.join(high)}")
        self.started = True
        for cycle in range(cycles + 1):
            await RisingEdge(self.clk)
            if cycle == cycles:
                dut.rst_n.value = 1
            await ReadOnly()
            high = [name for name in HANDSHAKE_OUTPUTS if _int(getattr(dut, name))]
            if high and cycle > 0:
                self.reset_errors.append(f"asserted during reset: {', '.join(high)}")
        await RisingEdge(self.clk)
        self.sink.clear()

    async def cycles(self, count):
        await ClockCycles(self.clk, count)

    async def start(self, lanes):
        """Reset the block and check its identity registers."""
        await self.reset()
        ident = await self.axil.read(REG_ID)
        caps = await self.axil.read(REG_CAPS)
        assert ident == 0x4E52564C, f"ID reads {ident:#010x}"
        assert caps & 0x1FF == lanes, f"CAPS lane count {caps & 0x1FF}, expected {lanes}"
        assert caps >> 17 & 1, "CAPS does not report the inline variant"
        self.log.info("reset done, CAPS %#010x, seed %d", caps, self.seed)

    async def push(self, desc_word, wait_room=True):
        """Write the 16 command words and push them as one command."""
        while wait_room and (await self.axil.read(REG_CMD_STATUS)) >> 8 & 1:
            await self.cycles(20)
        for index in range(16):
            await self.axil.write(REG_CMD_WORD + 4 * index, (desc_word >> (32 * index)) & 0xFFFFFFFF)
        await self.axil.write(REG_CMD_PUSH, 1)

    async def queued(self):
        return await self.axil.read(REG_CMD_STATUS) & 0x1F

    async def quiesce(self, cycles=300):
        """Wait until the memory model has been idle for the given number of cycles."""
        quiet = 0
        while quiet < cycles:
            memory = self.memory
            busy = memory.read_beats or memory.write_addresses or memory.write_beats or memory.responses
            quiet = 0 if busy else quiet + 1
            await RisingEdge(self.clk)

    async def check(self, expected, base=0, cycles=30000):
        """Wait for every expected command to end and compare in order."""
        try:
            await self.sink.wait_for(base + len(expected), cycles)
        except AssertionError:
            await self.report_stall()
            raise
        await self.quiesce()
        problems = compare(expected, self.sink.done[base:], self.log)
        problems += self.memory.errors + self.sink.errors + self.harq.problems
        problems += self.harq.unseen({entry["tag"] for entry in self.sink.done[base:]})
        for problem in problems:
            self.log.error(problem)
        assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"

    async def report_stall(self):
        """Log where the traffic stands when commands stop ending."""
        dut = self.dut
        memory = self.memory
        self.log.error("stalled: %d soft beats sent, %d waiting, TVALID %d TREADY %d TUSER %d", self.source.sent_beats,
                       self.source.pending, _int(dut.s_axis_soft_tvalid), _int(dut.s_axis_soft_tready),
                       _int(dut.s_axis_soft_tuser))
        self.log.error("stalled: %d reads and %d writes done, %d read beats and %d write bursts open, last reads %s, "
                       "last writes %s", len(memory.reads), len(memory.writes), len(memory.read_beats),
                       len(memory.write_addresses), [hex(a) for a, _ in memory.reads[-4:]],
                       [hex(a) for a, _ in memory.writes[-4:]])
        self.log.error("stalled: %d commands ended, %d output bytes pending, m_axis_dec TVALID %d TLAST %d, "
                       "CMD_STATUS %#x", len(self.sink.done), len(self.sink.payload), _int(dut.m_axis_dec_tvalid),
                       _int(dut.m_axis_dec_tlast), await self.axil.read(REG_CMD_STATUS))

    def harq_buffer(self, address, length):
        return bytes(self.memory.memory[address:address + length])
