"""AXI4 memory agent"""
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

BEAT = 64
PAGE = 4096
OKAY, SLVERR, DECERR = 0, 2, 3


class SparseMemory:
    """Byte memory in 4 KB pages, filled on first touch."""

    def __init__(self, fill=0xA5):
        self.fill = fill
        self.pages = {}

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = bytearray([self.fill]) * PAGE
            self.pages[number] = page
        return page

    def read(self, addr, length):
        out = bytearray()
        while length:
            offset = addr % PAGE
            take = min(length, PAGE - offset)
            out += self._page(addr // PAGE)[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data):
        data = bytes(data)
        while data:
            offset = addr % PAGE
            take = min(len(data), PAGE - offset)
            self._page(addr // PAGE)[offset:offset + take] = data[:take]
            addr += take
            data = data[take:]

    def write_beat(self, addr, data, strobe):
        raw = data.to_bytes(BEAT, "little")
        page = self._page(addr // PAGE)
        offset = addr % PAGE
        for lane in range(BEAT):
            if (strobe >> lane) & 1:
                page[offset + lane] = raw[lane]


class ErrorRange:
    """Address range that answers with an error response.

    skip passes that many matching bursts before the range starts to fail, count limits the failing bursts,
    and per_beat fails only the read beats that touch the range, leaving the other beats of the burst OKAY.
    owner names the job that the error belongs to, for scoreboards that attribute errors.
    """

    def __init__(self, low, high, resp=SLVERR, reads=True, writes=True, count=None, skip=0, per_beat=False,
                 owner=None):
        self.low = low
        self.high = high
        self.resp = resp
        self.reads = reads
        self.writes = writes
        self.count = count
        self.skip = skip
        self.per_beat = per_beat
        self.owner = owner
        self.seen = 0
        self.hits = 0

    def matches(self, addr, length, is_write):
        if self.count is not None and self.hits >= self.count:
            return False
        if (is_write and not self.writes) or (not is_write and not self.reads):
            return False
        return addr < self.high and self.low < addr + length

    def beat_responses(self, addr, beats):
        """Response of every beat of a matching read burst."""
        if not self.per_beat:
            return [self.resp] * beats
        return [self.resp if addr + BEAT * beat < self.high and self.low < addr + BEAT * (beat + 1) else OKAY
                for beat in range(beats)]


class AxiMemoryConfig:
    """Latency and backpressure settings, changeable while traffic runs."""

    def __init__(self, read_latency=(1, 1), write_latency=(1, 1), aw_ready=1.0, w_ready=1.0, ar_ready=1.0,
                 r_valid=1.0, b_valid=1.0):
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.aw_ready = aw_ready
        self.w_ready = w_ready
        self.ar_ready = ar_ready
        self.r_valid = r_valid
        self.b_valid = b_valid


class AxiMemoryAgent:
    """AXI4 subordinate on a prefixed set of manager ports, with latency, pauses and error ranges.

    Write data lands in memory when its B response is accepted. Checkers are called just before it lands and
    listeners just after.
    """

    def __init__(self, dut, clk, prefix="m_axi_", rng=None, memory=None, config=None, log=None):
        self.dut = dut
        self.clk = clk
        self.prefix = prefix
        self.rng = rng or random.Random(1)
        self.memory = memory or SparseMemory()
        self.config = config or AxiMemoryConfig()
        self.log = log or dut._log
        self.errors = []
        self.error_events = []
        self.holds = []
        self.write_listeners = []
        self.write_checkers = []
        self.read_log = []
        self.write_log = []
        self.violations = []
        self.cycle = 0
        self.max_reads_in_flight = 0
        self.max_writes_in_flight = 0
        self.read_beats = 0
        self.write_beats = 0
        self.handles = {}
        self.driven = {}
        self._clear()
        self._drive_idle()
        self._task = cocotb.start_soon(self._run())

    def _signal(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, self.prefix + name)
        return handle

    def _put(self, name, value):
        # Write a port only when its value changes, because every write is a call into the simulator. Only this
        # agent drives these ports.
        if self.driven.get(name) != value:
            self.driven[name] = value
            self._signal(name).value = value

    def _clear(self):
        self.reads = deque()
        self.read_burst = None
        self.write_addresses = deque()
        self.write_data = []
        self.responses = deque()
        self.response = None
        self.read_shown = False
        self.response_shown = False

    def _drive_idle(self):
        for name in ("awready", "wready", "arready", "rvalid", "bvalid", "rlast"):
            self._put(name, 0)
        for name in ("rid", "rresp", "bid", "bresp"):
            self._put(name, 0)
        self._put("rdata", 0)

    def add_error(self, low, high, resp=SLVERR, reads=True, writes=True, count=None, skip=0, per_beat=False,
                  owner=None):
        error = ErrorRange(low, high, resp, reads, writes, count, skip, per_beat, owner)
        self.errors.append(error)
        return error

    def clear_errors(self):
        self.errors.clear()

    def hold_writes(self, low, high, cycles):
        """Give the B response of every write burst that starts in [low, high) no earlier than cycles after its
        address was taken. Responses leave in order, so a held one also holds those behind it."""
        hold = {"low": low, "high": high, "cycles": cycles, "bursts": []}
        self.holds.append(hold)
        return hold

    def _response_due(self, burst):
        due = self.cycle + self._latency(self.config.write_latency)
        for hold in self.holds:
            if hold["low"] <= burst["addr"] < hold["high"]:
                hold["bursts"].append(burst)
                due = max(due, burst["aw_cycle"] + hold["cycles"])
        return due

    def _response_for(self, addr, beats, is_write):
        """Per-beat responses of a burst and the error range that gave them."""
        for error in self.errors:
            if error.matches(addr, beats * BEAT, is_write):
                error.seen += 1
                if error.seen <= error.skip:
                    continue
                error.hits += 1
                return error.beat_responses(addr, beats), error
        return [OKAY] * beats, None

    def _latency(self, bounds):
        return self.rng.randint(bounds[0], bounds[1])

    def _check_burst(self, kind, addr, beats, size, burst):
        if size != 6 or burst != 1:
            self.violations.append(f"{kind} at {addr:#x}: size {size} burst {burst}")
        if addr // PAGE != (addr + beats * BEAT - 1) // PAGE:
            self.violations.append(f"{kind} at {addr:#x} of {beats} beats crosses 4 KB")
        if addr % BEAT:
            self.violations.append(f"{kind} at {addr:#x} not beat-aligned")

    def in_flight(self):
        return len(self.reads) + (self.read_burst is not None), len(self.write_addresses) + len(self.responses)

    async def _run(self):
        rst_n = self.dut.rst_n
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            if not rst_n.value:
                self._clear()
                self._drive_idle()
                continue
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive(self):
        config = self.config
        rng = self.rng
        put = self._put
        put("awready", int(rng.random() < config.aw_ready))
        put("wready", int(bool(self.write_addresses) and rng.random() < config.w_ready))
        put("arready", int(rng.random() < config.ar_ready))

        # Choose the next read beat
        if self.read_burst is None:
            heads = {}
            for entry in self.reads:
                heads.setdefault(entry["id"], entry)
            due = [entry for entry in heads.values() if entry["due"] <= self.cycle]
            if due:
                self.read_burst = rng.choice(due)
                self.reads.remove(self.read_burst)
        burst = self.read_burst
        if burst is not None and (self.read_shown or rng.random() < config.r_valid):
            self.read_shown = True
            beat = burst["next"]
            addr = burst["addr"] + beat * BEAT
            put("rvalid", 1)
            put("rid", burst["id"])
            put("rdata", int.from_bytes(self.memory.read(addr, BEAT), "little"))
            put("rresp", burst["beat_resp"][beat])
            put("rlast", int(beat == burst["beats"] - 1))
        else:
            put("rvalid", 0)

        # Choose the next write response
        if self.response is None and self.responses and self.responses[0]["due"] <= self.cycle:
            self.response = self.responses.popleft()
        if self.response is not None and (self.response_shown or rng.random() < config.b_valid):
            self.response_shown = True
            put("bvalid", 1)
            put("bid", self.response["id"])
            put("bresp", self.response["resp"])
        else:
            put("bvalid", 0)

    def _sample(self):
        signal = self._signal

        # Accept a read address
        if signal("arvalid").value and signal("arready").value:
            addr = int(signal("araddr").value)
            beats = int(signal("arlen").value) + 1
            self._check_burst("read", addr, beats, int(signal("arsize").value), int(signal("arburst").value))
            beat_resp, error = self._response_for(addr, beats, False)
            self.reads.append({"id": int(signal("arid").value), "addr": addr, "beats": beats, "next": 0,
                               "beat_resp": beat_resp, "error": error,
                               "due": self.cycle + self._latency(self.config.read_latency)})
            self.read_log.append((self.cycle, addr, beats, max(beat_resp)))

        # Send a read beat and note an error response as the manager takes it
        if signal("rvalid").value and signal("rready").value:
            burst = self.read_burst
            resp = burst["beat_resp"][burst["next"]]
            if resp != OKAY:
                self.error_events.append({"cycle": self.cycle, "write": False, "addr": burst["addr"] + BEAT *
                                          burst["next"], "length": BEAT, "resp": resp,
                                          "owner": burst["error"].owner})
            burst["next"] += 1
            self.read_beats += 1
            self.read_shown = False
            if burst["next"] == burst["beats"]:
                self.read_burst = None

        # Accept a write address
        if signal("awvalid").value and signal("awready").value:
            addr = int(signal("awaddr").value)
            beats = int(signal("awlen").value) + 1
            self._check_burst("write", addr, beats, int(signal("awsize").value), int(signal("awburst").value))
            beat_resp, error = self._response_for(addr, beats, True)
            self.write_addresses.append({"id": int(signal("awid").value), "addr": addr, "beats": beats,
                                         "resp": max(beat_resp), "error": error, "aw_cycle": self.cycle,
                                         "b_cycle": None})

        # Accept a write beat
        if signal("wvalid").value and signal("wready").value:
            burst = self.write_addresses[0]
            beat = len(self.write_data)
            data = int(signal("wdata").value)
            strobe = int(signal("wstrb").value)
            last = int(signal("wlast").value)
            self.write_data.append((data, strobe))
            self.write_beats += 1
            if last != (beat == burst["beats"] - 1):
                self.violations.append(f"write at {burst['addr']:#x}: WLAST on beat {beat} of {burst['beats']}")
            if beat == burst["beats"] - 1:
                self.write_addresses.popleft()
                burst["data"] = self.write_data
                burst["due"] = self._response_due(burst)
                self.write_data = []
                self.responses.append(burst)

        # Retire a write response
        if signal("bvalid").value and signal("bready").value:
            burst = self.response
            burst["b_cycle"] = self.cycle
            self.response = None
            self.response_shown = False

            # Apply the data with its response, so that a read racing ahead of B sees the old bytes
            for checker in self.write_checkers:
                checker(burst, self.cycle)
            if burst["resp"] == OKAY:
                for index, (word, mask) in enumerate(burst["data"]):
                    self.memory.write_beat(burst["addr"] + index * BEAT, word, mask)
            self.write_log.append((self.cycle, burst["addr"], burst["beats"], burst["resp"]))
            if burst["resp"] != OKAY:
                self.error_events.append({"cycle": self.cycle, "write": True, "addr": burst["addr"],
                                          "length": BEAT * burst["beats"], "resp": burst["resp"],
                                          "owner": burst["error"].owner})
            for listener in self.write_listeners:
                listener(burst, self.cycle)

        reads, writes = self.in_flight()
        self.max_reads_in_flight = max(self.max_reads_in_flight, reads)
        self.max_writes_in_flight = max(self.max_writes_in_flight, writes)
