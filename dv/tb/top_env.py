"""Lookaside top environment"""
import logging
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import (uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence, uvm_sequencer,
                   uvm_subscriber)

from nrv_model import harq as model_harq
from nrv_model import job as model_job
from nrv_model import params as model_params
from tb.axi_mem import BEAT, OKAY, AxiMemoryAgent, AxiMemoryConfig
from tb.top_jobs import (DMA_ERRORS, IDENTITY_FIELDS, OP_DECODE, PH_SOFT_RD, ST_ABORTED, ST_OK, ST_PARAM_ERR,
                         HarqPredictor, error_phase, failed_records, harq_blocks, harq_layout, parity_problems,
                         predict_encode, tail_pattern, tail_regions, write_regions)

# Register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CAPS = 0x008
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_STAT_JOBS = 0x020
REG_STAT_CBS = 0x024
REG_STAT_CB_FAIL = 0x028
REG_STAT_ITERS = 0x02C
REG_STAT_ERRORS = 0x030
RING_DESC_LO = 0x00
RING_DESC_HI = 0x04
RING_SIZE = 0x08
RING_HEAD = 0x0C
RING_TAIL = 0x10
RING_CPL_LO = 0x14
RING_CPL_HI = 0x18
RING_CPL_HEAD = 0x1C
RING_CPL_TAIL = 0x20
RING_CTRL = 0x24
RING_STATUS = 0x28
RING_ERR_SLOT = 0x2C
RING_ERR_INFO = 0x30
CTRL_ENABLE = 1 << 0
CTRL_ENCODE = 1 << 1
CTRL_ABORT = 1 << 8
CTRL_FLUSH = 1 << 9
STATE_IDLE, STATE_RUNNING, STATE_STOPPED, STATE_ERROR = 0, 1, 2, 3
ID_VALUE = 0x4E52564C
MEMORY_FILL = 0xA5
GUARD = 64
# Error responses this close to the first one of a job may be the one it reports
ERROR_WINDOW = 16
# Stray writes reported one by one before the rest are only counted
STRAY_REPORTS = 8


def ring_register(ring, offset):
    return 0x100 + 0x40 * ring + offset


def strobe_runs(base, strobe):
    """Byte ranges [low, high) of the set bits of one beat's write strobe."""
    if strobe == (1 << BEAT) - 1:
        return [(base, base + BEAT)]
    runs, lane = [], 0
    while lane < BEAT:
        if strobe >> lane & 1:
            start = lane
            while lane < BEAT and strobe >> lane & 1:
                lane += 1
            runs.append((base + start, base + lane))
        else:
            lane += 1
    return runs


def subtract(runs, regions):
    """Parts of the byte ranges runs that lie outside every range of regions."""
    for low, high in sorted(regions):
        left = []
        for start, stop in runs:
            if stop <= low or high <= start:
                left.append((start, stop))
                continue
            if start < low:
                left.append((start, low))
            if high < stop:
                left.append((high, stop))
        runs = left
    return runs


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


class RegisterAgent(uvm_component):
    """AXI4-Lite master on the register port."""

    def __init__(self, name, parent, dut, clk, rng, prefix="s_axil"):
        super().__init__(name, parent)
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, prefix), clk, dut.rst_n, reset_active_level=False)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    def set_backpressure(self, probability):
        channels = (self.master.write_if.aw_channel, self.master.write_if.w_channel,
                    self.master.write_if.b_channel, self.master.read_if.ar_channel, self.master.read_if.r_channel)
        for channel in channels:
            channel.set_pause_generator(pause_generator(self.rng, probability) if probability else None)

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little")

    async def write(self, address, value):
        await self.master.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))


