"""Lookaside top tests at the full lane count"""
import sys
from collections import Counter
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model import params as model_params
from nrv_model.harq import FMT_4, FMT_5, FMT_8, entry_bits
from tb.axi_mem import BEAT, DECERR, SLVERR
from tb.top_env import CTRL_ABORT, RING_CTRL, STATE_STOPPED, ring_register
from tb.top_jobs import MAY_FAIL, PH_HARQ_RD, PH_OUT_WR, ST_ABORTED, ST_RD_ERR, ST_WR_ERR, noisy_llrs, py3gpp_encode
from tb.top_traffic import UNITS, TrafficLog, limiter
from top_base import TopTest
from top_cover_tests import MAX_BURSTS, WRITE_CLIENTS, CoverTest

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 1, 4
BG1, BG2 = 0, 1
# Steady-state decoded bits per cycle on the 20-cycle memory and on the DDR-like one
TARGET_BITS_PER_CYCLE = 8.0
DDR_TARGET_BITS_PER_CYCLE = 4.0


@pyuvm.test()
class EncodeThenDecodeZc384(TopTest):
    """Encode a BG1 TB at Zc 384, check it against py3gpp, then decode it after adding noise."""

    async def scenario(self):
        env = self.env
        await env.configure_ring(ENCODE_RING, encode=True)
        await env.configure_ring(DECODE_RING)
        a, g = 8424, 12672
        encode = self.encode_job(ENCODE_RING, BG1, a, g)
        assert encode.tbp["ZC"] == 384 and encode.tbp["C"] == 1
        await self.run_and_wait([encode])
        output = env.memory.memory.read(encode.desc["out_addr"], g // 8)
        assert output == py3gpp_encode(encode.desc, encode.data), "encoded TB differs from py3gpp"
        self.logger.info("encode: BG1 Zc 384, %d coded bits equal py3gpp", g)

        # Decode the block's own output with noise
        item = self.decode_job(DECODE_RING, BG1, a, g, tb=encode.data)
        bits = np.unpackbits(np.frombuffer(output, dtype=np.uint8))[:g]
        item.data = noisy_llrs(self.rng, bits, 24.0, 11.0)
        env.memory.memory.write(item.desc["in_addr"], item.data)
        env.predictor.predict_decode(item)
        await self.run_and_wait([item])
        assert item.result["tb_crc_ok"], "TB CRC failed at Zc 384"
        self.logger.info("decode: TB CRC ok after %d iterations", item.result["iter_max"])


@pyuvm.test()
class BackToBackMultiBlock(TopTest):
    """Several multi-block decode jobs on two rings, spread over both cores, completing in order."""

    seed = 2

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(SECOND_RING)
        items = []
        for number in range(6):
            ring = (DECODE_RING, SECOND_RING)[number % 2]
            bg2 = number % 3 != 2
            a, g = self.valid_size(bg2, 4000 if bg2 else 8500, 11000 if bg2 else 20000, 1.5,
                                   multiple_blocks=True)
            pool = dict(pool_en=1, max_iter=4, iter_cap=12, sigma=(4.0, 14.0)) if number in (3, 4) else {}
            item = self.decode_job(ring, bg2, a, g, name=f"multi{number}", harq_en=number % 2, **pool)
            self.logger.info("%s: BG%d A %d, C %d, Zc %d", item.get_name(), 2 if bg2 else 1, a, item.tbp["C"],
                             item.tbp["ZC"])
            items.append(item)
        await self.run_and_wait(items)
        for item in items:
            result = item.result
            self.logger.info("%s: iterations %d to %d, %d blocks failed, TB CRC %d", item.get_name(),
                             result["iter_min"], result["iter_max"], result["fail_count"], result["tb_crc_ok"])
        blocks = sum(item.result["C"] for item in items)
        self.logger.info("%d jobs with %d code blocks completed once each, in order per ring", len(items), blocks)


@pyuvm.test()
class Throughput(TopTest):
    """Both cores fed back to back with BG1 Zc 384, 8 iterations, no early termination, 8-bit HARQ buffers."""

    seed = 3
    memory_latency = ((20, 20), (20, 20))
    memory_ready = 1.0
    register_pause = 0.0
    watchdog_cycles = 600_000
    memory_name = "memory of 20 cycles"
    jobs = 18
    early_termination = 0
    target = TARGET_BITS_PER_CYCLE
    harq_fmt = FMT_8

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING, size_log2=4)
        await env.configure_ring(SECOND_RING, size_log2=4)
        traffic = TrafficLog(env.memory.model)
        name = f"{self.memory_name}, {entry_bits(self.harq_fmt)}-bit buffers"
        a, g = 8424, 12672
        items = []
        for number in range(self.jobs):
            ring = (DECODE_RING, SECOND_RING)[number % 2]

            # Fetch zeros with early termination on, so that the blocks converge as with new data
            buffers = dict(harq_addr=self.zero_buffers(BG1, a, g)) if self.early_termination else {}
            items.append(self.decode_job(ring, BG1, a, g, name=f"rate{number}", et_en=self.early_termination,
                                         max_iter=8, harq_en=1, new_data=0, harq_fmt=self.harq_fmt, sigma=11.0,
                                         **buffers))
        start = env.memory.model.cycle
        await self.run_and_wait(items)
        done = sorted(item.result_cycle for item in items)
        total = done[-1] - start
        blocks = sum(item.result["C"] for item in items)
        iterations = sum(item.result["iter_sum"] for item in items)

        # Measure from the first pair of records to leave out the pipeline fill
        steady_bits = a * (len(items) - 2)
        steady = steady_bits / (done[-1] - done[1])
        self.logger.info("throughput, %s: %d code blocks in %d cycles, %.0f cycles per code block, %.1f iterations "
                         "per code block", name, blocks, total, total / blocks, iterations / blocks)
        self.logger.info("throughput, %s: %.2f decoded bits per cycle over all jobs, %.2f over the last %d jobs "
                         "(%.2f Gb/s at 450 MHz), target %s", name, a * len(items) / total, steady,
                         len(items) - 2, steady * 0.45, "none" if self.target is None else f"{self.target:.1f}")

        # Check the HARQ traffic of every job against the size of its format
        for item in items:
            tbp = item.tbp
            moved = traffic.harq_moved(item)
            want = (tbp["C"] * tbp["HARQ_BEATS"], tbp["C"] * tbp["HARQ_BYTES"])
            if moved != want:
                env.scoreboard.fail(f"{item}: {moved[0]} HARQ beats fetched and {moved[1]} bytes written back, "
                                    f"the format gives {want[0]} and {want[1]}")
        tbp = items[0].tbp
        self.logger.info("throughput, %s: HARQ traffic per code block %d beats fetched, %d bytes written back",
                         name, tbp["HARQ_BEATS"], tbp["HARQ_BYTES"])

        # Report how busy each unit was over the same window, from the requests at the memory port
        load = traffic.unit_load(items, done[1], done[-1])
        self.logger.info("throughput, %s: busy fraction %s, %.2f code blocks held by the cores on average, soft bits "
                         "read at %.2f beats per busy cycle", name,
                         ", ".join(f"{unit} {load[unit]:.2f}" for unit in UNITS), load["code blocks held"],
                         load["soft-bit beats per busy cycle"])
        self.logger.info("throughput, %s: %.2f bits per cycle, limited by %s", name, steady, limiter(load))
        if self.target is not None:
            assert steady >= self.target, \
                f"{name}: {steady:.2f} decoded bits per cycle in steady state, target {self.target}"


