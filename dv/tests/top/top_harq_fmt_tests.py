"""Lookaside top HARQ format tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nrv_model import harq as model_harq
from nrv_model import params as model_params
from tb.axi_mem import BEAT, DECERR, SLVERR
from tb.top_env import (CTRL_ABORT, ID_VALUE, MEMORY_FILL, REG_ID, REG_IRQ_ENABLE, RING_CTRL, STATE_RUNNING,
                        ring_register)
from tb.top_jobs import (FMT_4, FMT_5, FMT_8, PH_HARQ_RD, ST_ABORTED, ST_OK, ST_PARAM_ERR, ST_RD_ERR,
                         decode_descriptor, sizes_at)
from top_base import TopTest

BG1, BG2 = 0, 1
FORMATS = (FMT_8, FMT_5, FMT_4)
COMPRESSED = (FMT_5, FMT_4)
RESPONSES = {SLVERR: "SLVERR", DECERR: "DECERR"}
STATUS_BUSY = 1 << 4


def bits(fmt):
    return model_harq.entry_bits(fmt)


def lbrm_size(ncb):
    """tbs_lbrm that gives this Ncb for a one-block TB, or None."""
    for tbs in range(2 * ncb // 3 - 2, 2 * ncb // 3 + 3):
        if tbs > 0 and 3 * tbs // 2 == ncb:
            return tbs
    return None


def straddling_sizes(bg2, a, lanes):
    """Limited-buffer Ncb values of a one-block TB whose last 5-bit entry straddles a beat and whose last 4-bit
    entry ends inside a byte, with the tbs_lbrm of each."""
    sizes = model_params.code_block_sizes(a, bg2)
    zc = sizes["zc"]
    n = (50 if bg2 else 66) * zc
    found = []
    for ncb in range(sizes["k"] - 2 * zc, n):
        tbs = lbrm_size(ncb)
        if ncb % 2 and 5 * ncb % 512 in (1, 2, 3, 4) and tbs is not None and zc <= lanes:
            found.append((ncb, tbs))
    return found


class Process:
    """One HARQ process: a TB, its size and format, and its buffers once allocated."""

    def __init__(self, name, bg2, a, g, fmt, tb, qm=2, ncb=None, tbs_lbrm=0):
        self.name = name
        self.bg2 = bg2
        self.a = a
        self.g = g
        self.fmt = fmt
        self.tb = tb
        self.fields = dict(qm=qm, lbrm_en=int(bool(tbs_lbrm)), tbs_lbrm=tbs_lbrm)
        self.ncb = ncb
        self.address = 0
        self.transmissions = 0


class HarqFormatTest(TopTest):
    """Shared steps of the HARQ format tests."""

    watchdog_cycles = 200_000

    # Processes and their transmissions
    def process(self, name, bg2, zc, fmt, limited=True, rate=0.55, qm=2):
        """A process of a one-block TB at lifting size zc with filler bits, on a limited buffer when asked."""
        sizes = [a for a in sizes_at(bg2, zc, self.lanes) if model_params.code_block_sizes(a, bg2)["f"] >= 8]
        a = self.rng.choice(sizes)
        ncb, tbs = None, 0
        choices = straddling_sizes(bg2, a, self.lanes) if limited else []
        if choices:
            ncb, tbs = self.rng.choice(choices)
        base = ncb if ncb else (50 if bg2 else 66) * zc
        g = max(2 * qm, int(base * rate) // qm * qm)
        return Process(name, bg2, a, g, fmt, self.tb_bytes(a), qm=qm, ncb=ncb, tbs_lbrm=tbs)

    def transmit(self, ring, process, rv, new_data=None, sigma=16.0, allowed=None, name=None):
        """The next transmission of a process as a placed decode job."""
        if new_data is None:
            new_data = int(process.transmissions == 0)
        item = self.decode_job(ring, process.bg2, process.a, process.g, tb=process.tb, rv=rv, new_data=new_data,
                               harq_en=1, harq_fmt=process.fmt, harq_addr=process.address, sigma=sigma,
                               name=name or f"{process.name}-rv{rv}", allowed=allowed, **process.fields)
        tbp = item.tbp
        assert not tbp["ERR"], f"{item}: {tbp['error']}"
        if process.ncb:
            assert tbp["NCB"] == process.ncb, f"{item}: Ncb {tbp['NCB']}, wanted {process.ncb}"
        process.address = item.desc["harq_addr"]
        process.transmissions += 1
        return item

    def describe(self, item):
        tbp = item.tbp
        return (f"BG{2 if tbp['BG2'] else 1} Zc {tbp['ZC']} A {item.desc['A']} F {tbp['F']} Ncb {tbp['NCB']} "
                f"at {bits(tbp['HARQ_FMT'])} bits: {item.harq_bytes} of {item.harq_stride} bytes, "
                f"{model_harq.buffer_beats(tbp['NCB'], tbp['HARQ_FMT'])} beats")

    def report(self, item):
        record = item.result
        self.logger.info("%s: status %d, TB CRC %d, %d iterations, matches the model%s", item, record["status"],
                         record["tb_crc_ok"], record["iter_max"],
                         f" with its {bits(item.harq_fmt)}-bit HARQ buffer" if item.desc["harq_en"] else "")

    # Ring control
    async def abort(self, ring):
        await self.env.registers.write(ring_register(ring, RING_CTRL), CTRL_ABORT)

    async def wait_stopped(self, ring, limit=100_000):
        for _ in range(limit // 50):
            status = await self.env.ring_status(ring)
            if status & 3 != STATE_RUNNING and not status & STATUS_BUSY:
                return status
            await ClockCycles(self.clk, 50)
        raise AssertionError(f"ring {ring} still busy after {limit} cycles")

    async def wait_harq_read(self, item, after=0, limit=100_000):
        """Wait until a fetch burst of the job's HARQ buffers has its address accepted."""
        low = item.desc["harq_addr"]
        high = low + item.tbp["C"] * item.harq_stride
        for _ in range(limit // 5):
            for cycle, address, beats, _ in self.env.memory.model.read_log:
                if cycle > after and address < high and low < address + BEAT * beats:
                    return cycle
            await ClockCycles(self.clk, 5)
        raise AssertionError(f"{item}: no HARQ fetch within {limit} cycles")

    async def wait_fetch_beats(self, item, beats, limit=20_000):
        """Wait until the memory has delivered at least beats beats of a fetch burst of the job that is still
        being delivered, and return how many it has."""
        low = item.desc["harq_addr"]
        high = low + item.tbp["C"] * item.harq_stride
        for _ in range(limit):
            burst = self.env.memory.model.read_burst
            if burst is not None and burst["addr"] < high and low < burst["addr"] + BEAT * burst["beats"] and \
                    beats <= burst["next"] < burst["beats"]:
                return burst["next"]
            await RisingEdge(self.clk)
        raise AssertionError(f"{item}: no fetch burst part-way delivered within {limit} cycles")

    def expect_status(self, item, status, phase=0, resp=0):
        record = item.result
        seen = (record["status"], record["phase"], record["resp"])
        if seen != (status, phase, resp):
            self.env.scoreboard.fail(f"{item}: status, phase and resp {seen}, expected {(status, phase, resp)}")


@pyuvm.test()
class FourTransmissions(HarqFormatTest):
    """One process per format over rv 0, 2, 3 and 1 on a limited buffer, the three formats on three rings."""

    seed = 21
    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        shapes = {FMT_8: (BG1, 64), FMT_5: (BG2, 56), FMT_4: (BG1, 48)}
        processes = {fmt: self.process(f"p{bits(fmt)}", *shapes[fmt], fmt) for fmt in FORMATS}
        for ring in range(len(FORMATS)):
            await env.configure_ring(ring)

        # Post the four transmissions of each process on its own ring, all rings at once
        items = {fmt: [] for fmt in FORMATS}
        for ring, fmt in enumerate(FORMATS):
            for rv in (0, 2, 3, 1):
                items[fmt].append(self.transmit(ring, processes[fmt], rv, sigma=18.0))
            self.logger.info("process %s: %s, G %d", processes[fmt].name, self.describe(items[fmt][0]),
                             processes[fmt].g)
        await env.run_jobs([item for fmt in FORMATS for item in items[fmt]])
        for fmt in FORMATS:
            await env.settle(items[fmt])
            for item in items[fmt]:
                self.report(item)

        # Check that rv 3 wrapped onto the positions of rv 0
        for fmt in FORMATS:
            tbp = items[fmt][2].tbp
            if tbp["K0"] + tbp["E_LO"] <= tbp["NCB"]:
                env.scoreboard.fail(f"{items[fmt][2]}: rv 3 from k0 {tbp['K0']} does not wrap Ncb {tbp['NCB']}")


@pyuvm.test()
class MixedFormats(HarqFormatTest):
    """Processes of every format on three rings at once, new-data jobs and retransmissions, and jobs without HARQ
    whose harq_fmt takes every value."""

    seed = 22
    watchdog_cycles = 400_000
    memory_latency = ((1, 80), (1, 80))
    memory_ready = 0.6
    rings = (0, 1, 2)
    jobs_per_ring = 9

    async def scenario(self):
        env = self.env
        for ring in self.rings:
            await env.configure_ring(ring, priority=1)

        # Give each ring one process of each format
        self.processes = {}
        for ring in self.rings:
            for fmt in FORMATS:
                bg2 = self.rng.random() < 0.5
                zc = self.rng.choice((16, 24, 32, 40, 48, 56, 64))
                self.processes[ring, fmt] = self.process(f"r{ring}p{bits(fmt)}", bg2, zc, fmt,
                                                         limited=self.rng.random() < 0.5,
                                                         rate=self.rng.uniform(0.4, 0.9))
        batches = {ring: self.ring_jobs(ring) for ring in self.rings}
        tasks = [cocotb.start_soon(self.post_slowly(items)) for items in batches.values()]
        for task in tasks:
            await task
        items = [item for batch in batches.values() for item in batch]
        await env.settle(items)
        counts = {bits(fmt): sum(item.desc["harq_en"] and item.harq_fmt == fmt for item in items) for fmt in FORMATS}
        fresh = {bits(fmt): sum(item.desc["harq_en"] and item.desc["new_data"] and item.harq_fmt == fmt
                                for item in items) for fmt in FORMATS}
        self.logger.info("mixed formats: %d jobs, HARQ jobs by bits %s, of them new data %s", len(items), counts,
                         fresh)
        await env.scoreboard.check_counters()

    def ring_jobs(self, ring):
        rng = self.rng
        items = []
        for number in range(self.jobs_per_ring):
            if number % 4 == 3:
                # A job without HARQ ignores harq_fmt, 3 included
                bg2 = rng.random() < 0.5
                a, g = self.valid_size(bg2, 100, 1200, rng.uniform(1.3, 3.0))
                items.append(self.decode_job(ring, bg2, a, g,
                                             harq_fmt=rng.randrange(4), new_data=rng.randrange(2),
                                             name=f"r{ring}-plain{number}"))
                continue
            fmt = FORMATS[number % 4 % 3] if number < 4 else rng.choice(FORMATS)
            process = self.processes[ring, fmt]
            new_data = int(process.transmissions == 0 or rng.random() < 0.25)
            items.append(self.transmit(ring, process, rng.randrange(4), new_data=new_data,
                                       sigma=rng.uniform(10.0, 20.0), name=f"r{ring}-{process.name}-{number}"))
        return items

    async def post_slowly(self, items):
        for item in items:
            await self.env.driver.post(item)
            await ClockCycles(self.clk, self.rng.randrange(1, 300))


@pyuvm.test()
class ReservedFormat(HarqFormatTest):
    """harq_fmt 3 with harq_en is a parameter error that moves no data, and without harq_en it is ignored."""

    seed = 23

    async def scenario(self):
        env = self.env
        memory = env.memory.memory
        await env.configure_ring(0)
        a, g = 256, 600

        # Lay a buffer where the rejected job points, and fill it with a known pattern
        stride = model_params.harq_stride(model_params.derive(decode_descriptor(0, BG2, a, g), self.lanes, 1)["NCB"])
        harq = env.memory.allocate(stride)
        pattern = bytes(self.rng.getrandbits(8) for _ in range(stride))
        memory.write(harq, pattern)
        rejected = [self.decode_job(0, BG2, a, g, harq_en=1, harq_fmt=3, new_data=new_data, harq_addr=harq,
                                    name=f"fmt3-new{new_data}", allowed={ST_PARAM_ERR: 0}) for new_data in (0, 1)]
        ignored = [self.decode_job(0, BG2, a, g, harq_en=0, harq_fmt=3, new_data=new_data, name=f"no-harq-new{new_data}")
                   for new_data in (0, 1)]
        mark = env.memory.model.cycle
        await self.run_and_wait(rejected + ignored)

        # Check that the rejected jobs read and wrote nothing
        for item in rejected:
            self.expect_status(item, ST_PARAM_ERR)
            touched = [(cycle, address) for cycle, address, beats, _ in env.memory.model.read_log if cycle > mark and
                       any(address < low + length and low < address + BEAT * beats for low, length in
                           ((item.desc["in_addr"], len(item.data)), (harq, stride)))]
            if touched:
                env.scoreboard.fail(f"{item}: parameter error but its buffers were read at {touched[:3]}")
            if memory.read(item.desc["out_addr"], a // 8) != bytes([MEMORY_FILL]) * (a // 8):
                env.scoreboard.fail(f"{item}: parameter error but its output buffer changed")
        if memory.read(harq, stride) != pattern:
            env.scoreboard.fail("a rejected job with harq_fmt 3 changed the buffer at its harq_addr")
        for item in ignored:
            self.report(item)
        self.logger.info("harq_fmt 3: parameter error with harq_en and no data moved, ignored without harq_en")


@pyuvm.test()
class FetchErrorBeats(HarqFormatTest):
    """SLVERR or DECERR on the first, a middle and the last beat of a compressed fetch whose last 5-bit entry
    straddles two beats, with the next job on the ring and a restart of the failed process checked exactly."""

    seed = 24
    watchdog_cycles = 300_000

    async def scenario(self):
        env = self.env
        await env.configure_ring(0)
        for fmt in COMPRESSED:
            for position in ("first", "middle", "last"):
                await self.one_case(fmt, position)
        await env.scoreboard.check_counters()

    async def one_case(self, fmt, position):
        env = self.env
        resp = self.rng.choice((SLVERR, DECERR))
        target_process = self.process(f"target{bits(fmt)}", BG1, 64, fmt, rate=0.5)
        other = self.process(f"other{bits(fmt)}", BG2, 48, fmt, rate=0.6)
        target = self.transmit(0, target_process, 2, new_data=0, allowed={ST_RD_ERR: PH_HARQ_RD},
                               name=f"fail-{position}-{bits(fmt)}")
        beats = model_harq.buffer_beats(target.tbp["NCB"], fmt)
        beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[position]
        address = target.desc["harq_addr"] + BEAT * beat
        error = env.memory.model.add_error(address, address + 1, resp, writes=False, count=1, per_beat=True,
                                           owner=target)
        following = self.transmit(0, other, 3, new_data=0, name=f"next-{bits(fmt)}")
        restart = self.transmit(0, target_process, 0, new_data=1, name=f"restart-{bits(fmt)}")
        again = self.transmit(0, target_process, 1, new_data=0, name=f"again-{bits(fmt)}")
        self.logger.info("%s: %s on beat %d of %d, %s", target.get_name(), RESPONSES[resp], beat, beats,
                         self.describe(target))
        await self.run_and_wait([target, following, restart, again])
        assert error.hits, f"{target}: the failing beat was never read"
        self.expect_status(target, ST_RD_ERR, PH_HARQ_RD, resp)
        for item in (following, restart, again):
            if item.result["status"] != ST_OK:
                env.scoreboard.fail(f"{item}: status {item.result['status']} after the failed fetch")
            self.report(item)


@pyuvm.test()
class AbortDuringTransfer(HarqFormatTest):
    """Abort a ring during a compressed fetch and during a compressed write-back, with another ring's job on
    another process posted at once."""

    seed = 25
    watchdog_cycles = 300_000
    VICTIM, OTHER = 0, 1

    async def scenario(self):
        env = self.env
        await env.configure_ring(self.VICTIM)
        await env.configure_ring(self.OTHER)
        for fmt in COMPRESSED:
            await self.during_fetch(fmt, part_way=fmt == FMT_5)
            await self.during_write_back(fmt)

    def pair(self, fmt, label):
        victim = self.transmit(self.VICTIM, self.process(f"victim{bits(fmt)}", BG1, 64, fmt, rate=0.6), 2,
                               new_data=0, allowed={ST_ABORTED: 0}, name=f"victim-{label}-{bits(fmt)}")
        process = self.process(f"bystander{bits(fmt)}", BG2, 56, fmt, rate=0.6)
        follower = self.transmit(self.OTHER, process, 3, new_data=0, name=f"follower-{label}-{bits(fmt)}")
        return victim, follower, process

    async def finish(self, victim, follower, process, label):
        env = self.env
        await env.settle([victim, follower])
        await self.wait_stopped(self.VICTIM)
        self.report(follower)

        # Enable the victim ring and continue both processes
        await env.enable_ring(self.VICTIM)
        after = [self.transmit(self.VICTIM, self.process("restart", BG1, 64, process.fmt, rate=0.6), 0,
                               name=f"restart-{label}"),
                 self.transmit(self.OTHER, process, 1, name=f"follower-again-{label}")]
        await self.run_and_wait(after)
        self.logger.info("abort during the %s at %d bits: victim aborted, follower and later jobs exact", label,
                         bits(process.fmt))

    async def during_fetch(self, fmt, part_way):
        """Abort before the first beat of the fetch arrives, or with part of a burst delivered."""
        env = self.env
        victim, follower, process = self.pair(fmt, "fetch")
        self.set_traffic((40, 60) if part_way else (400, 500), (4, 40), 0.6)
        mark = env.memory.model.cycle
        await env.run_jobs([victim])
        issued = await self.wait_harq_read(victim, mark)
        delivered = await self.wait_fetch_beats(victim, 3) if part_way else 0
        await self.abort(self.VICTIM)
        await env.run_jobs([follower])
        self.logger.info("%s: abort written %d cycles after its fetch was issued, %d beats of a burst delivered",
                         victim, env.memory.model.cycle - issued, delivered)
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await self.finish(victim, follower, process, "fetch")

    async def during_write_back(self, fmt):
        env = self.env
        victim, follower, process = self.pair(fmt, "write-back")
        low = victim.desc["harq_addr"]
        hold = env.memory.model.hold_writes(low, low + victim.harq_stride, 1500)
        await env.run_jobs([victim])
        for _ in range(20_000):
            if hold["bursts"]:
                break
            await ClockCycles(self.clk, 5)
        assert hold["bursts"], f"{victim}: no write-back burst within the wait"
        await self.abort(self.VICTIM)
        await env.run_jobs([follower])
        held = hold["bursts"][0]
        if held["b_cycle"] is not None:
            env.scoreboard.fail(f"{victim}: write-back already answered when the abort was written")
        self.logger.info("%s: abort written with write-back burst %#x waiting for its response", victim,
                         held["addr"])
        await self.finish(victim, follower, process, "write-back")
        env.memory.model.holds.remove(hold)


@pyuvm.test()
class PlantedEntries(HarqFormatTest):
    """Fetched entries with the sign set and index 0 read as 0, and an 8-bit -128 reads as -127."""

    seed = 26

    async def scenario(self):
        env = self.env
        await env.configure_ring(0)
        for fmt in FORMATS:
            process = self.process(f"planted{bits(fmt)}", BG1 if fmt == FMT_5 else BG2, 64, fmt, rate=0.6)
            desc = decode_descriptor(0, process.bg2, process.a, process.g, harq_en=1, harq_fmt=fmt, new_data=0,
                                     **process.fields)
            tbp = model_params.derive(desc, self.lanes, 1)
            data, planted = self.planted_buffer(tbp["NCB"], fmt)
            process.address = env.allocate_harq(desc, {0: data})
            process.transmissions = 1
            item = self.transmit(0, process, 2)
            sums = item.expected["blocks"][0]["sums"]
            received = int(np.count_nonzero(np.asarray(sums)[planted]))
            self.logger.info("%s: %d planted entries, %d of them combined with soft bits", item.get_name(),
                             len(planted), received)
            await self.run_and_wait([item])
            self.report(item)

    def planted_buffer(self, ncb, fmt):
        """A random buffer of the format with a quarter of its entries set to sign and index 0 (-128 at 8 bits)."""
        rng = self.rng
        entries = np.array([rng.getrandbits(bits(fmt)) for _ in range(ncb)], dtype=np.int64)
        planted = np.array(sorted(rng.sample(range(ncb), ncb // 4)))
        entries[planted] = 1 << (bits(fmt) - 1)
        data = bytearray(model_harq.pack(entries, fmt))
        used = ncb * bits(fmt) % 8
        if used:
            data[-1] |= rng.getrandbits(8 - used) << used
        return bytes(data), planted


@pyuvm.test()
class ResetMidTransfer(HarqFormatTest):
    """Reset during a compressed fetch and during a compressed write-back, then a register access in the first
    cycle after reset and a job that completes exactly."""

    seed = 27
    register_pause = 0.0
    watchdog_cycles = 250_000

    async def scenario(self):
        env = self.env
        await env.configure_ring(0)
        await env.configure_ring(1)

        # Reset during a fetch, then read ID in the first cycle
        cut = self.cut_jobs(FMT_5)
        self.set_traffic((60, 90), (4, 40), 0.8)
        mark = env.memory.model.cycle
        await env.run_jobs(cut)
        issued = await self.wait_harq_read(cut[0], mark)
        delivered = await self.wait_fetch_beats(cut[0], 2)
        self.logger.info("reset %d cycles after the 5-bit fetch was issued, %d beats of a burst delivered",
                         env.memory.model.cycle - issued, delivered)
        await self.reset_in_traffic()
        await self.first_cycle_read(REG_ID, ID_VALUE)
        self.set_traffic(*self.memory_latency, self.memory_ready)
        await self.job_after_reset(FMT_5)

        # Reset during a write-back, then write a register in the first cycle
        cut = self.cut_jobs(FMT_4)
        low = cut[0].desc["harq_addr"]
        hold = env.memory.model.hold_writes(low, low + cut[0].harq_stride, 2000)
        await env.run_jobs(cut)
        for _ in range(20_000):
            if hold["bursts"]:
                break
            await ClockCycles(self.clk, 5)
        assert hold["bursts"], f"{cut[0]}: no write-back burst within the wait"
        await ClockCycles(self.clk, 10)
        self.logger.info("reset with a 4-bit write-back burst at %#x waiting for its response",
                         hold["bursts"][0]["addr"])
        await self.reset_in_traffic()
        env.memory.model.holds.remove(hold)
        await self.first_cycle_write(REG_IRQ_ENABLE, 0x0101)
        await self.job_after_reset(FMT_4)

    def cut_jobs(self, fmt):
        """A HARQ job on each ring that the reset will cut, with undefined buffers afterwards."""
        may = {ST_OK: 0, ST_ABORTED: 0}
        return [self.transmit(0, self.process("cut", BG1, 64, fmt, rate=0.6), 2, new_data=0, allowed=may,
                              name=f"cut-{bits(fmt)}"),
                self.transmit(1, self.process("cut-other", BG2, 32, fmt, rate=0.6), 0, new_data=1, allowed=may,
                              name=f"cut-other-{bits(fmt)}")]

    async def reset_in_traffic(self):
        env = self.env
        dut = self.dut
        env.driver.stop_service()
        dut.rst_n.value = 0
        await ClockCycles(self.clk, 1)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                     "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready"):
            assert not getattr(dut, name).value, f"{name} high during reset"
        await ClockCycles(self.clk, 5)
        dut.rst_n.value = 1
        await RisingEdge(self.clk)
        env.scoreboard.reset()
        env.rings.clear()

    async def job_after_reset(self, fmt):
        """Configure a ring from scratch and run a retransmission on a fresh process and a new-data job."""
        env = self.env
        await env.configure_ring(0)
        await env.configure_ring(1)
        env.driver.start_service()
        process = self.process("after-reset", BG1, 64, fmt, rate=0.6)
        items = [self.transmit(0, process, 3, new_data=0, name=f"after-reset-{bits(fmt)}"),
                 self.transmit(0, self.process("fresh", BG2, 40, fmt), 0, name=f"fresh-{bits(fmt)}")]
        await self.run_and_wait(items)
        for item in items:
            self.report(item)

    # First-cycle accesses on the register port
    async def handshake(self, valid, ready, limit=8):
        for cycles in range(limit):
            await ReadOnly()
            if ready.value:
                await RisingEdge(self.clk)
                valid.value = 0
                return cycles
            await RisingEdge(self.clk)
        raise AssertionError(f"{ready._name} not given within {limit} cycles after reset")

    async def response(self, valid, limit=16):
        for _ in range(limit):
            await ReadOnly()
            if valid.value:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"no {valid._name} after reset")

    async def first_cycle_read(self, address, expected):
        """Drive a read a picosecond after the edge that ends reset, when the idle agent has cleared its VALID."""
        dut = self.dut
        await Timer(1, "ps")
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        cycles = await self.handshake(dut.s_axil_arvalid, dut.s_axil_arready)
        await self.response(dut.s_axil_rvalid)
        value = int(dut.s_axil_rdata.value)
        assert value == expected, f"register {address:#x} reads {value:#x}, expected {expected:#x}"
        await RisingEdge(self.clk)
        self.logger.info("first-cycle read of %#x accepted after %d wait cycles", address, cycles)

    async def first_cycle_write(self, address, value):
        dut = self.dut
        await Timer(1, "ps")
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        aw_task = cocotb.start_soon(self.handshake(dut.s_axil_awvalid, dut.s_axil_awready))
        w_cycles = await self.handshake(dut.s_axil_wvalid, dut.s_axil_wready)
        aw_cycles = await aw_task
        await self.response(dut.s_axil_bvalid)
        await RisingEdge(self.clk)
        self.logger.info("first-cycle write of %#x accepted after %d and %d wait cycles", address, aw_cycles,
                         w_cycles)