class MemoryAgent(uvm_component):
    """AXI4 memory on the manager port, with a simple bump allocator."""

    def __init__(self, name, parent, dut, clk, rng, prefix="m_axi_", base=0x1_0000_0000):
        super().__init__(name, parent)
        self.model = AxiMemoryAgent(dut, clk, prefix=prefix, rng=rng, config=AxiMemoryConfig())
        self.memory = self.model.memory
        self.memory.fill = MEMORY_FILL
        self.rng = rng
        self.next_free = base

    def allocate(self, length, align=64, offset=0):
        """Reserve length bytes at the given alignment plus offset, with unused guard bytes on both sides."""
        start = -(-(self.next_free + GUARD) // align) * align + offset
        self.next_free = start + length + GUARD
        return start

    def set_traffic(self, read_latency=(1, 1), write_latency=(1, 1), ready=1.0):
        config = self.model.config
        config.read_latency = read_latency
        config.write_latency = write_latency
        config.aw_ready = config.w_ready = config.ar_ready = ready
        config.r_valid = config.b_valid = ready


class JobSequence(uvm_sequence):
    """Posts a list of jobs in order."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class Ring:
    def __init__(self, number, size_log2, desc_base, cpl_base, encode):
        self.number = number
        self.size = 1 << size_log2
        self.size_log2 = size_log2
        self.desc_base = desc_base
        self.cpl_base = cpl_base
        self.encode = encode
        self.head = 0
        self.cpl_tail = 0
        self.items = {}

    def desc_address(self, index):
        return self.desc_base + 64 * (index % self.size)

    def cpl_address(self, index):
        return self.cpl_base + 64 * (index % self.size)


class RingDriver(uvm_driver):
    """Writes descriptors into their rings, advances HEAD and collects completion records."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.record_port = uvm_analysis_port("record_port", self)
        self.changed = Event()
        self.error_irqs = set()
        self.service_task = None

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.post(item)
            self.seq_item_port.item_done()

    async def post(self, item):
        env = self.env
        ring = env.rings[item.ring]
        while ring.head - ring.cpl_tail >= ring.size:
            await self.wait_change()
        item.index = ring.head & 0xFFFF
        ring.items[item.index] = item
        env.scoreboard.expect(item)

        # Write the buffers and the descriptor, then advance HEAD
        for address, data in item.harq_init.items():
            env.memory.memory.write(address, data)
        env.memory.memory.write(ring.desc_address(item.index),
                                model_job.to_bytes(model_job.pack_descriptor(item.desc)))
        ring.head += 1
        await env.registers.write(ring_register(ring.number, RING_HEAD), ring.head & 0xFFFF)
        env.logger.info("posted %s", item)

    async def wait_change(self):
        self.changed.clear()
        await self.changed.wait()

    def start_service(self):
        self.service_task = cocotb.start_soon(self.service())

    def stop_service(self):
        if self.service_task is not None:
            self.service_task.cancel()
            self.service_task = None

    async def service(self):
        """Wait for the interrupt, or poll now and then, and hand every new record to the scoreboard."""
        env = self.env
        irq = env.dut.irq
        while True:
            if not irq.value:
                await First(RisingEdge(irq), Timer(4000, "ns"))
            # Clear the status before reading CPL_HEAD, so that a record landing in between raises it again
            status = await env.registers.read(REG_IRQ_STATUS)
            if status:
                await env.registers.write(REG_IRQ_STATUS, status)
            self.error_irqs |= {ring for ring in range(8) if status >> (8 + ring) & 1}

            # Collect new records and free their slots
            for ring in env.rings.values():
                cpl_head = await env.registers.read(ring_register(ring.number, RING_CPL_HEAD)) & 0xFFFF
                while ring.cpl_tail & 0xFFFF != cpl_head:
                    index = ring.cpl_tail & 0xFFFF
                    raw = env.memory.memory.read(ring.cpl_address(index), 64)
                    self.record_port.write((ring.number, index, raw))
                    ring.cpl_tail += 1
                if ring.items:
                    await env.registers.write(ring_register(ring.number, RING_CPL_TAIL), ring.cpl_tail & 0xFFFF)
            self.changed.set()
            await RisingEdge(env.clk)


class Scoreboard(uvm_subscriber):
    """Checks every record write and the buffers of its job at the moment the record lands."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.expected = {}
        self.last_index = {}
        self.failures = []
        self.done = Event()
        self.records = []
        self.out_bytes = {}
        self.stray_writes = 0
        self.write_backs = {}

    def fail(self, message):
        self.failures.append(message)
        self.logger.error(message)

    def reset(self):
        """Drop every job in flight, as a reset of the block does."""
        for key, item in list(self.expected.items()):
            if not item.completed:
                self.undefined_write_backs(item)
                del self.expected[key]
        self.last_index.clear()

    def expect(self, item):
        key = (item.ring, item.index)
        item.completed = 0
        item.result = None
        item.expected["record"].update(ring=item.ring, desc_index=item.index)
        self.expected[key] = item
        self.out_bytes[key] = 0
        self.done.clear()

    def pending(self, items=None):
        items = self.expected.values() if items is None else items
        return [item for item in items if not item.completed]

    async def wait_all(self, items=None):
        while self.pending(items):
            self.done.clear()
            await self.done.wait()

    # HARQ write-backs, kept per buffer in the order they happen
    def write_back_log(self, base, length):
        log = self.write_backs.get(base)
        if log is None or log["length"] != length:
            log = {"length": length, "images": [], "matched": -1, "skippable": 0}
            self.write_backs[base] = log
        return log

    def note_write_back(self, burst, cycle):
        """Copy a write burst into the image of the write-back it belongs to.

        The bursts of one write-back rise from the start of its buffer and never interleave with another's, so a
        burst at the start of a buffer opens a new image and any other burst extends the open one.
        """
        start = burst["addr"]
        block = next(((base, length) for item in self.pending() for base, length in harq_blocks(item)
                      if base <= start < base + length), None)
        if block is None:
            return
        base, length = block
        log = self.write_back_log(base, length)
        if start == base or not log["images"]:
            log["images"].append({"data": bytearray(length), "mask": bytearray(length), "cycle": cycle,
                                  "resp": OKAY})
        image = log["images"][-1]
        image["resp"] = max(image["resp"], burst["resp"])
        for beat, (word, strobe) in enumerate(burst["data"]):
            raw = word.to_bytes(BEAT, "little")
            address = start + beat * BEAT
            for low, high in strobe_runs(address, strobe):
                low, high = max(low, base), min(high, base + length)
                if low < high:
                    image["data"][low - base:high - base] = raw[low - address:high - address]
                    image["mask"][low - base:high - base] = bytes([1]) * (high - low)

    def undefined_write_backs(self, item):
        """A job that did not complete ok may or may not have written each of its buffers."""
        for base, length in harq_blocks(item):
            self.write_back_log(base, length)["skippable"] += 1

    def take_write_back(self, base, length, expected):
        """The write-back image of a job that completed ok, and whether it equals the expected bytes.

        It is the first image after the one the previous good job on this buffer took, or a later one for
        each job in between that did not complete ok.
        """
        log = self.write_back_log(base, length)
        first = log["matched"] + 1
        window = list(range(first, min(len(log["images"]), first + log["skippable"] + 1)))
        log["skippable"] = 0
        for index in window:
            image = log["images"][index]
            if bytes(image["data"]) == expected and all(image["mask"]) and image["resp"] == OKAY:
                log["matched"] = index
                return image, True
        if not window:
            return None, False
        log["matched"] = window[-1]
        return log["images"][window[0]], False

    # Writes about to land, checked against the buffers of the jobs in flight
    def check_write(self, burst, cycle):
        """Flag a write into a HARQ allocation past its write-back bytes, and any other byte that a write changes
        outside the output and HARQ buffers of the jobs in flight and the completion rings."""
        self.note_write_back(burst, cycle)
        if burst["resp"] != OKAY:
            return
        start = burst["addr"]
        stop = start + BEAT * burst["beats"]
        if any(low <= start < high for low, high in self.env.record_regions):
            return
        pending = self.pending()
        allowed = [region for item in pending for region in write_regions(item)]
        if any(low <= start and stop <= high for low, high in allowed):
            return
        tails = [region for item in pending for region in tail_regions(item)]
        memory = self.env.memory.memory
        for beat, (word, strobe) in enumerate(burst["data"]):
            base = start + beat * BEAT
            stray = subtract(strobe_runs(base, strobe), allowed)
            if not stray:
                continue
            raw = word.to_bytes(BEAT, "little")
            for low, high in stray:
                hit_tail = subtract([(low, high)], tails) != [(low, high)]
                changed = memory.read(low, high - low) != raw[low - base:high - base]
                if hit_tail or changed:
                    self.stray_write(low, high, "a HARQ allocation past its write-back bytes" if hit_tail else
                                     "no buffer of a job in flight", cycle)

    def stray_write(self, low, high, where, cycle):
        self.stray_writes += 1
        if self.stray_writes <= STRAY_REPORTS:
            self.fail(f"write of bytes {low:#x} to {high - 1:#x} at cycle {cycle} lands in {where}")

    # Record writes seen on the memory port
    def memory_write(self, burst, cycle):
        env = self.env
        for ring in env.rings.values():
            low = ring.cpl_base
            if low <= burst["addr"] < low + 64 * ring.size:
                if burst["resp"] == OKAY:
                    self.record_written(ring, (burst["addr"] - low) // 64, burst["data"][0][0], cycle)
                return
        self.count_output(burst)

    def count_output(self, burst):
        if burst["resp"] != OKAY:
            return
        start = burst["addr"]
        stop = start + BEAT * burst["beats"]
        for key, item in self.expected.items():
            if item.completed or not item.out_length:
                continue
            low = item.desc["out_addr"]
            high = low + item.out_length
            if stop <= low or high <= start:
                continue
            for beat, (_, strobe) in enumerate(burst["data"]):
                base = start + beat * BEAT
                for lane in range(BEAT):
                    if strobe >> lane & 1 and low <= base + lane < high:
                        self.out_bytes[key] += 1

    def record_written(self, ring, slot, word, cycle):
        fields = model_job.unpack_record(word)
        index = fields["desc_index"]
        key = (ring.number, index)
        item = self.expected.get(key)
        if item is None:
            self.fail(f"ring {ring.number}: record for index {index} that was never posted")
            return
        if index % ring.size != slot:
            self.fail(f"{item}: record written to slot {slot}")
        previous = self.last_index.get(ring.number)
        if previous is not None and index != (previous + 1) & 0xFFFF:
            self.fail(f"{item}: record follows index {previous} on its ring")
        self.last_index[ring.number] = index
        item.completed += 1
        if item.completed > 1:
            self.fail(f"{item}: completed {item.completed} times")
        item.result = fields
        item.result_cycle = cycle

        # Disarm the job's own error ranges, which a later job on a shared buffer must not meet
        for error in self.env.memory.model.errors:
            if error.owner is item:
                error.count = error.hits
        self.records.append((cycle, item))
        self.check(item, fields)
        if fields["status"] not in (ST_OK, ST_PARAM_ERR):
            self.undefined_write_backs(item)
        self.env.logger.info("record %s status %d at cycle %d", item, fields["status"], cycle)
        self.done.set()

    def check(self, item, fields):
        status = fields["status"]
        expected = item.expected["record"]
        errors = self.job_errors(item, item.result_cycle)
        if status in DMA_ERRORS or (errors and status != ST_ABORTED):
            self.check_dma_error(item, fields, errors)
            return
        if status not in item.allowed:
            self.fail(f"{item}: status {status}, expected one of {sorted(item.allowed)} "
                      f"(phase {fields['phase']})")
            return
        if status in (ST_OK, ST_PARAM_ERR) and expected["status"] == status:
            for name, value in expected.items():
                if fields[name] != value:
                    self.fail(f"{item}: record {name} is {fields[name]:#x}, model {value:#x}")
            item.decoded = tuple(range(item.tbp["C"])) if status == ST_OK else ()
            if status == ST_OK:
                self.check_buffers(item)
                if len(item.allowed) > 1:
                    self.env.predictor.commit(item)
            return
        for name in IDENTITY_FIELDS:
            value = status if name == "status" else expected[name]
            if fields[name] != value:
                self.fail(f"{item}: record {name} is {fields[name]:#x}, expected {value:#x}")
        if item.allowed[status] != fields["phase"]:
            self.fail(f"{item}: phase {fields['phase']}, expected {item.allowed[status]}")

    def job_errors(self, item, cycle):
        """Error responses given to the traffic of a job up to the cycle of its record, as (cycle, phase, resp)."""
        found = []
        for event in self.env.memory.model.error_events:
            if event["cycle"] > cycle or (event["owner"] is not None and event["owner"] is not item):
                continue
            phase = error_phase(item, event)
            if phase is not None:
                found.append((event["cycle"], phase, event["resp"]))
        return found

    def check_dma_error(self, item, fields, errors):
        """Check a record against the first error response of its job, field by field."""
        status = fields["status"]
        if not errors:
            self.fail(f"{item}: status {status} (phase {fields['phase']}) but no transfer of the job failed")
            return
        # A soft-bit read error takes precedence, then HARQ and output errors in the order they happen
        reads = [error for error in errors if error[1] == PH_SOFT_RD]
        ranked = reads or errors
        first = min(cycle for cycle, _, _ in ranked)
        candidates = sorted({(phase, resp) for cycle, phase, resp in ranked if cycle <= first + ERROR_WINDOW})
        if status not in DMA_ERRORS:
            self.fail(f"{item}: status {status} after an error response, expected phase and resp {candidates}")
            return
        if status not in item.allowed or item.allowed[status] not in (None, fields["phase"]):
            self.fail(f"{item}: status {status} phase {fields['phase']} not allowed ({item.allowed})")
        if (fields["phase"], fields["resp"]) not in candidates:
            self.fail(f"{item}: phase {fields['phase']} resp {fields['resp']}, first error of the job gives "
                      f"{candidates}")

        # Compare the other fields with the model under the first error's phase and response
        phase, resp = next((option for option in candidates if option[0] == fields["phase"]), candidates[0])
        options = failed_records(item, phase, resp)
        for record, _ in options:
            record.update(ring=item.ring, desc_index=item.index)
        best, decoded = min(options, key=lambda option: sum(fields[k] != v for k, v in option[0].items()))
        wrong = [f"{name} is {fields[name]:#x}, model {value:#x}" for name, value in best.items()
                 if fields[name] != value]
        if wrong:
            self.fail(f"{item}: record after a DMA error: {', '.join(wrong)}")
        item.decoded = decoded
        self.check_guard(item)

    def check_guard(self, item):
        memory = self.env.memory.memory
        out = item.desc["out_addr"]
        if item.out_length:
            guard = memory.read(out + item.out_length, GUARD) + memory.read(out - GUARD, GUARD)
            if guard != bytes([MEMORY_FILL]) * (2 * GUARD):
                self.fail(f"{item}: bytes next to the output buffer were written")
        self.check_harq_tails(item)

    def check_harq_tails(self, item):
        """The bytes of each HARQ allocation past the write-back bytes still hold their pattern."""
        memory = self.env.memory.memory
        later = [region for other in self.pending() if other is not item for region in write_regions(other)]
        for r, (low, high) in enumerate(tail_regions(item)):
            want = tail_pattern(low, high - low)
            seen = memory.read(low, high - low)
            if seen == want:
                continue
            # Leave out bytes that a later job on a larger buffer may own
            wrong = [low + k for k in range(high - low) if seen[k] != want[k]]
            wrong = [address for address in wrong if subtract([(address, address + 1)], later)]
            if wrong:
                self.fail(f"{item}: {len(wrong)} bytes after HARQ buffer {r} changed, first at {wrong[0]:#x} "
                          f"(write-back ends at {low:#x})")

    def check_harq(self, item):
        """Each HARQ write-back against the model: the packed entries, the zero bits after the last one, the tail.

        A later job on the same buffer may write it again before this job's record lands, so the bytes are taken
        from the write-back itself rather than from memory.
        """
        tbp = item.tbp
        ncb, fmt = tbp["NCB"], tbp["HARQ_FMT"]
        bits = model_harq.entry_bits(fmt)
        stride, length = harq_layout(tbp)
        for r, data in item.expected["harq"].items():
            image, good = self.take_write_back(item.desc["harq_addr"] + r * stride, length, data)
            if good:
                continue
            if image is None:
                self.fail(f"{item}: no write-back of HARQ buffer {r} seen")
                continue
            held = bytes(image["data"])
            covered = sum(image["mask"])
            if covered != length or image["resp"] != OKAY:
                self.fail(f"{item}: write-back of HARQ buffer {r} covers {covered} of {length} bytes, "
                          f"response {image['resp']}")
            seen, want = model_harq.unpack(held, ncb, fmt), model_harq.unpack(data, ncb, fmt)
            wrong = [j for j in range(ncb) if seen[j] != want[j]]
            if wrong:
                j = wrong[0]
                self.fail(f"{item}: HARQ buffer {r} at {bits} bits differs from the model in {len(wrong)} of {ncb} "
                          f"entries, first entry {j} holds {seen[j]:#x} for {want[j]:#x}")
            used = ncb * bits % 8
            if used and held[-1] >> used:
                self.fail(f"{item}: HARQ buffer {r} has bits {held[-1] >> used:#x} after its last entry, not zero")
        self.check_harq_tails(item)

    def check_parity(self, item, output):
        """Every code block the record reports good must satisfy every parity check."""
        fields = item.result
        good = [not fields["fail_map"] >> r & 1 for r in range(item.tbp["C"])]
        for problem in parity_problems(item.desc, item.tbp, output, good, fields["tb_crc_ok"],
                                       item.expected["blocks"]):
            self.fail(f"{item}: {problem}")

    def check_buffers(self, item):
        memory = self.env.memory.memory
        desc = item.desc
        key = (item.ring, item.index)
        output = memory.read(desc["out_addr"], item.out_length)
        if item.opcode == OP_DECODE:
            self.check_parity(item, output)
        if output != item.expected["output"]:
            wrong = sum(a != b for a, b in zip(output, item.expected["output"]))
            self.fail(f"{item}: output differs from the model in {wrong} of {item.out_length} bytes")
        if self.out_bytes[key] != item.out_length:
            self.fail(f"{item}: {self.out_bytes[key]} output bytes written for {item.out_length}")
        self.check_guard(item)
        if item.opcode == OP_DECODE and desc["harq_en"]:
            self.check_harq(item)

    # Records read back by the ring driver
    def write(self, record):
        ring, index, raw = record
        item = self.expected.get((ring, index))
        fields = model_job.unpack_record(int.from_bytes(raw, "little"))
        if item is None or item.result is None:
            self.fail(f"ring {ring}: CPL_HEAD covers index {index} before its record was written")
        elif fields != item.result:
            self.fail(f"{item}: record in memory changed after it was written")

    async def check_counters(self):
        """Statistics counters against the records, so that every code block counts exactly once.

        Valid only for a run without a reset, and with no aborted job, whose decoded blocks are unknown.
        """
        items = [item for item in self.expected.values() if item.completed]
        decode = [item for item in items if item.opcode == OP_DECODE and item.decoded is not None]
        if any(item.decoded is None for item in items if item.opcode == OP_DECODE):
            self.fail("a decode job completed without a known set of decoded code blocks")
        registers = self.env.registers
        await ClockCycles(self.env.clk, 100)
        seen = {name: await registers.read(address) for name, address in
                (("jobs", REG_STAT_JOBS), ("blocks", REG_STAT_CBS), ("unconverged", REG_STAT_CB_FAIL),
                 ("iterations", REG_STAT_ITERS), ("errors", REG_STAT_ERRORS))}
        want = {"jobs": len(items),
                "blocks": sum(len(item.decoded) for item in decode),
                "unconverged": sum(not item.expected["blocks"][r]["converged"] for item in decode
                                   for r in item.decoded),
                "iterations": sum(item.result["iter_sum"] for item in decode),
                "errors": sum(item.result["status"] != ST_OK for item in items)}
        for name, value in want.items():
            if seen[name] != value:
                self.fail(f"statistics: {name} counter reads {seen[name]}, records give {value}")
        self.env.logger.info("statistics: %s", ", ".join(f"{seen[name]} {name}" for name in want))

    def final_check(self):
        for item in self.pending():
            self.fail(f"{item}: never completed")
        violations = self.env.memory.model.violations
        for violation in violations:
            self.fail(f"AXI rule broken: {violation}")
        assert not self.failures, f"{len(self.failures)} scoreboard failures, first: {self.failures[0]}"


class TopEnv(uvm_env):
    """Register, memory and ring agents with the scoreboard for nrv_ldpc_lookaside_top."""

    def __init__(self, name, parent, dut, clk, lanes, seed):
        super().__init__(name, parent)
        self.dut = dut
        self.clk = clk
        self.lanes = lanes
        self.rng = random.Random(seed)
        self.rings = {}
        # Completion rings ever configured, which stay legal write targets while a test checks a ring's
        # records itself
        self.record_regions = []

    def build_phase(self):
        self.registers = RegisterAgent("registers", self, self.dut, self.clk, random.Random(self.rng.random()))
        self.memory = MemoryAgent("memory", self, self.dut, self.clk, random.Random(self.rng.random()))
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = RingDriver("driver", self, self)
        self.scoreboard = Scoreboard("scoreboard", self, self)
        self.predictor = HarqPredictor(self.lanes, random.Random(self.rng.random()))

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.driver.record_port.connect(self.scoreboard.analysis_export)
        self.memory.model.write_listeners.append(self.scoreboard.memory_write)
        self.memory.model.write_checkers.append(self.scoreboard.check_write)

    async def configure_ring(self, number, encode=False, size_log2=3, priority=0):
        ring = self.rings.get(number)
        if ring is None:
            desc_base = self.memory.allocate(64 << size_log2, align=4096)
            cpl_base = self.memory.allocate(64 << size_log2, align=4096)
            ring = Ring(number, size_log2, desc_base, cpl_base, encode)
            self.rings[number] = ring
            self.record_regions.append((cpl_base, cpl_base + (64 << size_log2)))
        write = self.registers.write
        await write(ring_register(number, RING_DESC_LO), ring.desc_base & 0xFFFFFFFF)
        await write(ring_register(number, RING_DESC_HI), ring.desc_base >> 32)
        await write(ring_register(number, RING_CPL_LO), ring.cpl_base & 0xFFFFFFFF)
        await write(ring_register(number, RING_CPL_HI), ring.cpl_base >> 32)
        await write(ring_register(number, RING_SIZE), size_log2)
        await self.enable_ring(number, priority)
        enabled = await self.registers.read(REG_IRQ_ENABLE)
        await write(REG_IRQ_ENABLE, enabled | (0x101 << number))
        return ring

    async def enable_ring(self, number, priority=0):
        ring = self.rings[number]
        ctrl = CTRL_ENABLE | (CTRL_ENCODE if ring.encode else 0) | (priority << 4)
        await self.registers.write(ring_register(number, RING_CTRL), ctrl)

    async def ring_status(self, number):
        return await self.registers.read(ring_register(number, RING_STATUS))

    def place_decode(self, item, ring, unaligned=True):
        """Allocate the buffers of a decode job and work out what it must produce."""
        item.ring = ring
        desc = item.desc
        rng = self.rng
        desc["in_addr"] = self.memory.allocate(len(item.data), offset=rng.randrange(64) if unaligned else 0)
        self.memory.memory.write(desc["in_addr"], item.data)
        desc["out_addr"] = self.memory.allocate(max(desc["A"] // 8, 1),
                                                offset=rng.randrange(64) if unaligned else 0)
        tbp = model_params.derive(desc, self.lanes, OP_DECODE)
        if desc["harq_en"] and not desc.get("harq_addr") and not tbp["ERR"]:
            desc["harq_addr"] = self.memory.allocate(tbp["C"] * harq_layout(tbp)[0])
        self.predictor.predict_decode(item)
        return item

    def allocate_harq(self, desc, buffers=None):
        """Allocate the HARQ buffers of a decode descriptor by the stride of its format and return the address.

        buffers maps code blocks to packed bytes of the format, which are written and taken as the held state.
        """
        tbp = model_params.derive(desc, self.lanes, OP_DECODE)
        assert not tbp["ERR"], f"HARQ buffers for a descriptor with a parameter error ({tbp['error']})"
        stride, _ = harq_layout(tbp)
        base = self.memory.allocate(tbp["C"] * stride)
        for r, data in (buffers or {}).items():
            self.memory.memory.write(base + r * stride, data)
            self.predictor.plant(base + r * stride, data)
        return base

    def place_encode(self, item, ring, unaligned=True):
        item.ring = ring
        desc = item.desc
        rng = self.rng
        desc["in_addr"] = self.memory.allocate(len(item.data), offset=rng.randrange(64) if unaligned else 0)
        self.memory.memory.write(desc["in_addr"], item.data)
        desc["out_addr"] = self.memory.allocate(-(-desc["G"] // 8), offset=rng.randrange(64) if unaligned else 0)
        predict_encode(item, self.lanes)
        return item

    async def run_jobs(self, items):
        await JobSequence("jobs", items).start(self.sequencer)

    async def settle(self, items=None):
        await self.scoreboard.wait_all(items)
        await FallingEdge(self.clk)