@pyuvm.test()
class Throughput5Bit(Throughput):
    """The throughput case with 5-bit HARQ buffers."""

    harq_fmt = FMT_5


@pyuvm.test()
class Throughput4Bit(Throughput):
    """The throughput case with 4-bit HARQ buffers."""

    harq_fmt = FMT_4


@pyuvm.test()
class ThroughputDdr(Throughput):
    """The same jobs on a memory with DDR-like read latency and the backpressure of the other top tests."""

    seed = 6
    memory_latency = ((100, 200), (4, 40))
    memory_ready = 0.8
    memory_name = "DDR-like memory"
    target = DDR_TARGET_BITS_PER_CYCLE


@pyuvm.test()
class ThroughputDdr5Bit(ThroughputDdr):
    """The DDR-like case with 5-bit HARQ buffers."""

    harq_fmt = FMT_5


@pyuvm.test()
class ThroughputDdr4Bit(ThroughputDdr):
    """The DDR-like case with 4-bit HARQ buffers."""

    harq_fmt = FMT_4


@pyuvm.test()
class SingleBlockStream(Throughput):
    """Single-block jobs with early termination on, so that blocks leave the halves after different iterations."""

    seed = 7
    memory_name = "single-block stream"
    jobs = 12
    early_termination = 1
    target = None


