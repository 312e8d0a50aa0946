"""HARQ expander and compressor testbench"""
import random
from collections import deque

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge
from nrv_model import harq

BEAT = 64
GROUP = 64
OKAY, SLVERR, DECERR = 0, 2, 3
FORMATS = (harq.FMT_8, harq.FMT_5, harq.FMT_4)
FORMAT_NAMES = {harq.FMT_8: "8-bit", harq.FMT_5: "5-bit", harq.FMT_4: "4-bit"}


def group_count(ncb):
    return -(-ncb // GROUP)


def to_word(data):
    return int.from_bytes(bytes(data), "little")


def word_bytes(value, count=BEAT):
    return int(value).to_bytes(count, "little")


def group_word(values):
    padded = np.zeros(GROUP, dtype=np.int64)
    padded[:len(values)] = values
    return to_word((padded & 0xFF).astype(np.uint8).tobytes())


def halfway_values(fmt):
    """Magnitudes exactly halfway between two levels of a compressed format."""
    if fmt == harq.FMT_8:
        return []
    levels = harq.LEVELS[fmt]
    return [(low + high) // 2 for low, high in zip(levels, levels[1:]) if (low + high) % 2 == 0]


def random_values(rng, count, fmt):
    """Combined values with levels, halfway points, zero and the end points over-represented."""
    special = [0, 127, -127, 1, -1]
    if fmt != harq.FMT_8:
        special += list(harq.LEVELS[fmt]) + [-v for v in harq.LEVELS[fmt]]
        special += halfway_values(fmt) + [-v for v in halfway_values(fmt)]
    values = [rng.choice(special) if rng.random() < 0.4 else rng.randint(-127, 127) for _ in range(count)]
    return np.array(values, dtype=np.int64)


class Transfer:
    """One request and its data."""

    def __init__(self, number, fmt, ncb, addr):
        self.number = number
        self.fmt = fmt
        self.ncb = ncb
        self.addr = addr
        self.length = harq.buffer_bytes(ncb, fmt)
        self.beats = harq.buffer_beats(ncb, fmt)
        self.groups = group_count(ncb)
        self.resp = OKAY
        self.error_beat = None
        self.group_cycles = []
        self.beat_cycles = []

    def describe(self):
        text = f"transfer {self.number} ({FORMAT_NAMES[self.fmt]}, Ncb {self.ncb}, {self.beats} beats, " \
               f"{self.groups} groups"
        if self.error_beat is not None:
            text += f", response {self.resp} from beat {self.error_beat}"
        return text + ")"


class GearboxBench:
    """Request path shared by both units, and the cycle loop."""

    valid_outputs = ()

    def __init__(self, dut, clk, rng, name, req_ready=0.8, producer=0.8, consumer=0.8, latency=(0, 12),
                 log_every=100):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.name = name
        self.req_ready = req_ready
        self.producer = producer
        self.consumer = consumer
        self.latency = latency
        self.log_every = log_every
        self.cycle = 0
        self.created = 0
        self.next_addr = 0x40_0000
        self.transfers_checked = 0
        self.groups_checked = 0
        self.beats_checked = 0
        self.overlapped = 0
        self.first_cycle_accept = None
        self.force_req_ready = False
        self.clear()

    def clear(self):
        """Forget all traffic, as after a reset of the unit and its peers."""
        self.pending = deque()
        self.forwarded = deque()
        self.accepted = deque()
        self.req_presented = False
        self.held = {}

    # Build transfers

    def make(self, fmt, ncb):
        transfer = Transfer(self.created, fmt, ncb, self.next_addr)
        self.created += 1
        self.next_addr += harq.stride(ncb, fmt) + 64 * self.rng.randint(0, 3)
        return transfer

    def submit(self, transfer):
        self.pending.append(transfer)
        return transfer

    def idle(self):
        return not (self.pending or self.forwarded or self.accepted)

    def go(self, probability):
        return probability >= 1.0 or self.rng.random() < probability

    # Drive and sample the ports

    def drive_requests(self):
        dut = self.dut
        if self.pending and (self.req_presented or self.go(self.producer)):
            transfer = self.pending[0]
            dut.s_req_addr.value = transfer.addr
            dut.s_req_len.value = transfer.length
            dut.s_req_fmt.value = transfer.fmt
            dut.s_req_ncb.value = transfer.ncb
            self.req_presented = True
        else:
            self.req_presented = False
        dut.s_req_valid.value = int(self.req_presented)
        dut.m_req_ready.value = int(self.force_req_ready or self.go(self.req_ready))

    def sample_requests(self):
        dut = self.dut
        if self.req_presented and dut.s_req_ready.value == 1:
            transfer = self.pending.popleft()
            self.forwarded.append(transfer)
            self.req_presented = False
            self.on_request(transfer)
            if self.first_cycle_accept is None:
                self.first_cycle_accept = self.cycle
        valid = dut.m_req_valid.value == 1
        self.check_held("m_req", valid, ("addr", "len"))
        if valid and dut.m_req_ready.value != 1:
            self.hold("m_req", ("addr", "len"))
        elif valid:
            addr = int(dut.m_req_addr.value)
            length = int(dut.m_req_len.value)
            assert self.forwarded, f"{self.name}: m_req with no request taken at s_req (addr {addr:#x})"
            transfer = self.forwarded.popleft()
            assert (addr, length) == (transfer.addr, transfer.length), \
                f"{self.name}: {transfer.describe()} forwarded as addr {addr:#x} len {length}, " \
                f"expected addr {transfer.addr:#x} len {transfer.length}"
            if self.accepted:
                self.overlapped += 1
            self.accepted.append(transfer)
            self.on_accept(transfer)

    def check_held(self, port, valid, fields):
        """Check that a stalled output keeps its valid and payload."""
        dut = self.dut
        previous = self.held.pop(port, None)
        if previous is not None:
            assert valid, f"{self.name}: {port}_valid dropped before it was accepted at cycle {self.cycle}"
            now = tuple(int(getattr(dut, f"{port}_{field}").value) for field in fields)
            assert now == previous, f"{self.name}: {port} payload changed while stalled at cycle {self.cycle}"

    def hold(self, port, fields):
        self.held[port] = tuple(int(getattr(self.dut, f"{port}_{field}").value) for field in fields)

    async def step(self):
        """Drive one cycle, then record the transfers of the coming clock edge."""
        self.drive_requests()
        self.drive_data()
        await ReadOnly()
        self.sample_requests()
        self.sample_data()
        await RisingEdge(self.clk)
        self.cycle += 1

    async def run_until_idle(self, limit):
        start = self.cycle
        while not self.idle():
            await self.step()
            assert self.cycle - start < limit, f"{self.name}: traffic did not finish in {limit} cycles " \
                                               f"({len(self.accepted)} transfers still owed)"

    def finished(self, transfer):
        assert self.accepted and self.accepted[0] is transfer, \
            f"{self.name}: {transfer.describe()} ended before the DMA client took its request"
        self.accepted.popleft()
        self.transfers_checked += 1
        if self.transfers_checked % self.log_every == 0:
            self.report()

    def report(self):
        self.dut._log.info("%s: %d transfers, %d groups and %d beats checked by cycle %d", self.name,
                           self.transfers_checked, self.groups_checked, self.beats_checked, self.cycle)

    # Reset with the peers

    def drive_idle(self):
        dut = self.dut
        dut.s_req_valid.value = 0
        dut.s_req_addr.value = 0
        dut.s_req_len.value = 0
        dut.s_req_fmt.value = 0
        dut.s_req_ncb.value = 0
        dut.m_req_ready.value = 0
        self.drive_data_idle()

    def outputs_high(self):
        return [name for name in self.valid_outputs if getattr(self.dut, name).value != 0]

    async def reset_cut(self, cycles=4):
        """Reset with the peers, checking every VALID and READY output until the edge that samples rst_n high."""
        dut = self.dut
        self.clear()
        self.drive_idle()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.clk)
            self.cycle += 1
            await ReadOnly()
            high = self.outputs_high()
            assert not high, f"{self.name}: {high} high during reset"
        await RisingEdge(self.clk)
        self.cycle += 1
        dut.rst_n.value = 1
        await ReadOnly()
        high = self.outputs_high()
        assert not high, f"{self.name}: {high} high in the cycle that releases reset"
        await RisingEdge(self.clk)
        self.cycle += 1

    async def first_cycle_access(self, transfer):
        """Present a request in the first cycle after reset, with the DMA client ready, and require it taken."""
        self.force_req_ready = True
        self.req_presented = True
        self.first_cycle_accept = None
        start = self.cycle
        self.submit(transfer)
        await self.step()
        self.force_req_ready = False
        assert self.first_cycle_accept == start, f"{self.name}: request refused in the first cycle after reset"


class ExpandBench(GearboxBench):
    """nrv_harq_expand between a DMA read client model and a combiner with random ready."""

    valid_outputs = ("s_req_ready", "m_req_valid", "s_rd_ready", "m_grp_valid")

    def clear(self):
        super().clear()
        self.fetches = deque()
        self.rd_beat = 0
        self.rd_presented = False
        self.expected = deque()
        self.group = 0

    def make(self, fmt, ncb, payload=None, error=None):
        """A fetch of a stored buffer, random entries unless given, with garbage after the last entry.

        error is (beat, code): the bytes of that beat are replaced by garbage and the code comes on the last beat.
        """
        transfer = super().make(fmt, ncb)
        rng = self.rng
        if payload is None:
            payload = bytes(rng.getrandbits(8) for _ in range(transfer.length))
        payload = bytearray(payload[:transfer.length])
        assert len(payload) == transfer.length
        bits = harq.entry_bits(fmt)
        spare = transfer.length * 8 - ncb * bits
        if spare:
            payload[-1] |= (rng.getrandbits(spare) << (8 - spare)) & 0xFF
        data = payload + bytes(rng.getrandbits(8) for _ in range(transfer.beats * BEAT - transfer.length))
        if error is not None:
            beat, code = error
            beat = min(beat, transfer.beats - 1)
            data[beat * BEAT:(beat + 1) * BEAT] = bytes(rng.getrandbits(8) for _ in range(BEAT))
            transfer.error_beat = beat
            transfer.resp = code
        transfer.data = bytes(data)
        transfer.words = [to_word(data[i * BEAT:(i + 1) * BEAT]) for i in range(transfer.beats)]
        transfer.values = harq.load(transfer.data, ncb, fmt)
        return transfer

    def add(self, fmt, ncb, payload=None, error=None):
        return self.submit(self.make(fmt, ncb, payload, error))

    def on_request(self, transfer):
        self.expected.append(transfer)

    def on_accept(self, transfer):
        low, high = self.latency
        transfer.ready_cycle = self.cycle + 1 + self.rng.randint(low, high)
        self.fetches.append(transfer)

    def idle(self):
        return super().idle() and not self.expected

    def drive_data_idle(self):
        dut = self.dut
        dut.s_rd_valid.value = 0
        dut.s_rd_data.value = 0
        dut.s_rd_last.value = 0
        dut.s_rd_resp.value = 0
        dut.m_grp_ready.value = 0

    def drive_data(self):
        dut = self.dut
        fetch = self.fetches[0] if self.fetches else None
        present = self.rd_presented or (fetch is not None and self.cycle >= fetch.ready_cycle and
                                        self.go(self.producer))
        if present and not self.rd_presented:
            last = self.rd_beat == fetch.beats - 1
            dut.s_rd_data.value = fetch.words[self.rd_beat]
            dut.s_rd_last.value = int(last)
            dut.s_rd_resp.value = fetch.resp if last else OKAY
        self.rd_presented = present
        dut.s_rd_valid.value = int(present)
        dut.m_grp_ready.value = int(self.go(self.consumer))

    def sample_data(self):
        dut = self.dut
        if self.rd_presented and dut.s_rd_ready.value == 1:
            fetch = self.fetches[0]
            fetch.beat_cycles.append(self.cycle)
            self.rd_beat += 1
            self.rd_presented = False
            if self.rd_beat == fetch.beats:
                self.fetches.popleft()
                self.rd_beat = 0

        valid = dut.m_grp_valid.value == 1
        self.check_held("m_grp", valid, ("data", "last", "resp"))
        if not valid:
            return
        if dut.m_grp_ready.value != 1:
            self.hold("m_grp", ("data", "last", "resp"))
            return
        assert self.expected, f"{self.name}: group out at cycle {self.cycle} with no transfer requested"
        transfer = self.expected[0]
        index = self.group
        last = dut.m_grp_last.value == 1
        where = f"{self.name}: {transfer.describe()} group {index}"
        assert last == (index == transfer.groups - 1), f"{where}: m_grp_last is {int(last)}"
        if last:
            resp = int(dut.m_grp_resp.value)
            assert resp == transfer.resp, f"{where}: m_grp_resp {resp}, expected {transfer.resp}"

        # Compare the entries below Ncb
        count = min(GROUP, transfer.ncb - index * GROUP)
        seen = np.frombuffer(word_bytes(dut.m_grp_data.value), dtype=np.int8)[:count].astype(np.int64)
        want = transfer.values[index * GROUP:index * GROUP + count]
        if not np.array_equal(seen, want):
            bad = np.flatnonzero(seen != want)
            entries = ", ".join(f"entry {index * GROUP + i}: {seen[i]} for {want[i]}" for i in bad[:6])
            raise AssertionError(f"{where}: {len(bad)} of {count} entries differ ({entries})")
        transfer.group_cycles.append(self.cycle)
        self.groups_checked += 1
        self.group += 1
        if last:
            self.beats_checked += transfer.beats
            self.expected.popleft()
            self.group = 0
            self.finished(transfer)


class CompressBench(GearboxBench):
    """nrv_harq_compress between a combiner with random valid and a DMA write client model."""

    valid_outputs = ("s_req_ready", "m_req_valid", "s_grp_ready", "m_wr_valid")

    def clear(self):
        super().clear()
        self.sources = deque()
        self.group = 0
        self.grp_presented = False
        self.writes = deque()
        self.written = bytearray()

    def make(self, fmt, ncb, values=None):
        """A write-back of the given combined values, random ones unless given."""
        transfer = super().make(fmt, ncb)
        if values is None:
            values = random_values(self.rng, ncb, fmt)
        transfer.values = np.asarray(values, dtype=np.int64)
        assert len(transfer.values) == ncb
        transfer.packed = harq.store(transfer.values, fmt)
        transfer.words = [group_word(transfer.values[g * GROUP:(g + 1) * GROUP]) for g in range(transfer.groups)]
        return transfer

    def add(self, fmt, ncb, values=None):
        return self.submit(self.make(fmt, ncb, values))

    def on_request(self, transfer):
        self.sources.append(transfer)

    def on_accept(self, transfer):
        self.writes.append(transfer)

    def idle(self):
        return super().idle() and not self.sources and not self.writes

    def drive_data_idle(self):
        dut = self.dut
        dut.s_grp_valid.value = 0
        dut.s_grp_data.value = 0
        dut.s_grp_last.value = 0
        dut.m_wr_ready.value = 0

    def drive_data(self):
        dut = self.dut
        source = self.sources[0] if self.sources else None
        present = self.grp_presented or (source is not None and self.go(self.producer))
        if present and not self.grp_presented:
            dut.s_grp_data.value = source.words[self.group]
            dut.s_grp_last.value = int(self.group == source.groups - 1)
        self.grp_presented = present
        dut.s_grp_valid.value = int(present)
        dut.m_wr_ready.value = int(bool(self.writes) and self.go(self.consumer))

    def sample_data(self):
        dut = self.dut
        if self.grp_presented and dut.s_grp_ready.value == 1:
            source = self.sources[0]
            source.group_cycles.append(self.cycle)
            self.grp_presented = False
            self.group += 1
            if self.group == source.groups:
                self.sources.popleft()
                self.group = 0

        valid = dut.m_wr_valid.value == 1
        self.check_held("m_wr", valid, ("data", "last"))
        if not valid:
            return
        if dut.m_wr_ready.value != 1:
            self.hold("m_wr", ("data", "last"))
            return
        transfer = self.writes[0]
        index = len(self.written) // BEAT
        last = dut.m_wr_last.value == 1
        where = f"{self.name}: {transfer.describe()} beat {index}"
        assert last == (index == transfer.beats - 1), f"{where}: m_wr_last is {int(last)}"
        self.written += word_bytes(dut.m_wr_data.value)
        transfer.beat_cycles.append(self.cycle)
        self.beats_checked += 1
        if not last:
            return

        # Compare every byte that the write-back covers, with the zero bits after the last entry
        assert len(transfer.group_cycles) == transfer.groups, \
            f"{where}: last beat out after {len(transfer.group_cycles)} of {transfer.groups} groups"
        seen = bytes(self.written[:transfer.length])
        if seen != transfer.packed:
            bad = next(i for i in range(transfer.length) if seen[i] != transfer.packed[i])
            bits = harq.entry_bits(transfer.fmt)
            first, last = bad * 8 // bits, min((bad * 8 + 7) // bits, transfer.ncb - 1)
            raise AssertionError(f"{where}: byte {bad} is {seen[bad]:#04x}, expected {transfer.packed[bad]:#04x} "
                                 f"(entries {first} to {last}, values {transfer.values[first:last + 1].tolist()})")
        self.groups_checked += transfer.groups
        self.written = bytearray()
        self.writes.popleft()
        self.finished(transfer)


def make_bench(kind, dut, clk, seed, name, **options):
    bench_class = {"expand": ExpandBench, "compress": CompressBench}[kind]
    return bench_class(dut, clk, random.Random(seed), name, **options)
