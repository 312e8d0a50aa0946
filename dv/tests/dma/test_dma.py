"""DMA engine unit tests."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

from dma_tb import BEAT, DECERR, OKAY, SLVERR, DmaBench  # noqa: E402

READ_AREA = 0x0010_0000
WRITE_AREA = 0x0080_0000
HIGH_AREA = 0x0123_4560_0000_0000


def random_length(rng):
    kind = rng.random()
    if kind < 0.3:
        return rng.randint(1, 64)
    if kind < 0.6:
        return rng.randint(65, 512)
    return rng.randint(513, 6000)


class WriteAllocator:
    """Hands out disjoint write regions with guard gaps."""

    def __init__(self, base):
        self.next = base

    def take(self, rng, length):
        addr = self.next + 128 + rng.randint(0, 4095)
        self.next = addr + length + 128
        return addr


@cocotb.test()
async def dma_random_traffic(dut):
    """All eight clients at once with unaligned starts, random lengths and 4 KB crossings."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "dma_random_traffic")
    rng = random.Random(11)
    bench = DmaBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    alloc = WriteAllocator(WRITE_AREA)
    for c in range(4):
        for _ in range(40):
            length = random_length(rng)
            bench.reads.request(c, READ_AREA + rng.randint(0, 1 << 18), length)
            data = bytes(rng.getrandbits(8) for _ in range(length))
            bench.writes.request(c, alloc.take(rng, length), data)
    # Cover the page edge exactly and a high address
    bench.reads.request(0, READ_AREA + 0x1000 - 1, 2)
    bench.reads.request(1, HIGH_AREA + 0xFC1, 4096)
    bench.writes.request(2, alloc.take(rng, 0) // 4096 * 4096 + 8192 - 5, bytes(range(10)))
    bench.writes.request(3, HIGH_AREA + 0x2003, bytes(rng.getrandbits(8) for _ in range(5000)))
    await bench.run_until_idle(150000)
    dut._log.info("random traffic: %d reads and %d writes checked in %d cycles, %d read bursts",
                  bench.reads.done, bench.writes.done, bench.cycle, bench.axi.ar_bursts)
    assert bench.reads.done == 162 and bench.writes.done == 162


@cocotb.test()
async def dma_in_flight(dut):
    """Long memory latency: 16 reads and 16 writes are in flight at once."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "dma_in_flight")
    rng = random.Random(12)
    bench = DmaBench(dut, clk, rng, latency=(150, 200), p_ready=1.0, p_valid=1.0)
    bench.reads.p_ready = 1.0
    bench.writes.p_valid = 1.0
    bench.writes.p_ready = 1.0
    bench.idle_inputs()
    await reset(dut, clk)
    alloc = WriteAllocator(WRITE_AREA)
    for c in range(4):
        for _ in range(16):
            length = rng.randint(1, 200)
            bench.reads.request(c, READ_AREA + rng.randint(0, 1 << 16), length)
            bench.writes.request(c, alloc.take(rng, length), bytes(rng.getrandbits(8) for _ in range(length)))
    await bench.run_until_idle(50000)
    dut._log.info("in flight: at most %d reads and %d writes", bench.axi.max_rd_inflight,
                  bench.axi.max_wr_inflight)
    assert bench.axi.max_rd_inflight == 16
    assert bench.axi.max_wr_inflight == 16


@cocotb.test()
async def dma_throughput(dut):
    """One 64 KB read and one 64 KB write with a short latency and no backpressure."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "dma_throughput")
    rng = random.Random(13)
    bench = DmaBench(dut, clk, rng, latency=(20, 20), p_ready=1.0, p_valid=1.0)
    bench.reads.p_ready = 1.0
    bench.writes.p_valid = 1.0
    bench.writes.p_ready = 1.0
    bench.idle_inputs()
    await reset(dut, clk)
    length = 1 << 16
    bench.reads.request(1, READ_AREA + 0x23, length)
    start_cycle = bench.cycle
    await bench.run_until_idle(20000)
    read_cycles = bench.cycle - start_cycle
    bench.writes.request(1, WRITE_AREA + 0x11, bytes(rng.getrandbits(8) for _ in range(length)))
    start_cycle = bench.cycle
    await bench.run_until_idle(20000)
    write_cycles = bench.cycle - start_cycle
    beats = length // BEAT
    dut._log.info("throughput: %d-beat read in %d cycles (%.2f beats/cycle), write in %d cycles (%.2f)",
                  beats, read_cycles, beats / read_cycles, write_cycles, beats / write_cycles)
    assert beats / read_cycles > 0.9 and beats / write_cycles > 0.9


@cocotb.test()
async def dma_stalled_client(dut):
    """A client that stops taking read data or write responses never holds up the others."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "dma_stalled_client")
    rng = random.Random(16)
    bench = DmaBench(dut, clk, rng, latency=(10, 30))
    bench.idle_inputs()
    await reset(dut, clk)
    bench.reads.stalled.add(2)
    bench.writes.stalled.add(1)
    alloc = WriteAllocator(WRITE_AREA)
    for _ in range(4):
        bench.reads.request(2, READ_AREA + rng.randint(0, 1 << 16), 8192)
    for _ in range(12):
        length = rng.randint(1, 300)
        bench.writes.request(1, alloc.take(rng, length), bytes(rng.getrandbits(8) for _ in range(length)))
    for c in (0, 1, 3):
        for _ in range(20):
            bench.reads.request(c, READ_AREA + rng.randint(0, 1 << 16), random_length(rng))
    for c in (0, 2, 3):
        for _ in range(20):
            length = random_length(rng)
            bench.writes.request(c, alloc.take(rng, length), bytes(rng.getrandbits(8) for _ in range(length)))
    start_cycle = bench.cycle
    while any(bench.reads.queue[c] or bench.reads.pending[c] for c in (0, 1, 3)) or \
            any(bench.writes.queue[c] or bench.writes.pending[c] for c in (0, 2, 3)):
        await bench.step()
        assert bench.cycle - start_cycle < 30000, "other clients blocked by a stalled one"
    dut._log.info("stalled client: 60 reads and 60 writes of the other clients done in %d cycles",
                  bench.cycle - start_cycle)
    assert bench.reads.done_per_client[2] == 0 and bench.writes.done_per_client[1] == 0
    bench.reads.stalled.clear()
    bench.writes.stalled.clear()
    await bench.run_until_idle(20000)
    assert bench.reads.done == 64 and bench.writes.done == 72


@cocotb.test()
async def dma_errors(dut):
    """Each client returns the response code of the first failing beat or burst of its own requests."""
    clk = start_clock(dut)
    start_watchdog(clk, 150000, "dma_errors")
    rng = random.Random(14)
    bench = DmaBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    ranges = []
    # Writes that cross two ranges go to their own area, so that they never overlap an allocated one
    cross_area = WRITE_AREA + 0x40_0000
    for base in (READ_AREA, WRITE_AREA, cross_area):
        for page in range(0, 0x80000, 0x8000):
            ranges.append((base + page + 0x3000, base + page + 0x3040, SLVERR))
            ranges.append((base + page + 0x5000, base + page + 0x6000, DECERR))
            ranges.append((base + page + 0x6400, base + page + 0x6800, SLVERR))
    for low, high, resp in ranges:
        bench.mem.add_error(low, high, resp)
    ranges.sort()

    def first_error(addr, length):
        """Code of the lowest failing range that the request's beats touch; bursts never span two ranges."""
        low, high = addr // BEAT * BEAT, (addr + length + BEAT - 1) // BEAT * BEAT
        return next((resp for lo, hi, resp in ranges if low < hi and lo < high), OKAY)

    alloc = WriteAllocator(WRITE_AREA)
    expected = {"read": {SLVERR: 0, DECERR: 0}, "write": {SLVERR: 0, DECERR: 0}}
    for c in range(4):
        for k in range(34):
            # Four requests per client cross two ranges of different codes, two in each order
            if k < 4:
                if k % 2:
                    offset, length = 0x2FC0 + rng.randint(0, 0x3F), 0x2100
                else:
                    offset, length = 0x5F80 + rng.randint(0, 0x3F), 0x600
                addr = READ_AREA + 0x8000 * rng.randint(0, 15) + offset
                waddr = cross_area + 0x8000 * (4 * c + k) + offset
            else:
                length = random_length(rng)
                addr = READ_AREA + rng.randint(0, 0x7FFFF)
                waddr = alloc.take(rng, length)
            resp = first_error(addr, length)
            if resp != OKAY:
                expected["read"][resp] += 1
            bench.reads.request(c, addr, length, resp)
            resp = first_error(waddr, length)
            if resp != OKAY:
                expected["write"][resp] += 1
            bench.writes.request(c, waddr, bytes(rng.getrandbits(8) for _ in range(length)), resp)
    dut._log.info("errors: reads should see %d SLVERR and %d DECERR, writes %d SLVERR and %d DECERR",
                  expected["read"][SLVERR], expected["read"][DECERR], expected["write"][SLVERR],
                  expected["write"][DECERR])
    await bench.run_until_idle(150000)
    for kind, clients in (("read", bench.reads), ("write", bench.writes)):
        for c in range(4):
            dut._log.info("errors: %s client %d returned %d SLVERR and %d DECERR", kind, c,
                          clients.codes_seen[c][SLVERR], clients.codes_seen[c][DECERR])
            assert clients.codes_seen[c][SLVERR] > 0 and clients.codes_seen[c][DECERR] > 0, \
                f"{kind} client {c} did not see both error codes"
        seen = {code: sum(per[code] for per in clients.codes_seen) for code in (SLVERR, DECERR)}
        assert seen == expected[kind], f"{kind} codes {seen}, expected {expected[kind]}"


@cocotb.test()
async def dma_reset_mid_traffic(dut):
    """Reset with bursts in flight, then a read and a write in the first cycle after reset."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "dma_reset_mid_traffic")
    rng = random.Random(15)
    bench = DmaBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    alloc = WriteAllocator(WRITE_AREA)
    for c in range(4):
        for _ in range(10):
            length = random_length(rng)
            bench.reads.request(c, READ_AREA + rng.randint(0, 1 << 16), length)
            bench.writes.request(c, alloc.take(rng, length), bytes(rng.getrandbits(8) for _ in range(length)))
    for _ in range(700):
        await bench.step()
    dut._log.info("reset: asserting with %d reads and %d writes in flight", bench.axi.rd_inflight,
                  bench.axi.wr_inflight)
    assert bench.axi.rd_inflight > 0 or bench.axi.wr_inflight > 0

    # Hold reset and check that every port stays closed
    bench.axi.reset()
    bench.reads.reset()
    bench.writes.reset()
    bench.idle_inputs()
    dut.rst_n.value = 0
    for k in range(6):
        await RisingEdge(clk)
        await ReadOnly()
        if k > 0:
            for name in ("rd_req_ready", "wr_req_ready", "wr_ready", "rd_valid", "wr_resp_valid", "m_axi_arvalid",
                         "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready"):
                assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
    await RisingEdge(clk)
    dut.rst_n.value = 1
    await RisingEdge(clk)

    # Present requests in the first cycle after reset
    restart = bench.cycle
    bench.reads.request(2, READ_AREA + 0x77, 300)
    bench.writes.request(3, WRITE_AREA + 0x40_0005, bytes(rng.getrandbits(8) for _ in range(300)))
    bench.axi.drive()
    bench.reads.drive()
    bench.writes.drive()
    await ReadOnly()
    assert int(dut.rd_req_ready.value) >> 2 & 1, "read request refused in the first cycle after reset"
    assert int(dut.wr_req_ready.value) >> 3 & 1, "write request refused in the first cycle after reset"
    bench.axi.sample()
    bench.reads.sample(dut._log)
    bench.writes.sample(dut._log)
    await RisingEdge(clk)
    bench.cycle += 1
    await bench.run_until_idle(20000)
    dut._log.info("reset: both requests after reset completed in %d cycles", bench.cycle - restart)
    assert bench.reads.done == 1 and bench.writes.done == 1


DMA_SOURCES = ["rtl/common/nrv_fifo.v", "rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo_ram.v",
               "rtl/sys/nrv_dma_burst.v", "rtl/sys/nrv_dma_rd_chan.v", "rtl/sys/nrv_dma_wr_chan.v",
               "rtl/sys/nrv_dma_arbiter.v", "rtl/sys/nrv_dma.v", "rtl/sva/nrv_hs_checker.sv",
               "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_dma_sva.sv", "rtl/sva/nrv_dma_rd_chan_sva.sv",
               "rtl/sva/nrv_dma_wr_chan_sva.sv", "rtl/sva/nrv_cover_dma.sv", "rtl/sva/nrv_cover_dma_burst.sv"]


def test_dma():
    run("dma", "nrv_dma", "test_dma", sources=DMA_SOURCES,
        test_dir=Path(__file__).parent)