@pyuvm.test()
class ClientWrites(CoverTest):
    """Hold the write responses of one client at a time until its bursts alone fill the engine's 16 writes."""

    seed = 24
    watchdog_cycles = 400_000
    memory_latency = ((4, 20), (4, 20))
    memory_ready = 1.0
    register_pause = 0.0

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(ENCODE_RING, encode=True)

        # One HARQ write-back of Ncb = 25,344 bytes takes 25 bursts
        harq = [self.decode_job(DECODE_RING, BG1, 8424, 12672, name="harq-writes", harq_en=1, new_data=1)]
        await self.hold_client(0, harq, 2500)

        # Reassembly writes the output of a job while the one ahead waits for its responses in the completion
        # stage, so two TBs of over 8 KB (nine bursts each) are needed
        a, g = self.valid_size(False, 66_000, 70_000, 1.5, multiple_blocks=True)
        outputs = [self.decode_job(DECODE_RING, BG1, a, g, name=f"tb-writes{n}", sigma=6.0) for n in range(2)]
        self.logger.info("decoded-TB jobs: A %d, G %d, C %d", a, g, outputs[0].tbp["C"])
        await self.hold_client(1, outputs, 11_000)

        # Six times Ncb of coded bits, 19,008 bytes from one encode job
        coded = [self.encode_job(ENCODE_RING, BG1, 8424, 6 * 25344, name="coded-writes")]
        await self.hold_client(2, coded, 4000)

    async def hold_client(self, client, items, cycles):
        memory = self.memory
        memory.reset_peaks()
        memory.write_latency_of[client] = (cycles, cycles)
        await self.run_and_wait(items)
        del memory.write_latency_of[client]
        name = WRITE_CLIENTS[client]
        self.log_peaks(f"{name} responses held for {cycles} cycles")
        assert memory.most_writes[client] == MAX_BURSTS, \
            f"{name}: at most {memory.most_writes[client]} write bursts in flight, the engine allows {MAX_BURSTS}"


@pyuvm.test()
class AbortOnBothCores(TopTest):
    """Abort a ring while the two code blocks of its TB are decoding on both cores."""

    seed = 5

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        long_job = self.decode_job(DECODE_RING, BG1, 9192, 14000, et_en=0, max_iter=25, name="split",
                                   allowed={ST_ABORTED: 0})
        assert long_job.tbp["C"] == 2
        await env.run_jobs([long_job])

        # Abort once both code blocks have been read and the second has had time to start
        last_byte = long_job.desc["in_addr"] + len(long_job.data) - 1
        while not any(addr <= last_byte < addr + 64 * beats for _, addr, beats, _ in env.memory.model.read_log):
            await ClockCycles(self.clk, 50)
        await ClockCycles(self.clk, 1500)
        self.logger.info("abort ring %d with both code blocks decoding", DECODE_RING)
        await env.registers.write(ring_register(DECODE_RING, RING_CTRL), CTRL_ABORT)
        await env.settle([long_job])
        status = await env.ring_status(DECODE_RING)
        while status & 0x10:
            status = await env.ring_status(DECODE_RING)
        assert status & 3 == STATE_STOPPED, f"ring state {status & 3} after abort"

        # Enable the ring again and run a good multi-block job
        await env.enable_ring(DECODE_RING)
        good = self.decode_job(DECODE_RING, BG1, 9192, 14000, name="after-abort")
        await self.run_and_wait([good])
        self.logger.info("abort on both cores completed in order, next job ok")


@pyuvm.test()
class FailedMultiBlockHarq(TopTest):
    """A DECERR on the HARQ fetch of code block 1 of six, then a SLVERR on the decoded-TB write of a two-block job.

    Code blocks 0 to m - 1, block 1 included, must be fetched, written back whole and decoded, and the later ones
    left alone, with m above 1, and m equal to C after the output error. The soft bits of the whole TB are read,
    HARQ bursts run in ascending address order, each fetch follows the write responses before it, no byte after a
    buffer is written, and every write has its B response before the record. The buffers start at zero, so the
    blocks decode, and end with the model's sum, still zero, or, on block 1, anything.
    """

    seed = 8

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        self.bursts = []
        env.memory.model.write_listeners.append(lambda burst, cycle: self.bursts.append(burst))

        # Limited buffers of 16,037 and 10,021 bytes leave unused bytes after every buffer
        items = []
        for name, a, g, tbs_lbrm in (("fetch-error", 19992, 32016, 64148), ("output-error", 5000, 8000, 13362)):
            limited = dict(lbrm_en=1, tbs_lbrm=tbs_lbrm)
            items.append(self.decode_job(DECODE_RING, BG2, a, g, harq_en=1, new_data=0, name=name, allowed=MAY_FAIL,
                                         harq_addr=self.zero_buffers(BG2, a, g, **limited), **limited))
        fetch_failed, output_failed = items
        for item, count, ncb in ((fetch_failed, 6, 16037), (output_failed, 2, 10021)):
            tbp = item.tbp
            assert (tbp["ERR"], tbp["C"], tbp["NCB"]) == (0, count, ncb), f"{item}: derived {tbp}"
        base = fetch_failed.desc["harq_addr"] + model_params.harq_stride(fetch_failed.tbp["NCB"])
        env.memory.model.add_error(base, base + fetch_failed.tbp["NCB"], DECERR, writes=False, count=1,
                                   owner=fetch_failed)
        out = output_failed.desc["out_addr"]
        env.memory.model.add_error(out, out + output_failed.out_length, SLVERR, reads=False, count=1,
                                   owner=output_failed)
        await self.run_and_wait([fetch_failed, output_failed])

        self.expect_status(fetch_failed, ST_RD_ERR, PH_HARQ_RD, DECERR)
        self.expect_status(output_failed, ST_WR_ERR, PH_OUT_WR, SLVERR)
        started = self.check_job(fetch_failed, failed_block=1)
        if started <= 1:
            env.scoreboard.fail(f"{fetch_failed}: {started} code blocks ran after the fetch of block 1 failed")
        if self.check_job(output_failed) != output_failed.tbp["C"]:
            env.scoreboard.fail(f"{output_failed}: not every code block ran before the failed output write")

        # The second job fetches only after the first one's last write-back response
        first_reads, _ = self.harq_bursts(output_failed)
        _, last_writes = self.harq_bursts(fetch_failed)
        if first_reads and last_writes and first_reads[0][0] <= max(burst["b_cycle"] for burst in last_writes):
            env.scoreboard.fail(f"{output_failed}: HARQ fetch before the last write response of {fetch_failed}")
        await env.scoreboard.check_counters()

    def expect_status(self, item, status, phase, resp):
        seen = tuple(item.result[name] for name in ("status", "phase", "resp"))
        if seen != (status, phase, resp):
            self.env.scoreboard.fail(f"{item}: status, phase and resp {seen}, expected {(status, phase, resp)}")

    def harq_bursts(self, item):
        """HARQ read bursts as (cycle, address, beats) and write bursts of a job, in address-handshake order."""
        low = item.desc["harq_addr"]
        high = low + item.tbp["C"] * model_params.harq_stride(item.tbp["NCB"])
        reads = [(cycle, addr, beats) for cycle, addr, beats, _ in self.env.memory.model.read_log
                 if addr < high and low < addr + BEAT * beats]
        writes = sorted((burst for burst in self.bursts if burst["addr"] < high and low < burst["addr"] + BEAT *
                         burst["beats"]), key=lambda burst: burst["aw_cycle"])
        return reads, writes

    def check_job(self, item, failed_block=None):
        """Check the HARQ traffic, the buffers and the record order of a failed job; return how many blocks ran."""
        env = self.env
        fail = env.scoreboard.fail
        memory = env.memory.memory
        ncb = item.tbp["NCB"]
        stride = model_params.harq_stride(ncb)
        count = item.tbp["C"]
        bases = [item.desc["harq_addr"] + r * stride for r in range(count)]
        reads, writes = self.harq_bursts(item)

        # Ascending addresses on both channels
        orders = (("fetch", [addr for _, addr, _ in reads]), ("write-back", [burst["addr"] for burst in writes]))
        for name, addresses in orders:
            if any(later <= earlier for earlier, later in zip(addresses, addresses[1:])):
                fail(f"{item}: HARQ {name} bursts not in ascending address order: {[hex(a) for a in addresses]}")

        # Bytes written by strobe, and beats fetched
        written = Counter()
        for burst in writes:
            for beat, (_, strobe) in enumerate(burst["data"]):
                start = burst["addr"] + BEAT * beat
                written.update(start + lane for lane in range(BEAT) if strobe >> lane & 1)
        fetched = Counter(addr + BEAT * beat for _, addr, beats in reads for beat in range(beats))
        inside = set()
        ran = []
        for r, base in enumerate(bases):
            span = range(base, base + ncb)
            inside.update(span)
            wrote = [written[address] for address in span]
            beats = [fetched[address] for address in range(base, base + ncb, BEAT)]
            if set(wrote) == {1} and set(beats) == {1}:
                ran.append(r)
            elif set(wrote) != {0} or set(beats) != {0}:
                fail(f"{item}: code block {r} fetched {sum(beats)} of {len(beats)} beats and wrote {sum(wrote)} of "
                     f"{ncb} bytes, each once or none")
        outside = sorted(address for address in written if address not in inside)
        if outside:
            fail(f"{item}: {len(outside)} bytes written outside the HARQ buffers, first at {outside[0]:#x}")
        started = len(ran)
        if ran != list(range(started)):
            fail(f"{item}: the code blocks that ran, {ran}, are not 0 to m - 1")
        if item.decoded != tuple(range(started)):
            fail(f"{item}: record reports code blocks {item.decoded} decoded, {started} ran")

        # Soft bits of the whole TB, whatever ran
        low, high = item.desc["in_addr"], item.desc["in_addr"] + len(item.data)
        soft = Counter(addr + BEAT * beat for _, addr, beats, _ in env.memory.model.read_log
                       if addr < high and low < addr + BEAT * beats for beat in range(beats))
        if sorted(soft.items()) != [(address, 1) for address in range(low // BEAT * BEAT, high, BEAT)]:
            fail(f"{item}: the soft-bit read did not cover the TB once")

        # Each fetch after the write-back responses of the block before it
        for r in ran[1:]:
            first_read = min(cycle for cycle, addr, _ in reads if bases[r] <= addr < bases[r] + stride)
            previous = range(bases[r - 1], bases[r - 1] + stride)
            last_b = max(burst["b_cycle"] for burst in writes if burst["addr"] in previous)
            if first_read <= last_b:
                fail(f"{item}: fetch of code block {r} at cycle {first_read}, write response of {r - 1} at {last_b}")

        # Buffers: the model's sums, zeros where no block ran, anything on the failed block
        for r, base in enumerate(bases):
            held = memory.read(base, ncb)
            if r in ran and r != failed_block and held != item.expected["harq"][r]:
                fail(f"{item}: HARQ buffer {r} differs from the model's sum")
            elif r not in ran and held != bytes(ncb):
                fail(f"{item}: HARQ buffer {r} changed although its code block never ran")

        # Every write of the job before the record is addressed
        slot = env.rings[item.ring].cpl_address(item.index)
        record = [burst for burst in self.bursts if burst["addr"] == slot]
        low, high = item.desc["out_addr"], item.desc["out_addr"] + item.out_length
        output = [burst for burst in self.bursts
                  if burst["addr"] < high and low < burst["addr"] + BEAT * burst["beats"]]
        last_b = max((burst["b_cycle"] for burst in writes + output), default=-1)
        if len(record) != 1 or record[0]["aw_cycle"] <= last_b:
            fail(f"{item}: record addressed at cycle {record[0]['aw_cycle'] if record else None}, last write "
                 f"response of the job at {last_b}")
        self.logger.info("%s: %d of %d code blocks ran, %d fetch and %d write-back bursts in ascending order, "
                         "buffers and record order checked", item, started, count, len(reads), len(writes))
        return started
