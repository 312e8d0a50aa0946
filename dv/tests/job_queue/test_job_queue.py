"""Register file and job queue tests with path stand-ins and a memory model."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

from jq_tb import (BG1_ROWS, BG2_ROWS, DEC_CTRL_RESET, OFFSET_WORDS, OKAY, OP_DECODE, OP_ENCODE,  # noqa: E402
                   REG_CAPS, REG_DEC_CTRL, REG_DEC_STATUS, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_OFFSET_BG1,
                   REG_OFFSET_BG2, REG_STAT_CB_FAIL, REG_STAT_CBS, REG_STAT_ERRORS, REG_STAT_ITERS, REG_STAT_JOBS,
                   REG_STAT_LEFT_OUT, REG_STAT_SKIPPED, REG_VERSION,
                   RING_CPL_HEAD, RING_CPL_TAIL, RING_CTRL, RING_DESC_LO, RING_ERR_INFO, RING_ERR_SLOT, RING_HEAD,
                   RING_SIZE, RING_STATUS, RING_TAIL, SLVERR_RESP, ST_ABORTED, ST_DMA_RD_ERR, ST_FLUSHED, ST_OK,
                   ST_PARAM_ERR, STATE_ERROR, STATE_RUNNING, STATE_STOPPED, JobQueueBench, RingSoftware, ring_reg,
                   table_mask)
from dma_tb import DECERR, SLVERR  # noqa: E402  (found through jq_tb)


async def start(dut, seed, cycles, name, **model_args):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    rng = random.Random(seed)
    bench = JobQueueBench(dut, clk, rng, **model_args)
    bench.idle_inputs()
    await reset(dut, clk)
    bench.start()
    return bench


async def drain(bench, rings, limit, statuses=None):
    """Consume records until every posted descriptor of the rings has completed."""
    for _ in range(limit // 50):
        for ring in rings:
            await ring.consume(statuses.setdefault(ring.ring, []) if statuses is not None else None)
        if all(not ring.expected for ring in rings):
            return
        for _ in range(50):
            await RisingEdge(bench.clk)
    raise AssertionError("records missing: " + ", ".join(f"ring {r.ring}: {sorted(r.expected)[:4]}" for r in rings
                                                          if r.expected))


def check_once(bench, rings):
    seen = bench.dec.seen + bench.enc.seen
    keys = [(ring, index) for ring, index, _ in seen]
    assert len(keys) == len(set(keys)), "a job was handed to a path twice"
    for ring, _, tag in seen:
        assert tag >> 12 == ring


@cocotb.test()
async def jq_registers(dut):
    """Identification, read-write registers with strobes, read-only fields and W1C status."""
    bench = await start(dut, 21, 20000, "jq_registers")
    assert await bench.read(REG_ID) == 0x4E52564C
    assert await bench.read(REG_VERSION) == 0x00010300
    caps = await bench.read(REG_CAPS)
    assert caps & 0x1FF == 384 and (caps >> 16) & 1 == 1 and (caps >> 17) & 1 == 0 and (caps >> 24) & 0xF == 8
    dut._log.info("registers: ID, VERSION and CAPS %#x read back", caps)
    for ring in (0, 5, 7):
        await bench.write(ring_reg(ring, RING_DESC_LO), 0x12345678)
        assert await bench.read(ring_reg(ring, RING_DESC_LO)) == 0x12345640
        await bench.write(ring_reg(ring, RING_HEAD), 0xABCD1234, strb=0x1)
        assert await bench.read(ring_reg(ring, RING_HEAD)) == 0x0034
        await bench.write(ring_reg(ring, RING_HEAD), 0xABCD5678, strb=0x2)
        assert await bench.read(ring_reg(ring, RING_HEAD)) == 0x5634
        await bench.write(ring_reg(ring, RING_SIZE), 0xFFFFFFF7)
        assert await bench.read(ring_reg(ring, RING_SIZE)) == 7
        await bench.write(ring_reg(ring, RING_TAIL), 0x55)
        assert await bench.read(ring_reg(ring, RING_TAIL)) == 0
        await bench.write(ring_reg(ring, RING_CTRL), 0x70)
        assert await bench.read(ring_reg(ring, RING_CTRL)) == 0x70
        await bench.write(ring_reg(ring, RING_CPL_TAIL), 0x1_0002)
        assert await bench.read(ring_reg(ring, RING_CPL_TAIL)) == 2
        await bench.write(ring_reg(ring, RING_HEAD), 0)
        await bench.write(ring_reg(ring, RING_CPL_TAIL), 0)
    dut._log.info("registers: ring registers honour strobes and read-only fields")
    await bench.write(REG_ID, 0)
    assert await bench.read(REG_ID) == 0x4E52564C
    for addr in (0x00C, 0x03C, 0x0FC, 0x134, 0x300, 0x400, 0x444, 0xFFC):
        assert await bench.read(addr) == 0, f"unmapped {addr:#x} reads non-zero"
    await bench.write(REG_IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read(REG_IRQ_ENABLE) == 0x1FFFF
    await bench.write(REG_STAT_JOBS, 5)
    assert await bench.read(REG_STAT_JOBS) == 0
    assert [await bench.read(REG_STAT_SKIPPED), await bench.read(REG_STAT_LEFT_OUT)] == [0, 0]
    bench.stat_pulse(1, 3)
    bench.stat_pulse(0, 20, 2047)
    bench.stat_pulse(1, 7, 46)
    for pulses in (0b01, 0b11, 0b00, 0b10, 0b11):
        bench.left_out_pulse(pulses)
    for _ in range(10):
        await RisingEdge(bench.clk)
    await bench.write(REG_STAT_SKIPPED, 5)
    cbs = await bench.read(REG_STAT_CBS)
    fails = await bench.read(REG_STAT_CB_FAIL)
    iters = await bench.read(REG_STAT_ITERS)
    skipped = await bench.read(REG_STAT_SKIPPED)
    assert [cbs, fails, iters, skipped] == bench.cb_expected, f"statistics {cbs} {fails} {iters} {skipped}"
    left_out = await bench.read(REG_STAT_LEFT_OUT)
    assert left_out == bench.left_out_expected, f"STAT_LEFT_OUT {left_out}, expected {bench.left_out_expected}"
    dut._log.info("registers: unmapped reads zero, statistics %d %d %d, skipped %d, left out %d", cbs, fails, iters,
                  skipped, left_out)


@cocotb.test()
async def jq_traffic(dut):
    """Six rings of both types, random latency and backpressure, wrapping rings, records checked."""
    bench = await start(dut, 22, 400000, "jq_traffic")
    rng = bench.rng
    bench.dec.status_for = lambda tag: ST_DMA_RD_ERR if tag % 7 == 3 else ST_OK
    rings = [RingSoftware(bench, 0, 3, OP_DECODE, 2), RingSoftware(bench, 1, 2, OP_DECODE, 2),
             RingSoftware(bench, 2, 4, OP_DECODE, 5), RingSoftware(bench, 3, 3, OP_ENCODE, 1),
             RingSoftware(bench, 6, 1, OP_ENCODE, 1), RingSoftware(bench, 7, 5, OP_DECODE, 0)]
    for ring in rings:
        await ring.setup()
    await bench.write(REG_IRQ_ENABLE, 0xFF)
    total = {ring.ring: 0 for ring in rings}
    statuses = {}
    target = 40
    while any(total[r.ring] < target for r in rings):
        for ring in rings:
            count = min(ring.room(), target - total[ring.ring], rng.randint(0, 4))
            if count:
                await ring.post(count)
                total[ring.ring] += count
            if rng.random() < 0.5:
                await ring.consume(statuses.setdefault(ring.ring, []))
        if dut.irq.value:
            status = await bench.read(REG_IRQ_STATUS)
            await bench.write(REG_IRQ_STATUS, status)
    await drain(bench, rings, 100000, statuses)
    check_once(bench, rings)
    errors = 0
    for ring in rings:
        indexes = [index for index, _ in statuses[ring.ring]]
        assert indexes == list(range(target)), f"ring {ring.ring} records out of order"
        for index, status in statuses[ring.ring]:
            tag = (ring.ring << 12) | index
            want = ST_DMA_RD_ERR if ring.opcode == OP_DECODE and tag % 7 == 3 else ST_OK
            assert status == want
            errors += status != ST_OK
    jobs = await bench.read(REG_STAT_JOBS)
    assert jobs == target * len(rings), f"STAT_JOBS {jobs}"
    assert await bench.read(REG_STAT_ERRORS) == errors
    dut._log.info("traffic: %d jobs over %d rings in %d cycles, %d with an error status", jobs, len(rings),
                  bench.cycle, errors)


@cocotb.test()
async def jq_priority(dut):
    """Higher-priority rings are served first and equal priorities take turns."""
    bench = await start(dut, 23, 100000, "jq_priority")
    bench.dec.stalled = True
    low = RingSoftware(bench, 1, 4, OP_DECODE, 1)
    high_a = RingSoftware(bench, 4, 4, OP_DECODE, 6)
    high_b = RingSoftware(bench, 5, 4, OP_DECODE, 6)
    for ring in (low, high_a, high_b):
        await ring.setup()
        await ring.post(6)
    for _ in range(300):
        await RisingEdge(bench.clk)
    bench.dec.stalled = False
    bench.dec.p_ready = 1.0
    await drain(bench, [low, high_a, high_b], 50000)
    order = [ring for ring, _, _ in bench.dec.seen]
    dut._log.info("priority: decode path took rings %s", order)
    assert order.count(1) == 6 and order.count(4) == 6 and order.count(5) == 6
    early = order[:2]
    rest = order[2:]
    last_high = max(k for k, ring in enumerate(rest) if ring != 1)
    assert all(ring != 1 for ring in rest[:last_high + 1]), "low-priority ring served before a high one"
    highs = [ring for ring in order if ring in (4, 5)]
    longest = run_length = 1
    for previous, current in zip(highs, highs[1:]):
        run_length = run_length + 1 if current == previous else 1
        longest = max(longest, run_length)
    assert longest <= 2, f"equal priorities do not alternate: {highs}"
    assert early.count(1) <= 2


@cocotb.test()
async def jq_abort(dut):
    """Abort with jobs in the path and in the queue, then re-enable and finish the ring."""
    bench = await start(dut, 24, 150000, "jq_abort")
    bench.dec.latency = (300, 400)
    ring = RingSoftware(bench, 2, 4, OP_DECODE, 3)
    other = RingSoftware(bench, 3, 4, OP_ENCODE, 3)
    await ring.setup()
    await other.setup()
    await ring.post(12)
    await other.post(5)
    await bench.wait_until(lambda: len(bench.dec.seen) >= 3, 5000, "three jobs in the decode path")
    await ring.abort()
    await bench.wait_until(lambda: 2 in bench.aborts, 100, "abort pulse")
    dut._log.info("abort: pulse seen with %d jobs taken", len(bench.dec.seen))
    statuses = {}
    for _ in range(200):
        await ring.consume(statuses.setdefault(2, []))
        tail = await ring.read(RING_TAIL)
        if ring.cpl_tail == tail:
            break
        for _ in range(50):
            await RisingEdge(bench.clk)
    status = await ring.read(RING_STATUS)
    tail = await ring.read(RING_TAIL)
    assert status & 3 == STATE_STOPPED, f"STATUS {status:#x}"
    assert 3 <= tail < 12
    aborted = [s for _, s in statuses[2]]
    dut._log.info("abort: %d jobs taken before the abort, statuses %s", tail, aborted)
    assert aborted.count(ST_ABORTED) >= 1 and set(aborted) <= {ST_OK, ST_ABORTED}
    first_aborted = aborted.index(ST_ABORTED)
    assert all(s == ST_ABORTED for s in aborted[first_aborted:]), "a job after an aborted one completed normally"

    # Nothing more is taken until the ring is enabled again
    seen = len(bench.dec.seen)
    for _ in range(500):
        await RisingEdge(bench.clk)
    assert len(bench.dec.seen) == seen and await ring.read(RING_TAIL) == tail
    bench.dec.latency = (5, 40)
    await ring.enable()
    await drain(bench, [ring, other], 50000, statuses)
    assert [s for _, s in statuses[2][len(aborted):]] == [ST_OK] * (12 - tail)
    check_once(bench, [ring, other])
    dut._log.info("abort: ring finished after re-enable")


@cocotb.test()
async def jq_abort_queued(dut):
    """Abort while jobs wait in the queue for a busy path: queued jobs complete as aborted without running."""
    bench = await start(dut, 30, 80000, "jq_abort_queued")
    bench.dec.latency = (1000, 1200)
    ring = RingSoftware(bench, 5, 4, OP_DECODE, 0)
    await ring.setup()
    await ring.post(8)
    await bench.wait_until(lambda: len(bench.dec.seen) >= 2, 5000, "two jobs in the decode path")
    bench.dec.p_ready = 0.0
    for _ in range(200):
        await RisingEdge(bench.clk)
    in_path = len(bench.dec.seen)
    taken = await ring.read(RING_TAIL)
    dut._log.info("abort queued: %d jobs in the path, %d taken", in_path, taken)
    assert taken == in_path + 2, "the queue did not hold two prefetched jobs"

    # The job already offered to the path goes there, the one behind it never does
    await ring.abort()
    bench.dec.p_ready = 1.0
    statuses = {}
    for _ in range(100):
        await ring.consume(statuses.setdefault(5, []))
        if ring.cpl_tail == taken:
            break
        for _ in range(50):
            await RisingEdge(bench.clk)
    assert [s for _, s in statuses[5]] == [ST_ABORTED] * taken
    assert len(bench.dec.seen) == in_path + 1, "a queued job reached the path after the abort"
    await ring.enable()
    await drain(bench, [ring], 30000, statuses)
    assert [s for _, s in statuses[5]] == [ST_ABORTED] * taken + [ST_OK] * (8 - taken)
    check_once(bench, [ring])
    dut._log.info("abort queued: %d aborted, one of them by the queue, the rest ran after re-enable", taken)


@cocotb.test()
async def jq_flush(dut):
    """Flush of a stopped ring completes every posted descriptor without running it."""
    bench = await start(dut, 25, 60000, "jq_flush")
    ring = RingSoftware(bench, 4, 3, OP_ENCODE, 0)
    await ring.setup()
    await ring.post(3)
    statuses = {}
    await drain(bench, [ring], 10000, statuses)
    await ring.stop()
    await ring.post(5)
    for _ in range(300):
        await RisingEdge(bench.clk)
    assert await ring.read(RING_TAIL) == 3
    await ring.flush()
    await drain(bench, [ring], 20000, statuses)
    assert [s for _, s in statuses[4]] == [ST_OK] * 3 + [ST_FLUSHED] * 5
    assert len(bench.enc.seen) == 3
    assert await ring.read(RING_TAIL) == 8 and (await ring.read(RING_STATUS)) & 3 == STATE_STOPPED
    dut._log.info("flush: five descriptors completed as flushed, none ran")


@cocotb.test()
async def jq_flush_then_post(dut):
    """A flush covers the descriptors posted before its write, and later ones run after enable."""
    bench = await start(dut, 26, 60000, "jq_flush_then_post")
    ring = RingSoftware(bench, 2, 4, OP_DECODE, 0)
    await ring.setup(enable=False)
    await ring.post(3)
    await ring.flush()
    await ring.post(2)
    for _ in range(400):
        await RisingEdge(bench.clk)
    tail = await ring.read(RING_TAIL)
    dut._log.info("flush then post: TAIL %d after the flush", tail)
    assert tail == 3, f"TAIL {tail}, the flush took descriptors posted after it"
    await ring.enable()
    statuses = {}
    await drain(bench, [ring], 20000, statuses)
    assert [s for _, s in statuses[2]] == [ST_FLUSHED] * 3 + [ST_OK] * 2
    assert [index for ring_id, index, _ in bench.dec.seen] == [3, 4]
    dut._log.info("flush then post: three flushed, the two later descriptors ran")


@cocotb.test()
async def jq_fetch_error(dut):
    """A descriptor fetch error stops the ring at that descriptor and it restarts there."""
    bench = await start(dut, 26, 80000, "jq_fetch_error")
    ring = RingSoftware(bench, 0, 4, OP_DECODE, 0)
    await ring.setup()
    await bench.write(REG_IRQ_ENABLE, 0xFF00)
    error = (ring.desc_base + 64 * 3, ring.desc_base + 64 * 4, DECERR)
    bench.mem.errors.append(error)
    await ring.post(6)
    await bench.wait_until(lambda: dut.irq.value == 1, 10000, "error interrupt")
    status = await ring.read(RING_STATUS)
    assert status & 3 == STATE_ERROR and (status >> 8) & 0xF == 1, f"STATUS {status:#x}"
    assert await ring.read(RING_ERR_SLOT) == 3 and await ring.read(RING_TAIL) == 3
    assert await ring.read(RING_ERR_INFO) == DECERR
    assert (await bench.read(REG_IRQ_STATUS)) & 0xFF00 == 0x0100
    dut._log.info("fetch error: ring stopped at descriptor 3")
    await bench.write(REG_IRQ_STATUS, 0x0100)
    assert not dut.irq.value
    bench.mem.errors.remove(error)
    await ring.enable()
    await drain(bench, [ring], 30000)
    assert [index for _, index, _ in bench.dec.seen] == list(range(6))
    dut._log.info("fetch error: restart at descriptor 3, every job ran once")


@cocotb.test()
async def jq_completion_error(dut):
    """A record write error holds records until re-enable, then writes them in order."""
    bench = await start(dut, 27, 120000, "jq_completion_error")
    bench.dec.latency = (100, 150)
    ring = RingSoftware(bench, 1, 4, OP_DECODE, 0)
    await ring.setup()
    await bench.write(REG_IRQ_ENABLE, 0xFF00)
    error = (ring.cpl_base + 64 * 2, ring.cpl_base + 64 * 3, SLVERR)
    bench.mem.errors.append(error)
    await ring.post(14)
    await bench.wait_until(lambda: dut.irq.value == 1, 10000, "error interrupt")
    status = await ring.read(RING_STATUS)
    assert status & 3 == STATE_ERROR and (status >> 8) & 0xF == 2, f"STATUS {status:#x}"
    assert await ring.read(RING_ERR_SLOT) == 2 and await ring.read(RING_CPL_HEAD) == 2
    assert await ring.read(RING_ERR_INFO) == SLVERR
    taken = await ring.read(RING_TAIL)
    dut._log.info("completion error: record 2 failed with %d descriptors taken", taken)
    assert taken < 14

    # Jobs already taken finish, their records are held
    await bench.wait_until(lambda: not bench.dec.inflight, 20000, "taken jobs to finish")
    for _ in range(500):
        await RisingEdge(bench.clk)
    assert await ring.read(RING_CPL_HEAD) == 2 and await ring.read(RING_TAIL) == taken
    assert len(bench.dec.seen) == taken
    bench.mem.errors.remove(error)
    statuses = {}
    await ring.enable()
    await drain(bench, [ring], 30000, statuses)
    assert [index for index, _ in statuses[1]] == list(range(14))
    assert all(s == ST_OK for _, s in statuses[1])
    assert [index for _, index, _ in bench.dec.seen] == list(range(14)), "a job ran twice"
    dut._log.info("completion error: held records written in order, fetching resumed at %d", taken)


@cocotb.test()
async def jq_wrong_opcode(dut):
    """An encode descriptor on a decode ring completes as a parameter error in its place."""
    bench = await start(dut, 28, 60000, "jq_wrong_opcode")
    ring = RingSoftware(bench, 6, 3, OP_DECODE, 0)
    await ring.setup()
    await ring.post(2)
    await ring.post(1, opcode=OP_ENCODE)
    await ring.post(1, opcode=7)
    await ring.post(3)
    statuses = {}
    await drain(bench, [ring], 20000, statuses)
    assert [s for _, s in statuses[6]] == [ST_OK] * 2 + [ST_PARAM_ERR] * 2 + [ST_OK] * 3
    assert len(bench.dec.seen) == 5 and not bench.enc.seen
    dut._log.info("wrong opcode: two parameter errors in order, no job reached a path")


B_LATENCY = 12


@cocotb.test()
async def jq_irq_clear_race(dut):
    """A W1C of a completion bit from two cycles before to two cycles after the cycle its record sets the bit.

    An event wins over a W1C in the same cycle, and a W1C in any later cycle clears the bit. The offset is the
    cycle in which the register file performs the W1C (the cycle after the write is accepted) less the cycle in
    which the record's completion reaches IRQ_STATUS (the cycle before irq rises). The memory model answers every
    write a fixed B_LATENCY cycles after its data, so the cycle of each record's B response, and from the first
    record that of its IRQ_STATUS set, are known ahead.
    """
    bench = await start(dut, 30, 60000, "jq_irq_clear_race", latency=(B_LATENCY, B_LATENCY), p_valid=1.0)
    regfile = dut.u_regfile
    ring = RingSoftware(bench, 0, 4, OP_DECODE, 0)
    await ring.setup()
    await bench.write(REG_IRQ_ENABLE, 0x1)

    # Record B responses, IRQ_STATUS sets, performed W1C writes and irq rises by cycle
    trace = {"dues": set(), "b": [], "sets": [], "w1c": [], "rises": [], "irq": 0}
    new_b = Event()

    def watch(cycle):
        for queue in bench.axi.bresp.values():
            for due, _ in queue:
                if due not in trace["dues"]:
                    trace["dues"].add(due)
                    trace["b"].append(due)
                    new_b.set()
        if regfile.irq_cpl_set.value and int(regfile.irq_cpl_ring.value) == 0:
            trace["sets"].append(cycle)
        if regfile.do_write.value and int(regfile.aw_addr_reg.value) == REG_IRQ_STATUS:
            trace["w1c"].append(cycle)
        irq = int(dut.irq.value)
        if irq and not trace["irq"]:
            trace["rises"].append(cycle)
        trace["irq"] = irq

    bench.watchers.append(watch)

    async def one_record(offset, rise_after_b):
        new_b.clear()
        await ring.post(1)
        await new_b.wait()
        b_cycle = trace["b"][-1]
        op = None
        if offset is not None:
            op = bench.write_op(REG_IRQ_STATUS, 0x1)
            accept = b_cycle + rise_after_b - 2 + offset
            bench.at_cycle(accept, lambda: bench.lite.submit(op))
        await bench.wait_until(lambda: any(c > b_cycle for c in trace["rises"]), 2000,
                               f"irq to rise after the record's B response (W1C offset {offset})")
        if op is not None:
            await op["event"].wait()
        for _ in range(10):
            await RisingEdge(bench.clk)
        sets = [c for c in trace["sets"] if c > b_cycle]
        assert len(sets) == 1, f"record with B at {b_cycle}: IRQ_STATUS sets at {sets}"
        return b_cycle, sets[0]

    # Measure the cycles from a record's B response to its IRQ_STATUS set
    b_cycle, set_cycle = await one_record(None, 0)
    rise = min(c for c in trace["rises"] if c > b_cycle)
    assert rise == set_cycle + 1, f"irq rose at {rise}, the bit was set in {set_cycle}"
    rise_after_b = rise - b_cycle
    dut._log.info("irq race: IRQ_STATUS bit 0 set %d cycles after the record's B response", rise_after_b - 1)
    await bench.write(REG_IRQ_STATUS, 0x1)
    await ring.consume()

    for offset in range(-2, 3):
        b_cycle, set_cycle = await one_record(offset, rise_after_b)
        assert set_cycle - b_cycle == rise_after_b - 1, f"offset {offset}: set {set_cycle - b_cycle} after B"
        performed = [c for c in trace["w1c"] if c > b_cycle - B_LATENCY]
        assert len(performed) == 1, f"offset {offset}: W1C performed in cycles {performed}"
        assert performed[0] - set_cycle == offset, \
            f"offset {offset}: W1C performed {performed[0] - set_cycle} cycles from the set"

        # Check the outcome against the rule
        want = 1 if offset <= 0 else 0
        status = await bench.read(REG_IRQ_STATUS)
        assert status & 1 == want, f"W1C at offset {offset}: IRQ_STATUS {status:#x}, bit 0 should be {want}"
        assert int(dut.irq.value) == want, f"W1C at offset {offset}: irq {dut.irq.value}, should be {want}"
        dut._log.info("irq race: W1C at offset %+d leaves bit 0 %s", offset, "set" if want else "clear")
        await bench.write(REG_IRQ_STATUS, 0x1)
        assert (await bench.read(REG_IRQ_STATUS)) & 1 == 0
        await ring.consume()


@cocotb.test()
async def jq_reset(dut):
    """Reset with jobs in flight, quiet ports in reset, a register read in the first cycle after."""
    bench = await start(dut, 29, 80000, "jq_reset")
    bench.dec.latency = (50, 100)
    ring = RingSoftware(bench, 0, 4, OP_DECODE, 0)
    await ring.setup()
    await ring.post(10)
    await bench.wait_until(lambda: len(bench.dec.seen) >= 2, 5000, "jobs in flight")
    bench.paused = True
    await RisingEdge(bench.clk)
    bench.reset_models()
    bench.idle_inputs()
    dut.rst_n.value = 0
    for k in range(5):
        await RisingEdge(bench.clk)
        await ReadOnly()
        if k:
            for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                         "m_dec_job_valid", "m_enc_job_valid", "s_dec_cpl_ready", "m_axi_arvalid", "m_axi_awvalid",
                         "m_axi_wvalid", "m_axi_rready", "m_axi_bready", "irq", "abort_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
    await RisingEdge(bench.clk)
    dut.rst_n.value = 1
    await RisingEdge(bench.clk)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = REG_ID
    await ReadOnly()
    assert dut.s_axil_arready.value == 1, "register read refused in the first cycle after reset"
    await RisingEdge(bench.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert dut.s_axil_rvalid.value == 1 and int(dut.s_axil_rdata.value) == 0x4E52564C
    await RisingEdge(bench.clk)
    dut.s_axil_rready.value = 0
    dut._log.info("reset: first-cycle read returned the ID")
    bench.paused = False
    assert await ring.read(RING_TAIL) == 0 and await ring.read(RING_STATUS) == 0
    ring = RingSoftware(bench, 0, 4, OP_DECODE, 0)
    await ring.setup()
    await ring.post(3)
    await drain(bench, [ring], 20000)
    dut._log.info("reset: ring ran three jobs after reset")


class OffsetTables:
    """Expected content of both offset tables, kept from the writes that the specification accepts."""

    def __init__(self, bench):
        self.bench = bench
        self.words = {REG_OFFSET_BG1: [0] * OFFSET_WORDS, REG_OFFSET_BG2: [0] * OFFSET_WORDS}

    @staticmethod
    def rows(base):
        return BG1_ROWS if base == REG_OFFSET_BG1 else BG2_ROWS

    def accept(self, base, word, data, strb=0xF):
        mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1) & table_mask(word, self.rows(base))
        self.words[base][word] = (self.words[base][word] & ~mask) | (data & mask)

    async def write(self, base, word, data, strb=0xF):
        """Write one table word, update the expectation if the answer is OKAY, and return BRESP."""
        resp = await self.bench.write(base + 4 * word, data, strb, check=False)
        if resp == OKAY:
            self.accept(base, word, data, strb)
        return resp

    async def check(self, what):
        for base, words in self.words.items():
            for word, want in enumerate(words):
                got = await self.bench.read(base + 4 * word)
                assert got == want, f"{what}: table word {base + 4 * word:#x} reads {got:#010x}, expected {want:#010x}"


async def dec_status(bench):
    return await bench.read(REG_DEC_STATUS)


async def expect_refused(bench, tables, what, word=2):
    """DEC_STATUS shows a job held, and a table write gets SLVERR and changes nothing."""
    status = await dec_status(bench)
    assert status == 0, f"{what}: DEC_STATUS {status:#x} with the decode path holding a job"
    resp = await tables.write(REG_OFFSET_BG2, word, bench.rng.getrandbits(32))
    assert resp == SLVERR_RESP, f"{what}: table write answered {resp}, expected SLVERR"
    await tables.check(what)
    bench.dut._log.info("offset tables: %s, write refused with SLVERR and the tables unchanged", what)


async def expect_accepted(bench, tables, what, word=1):
    status = await dec_status(bench)
    assert status == 1, f"{what}: DEC_STATUS {status:#x} with the decode path idle"
    resp = await tables.write(REG_OFFSET_BG1, word, bench.rng.getrandbits(32))
    assert resp == OKAY, f"{what}: table write answered {resp}, expected OKAY"
    await tables.check(what)
    bench.dut._log.info("offset tables: %s, write accepted", what)


@cocotb.test()
async def jq_offset_tables(dut):
    """Offset tables reset to zero, read back under strobes, unused entries read zero, neighbours unmapped."""
    bench = await start(dut, 41, 30000, "jq_offset_tables")
    tables = OffsetTables(bench)
    assert await dec_status(bench) == 1, "DEC_STATUS does not show an idle decode path after reset"
    await tables.check("after reset")
    dut._log.info("offset tables: every word reads zero after reset and DEC_STATUS shows idle")
    for base in (REG_OFFSET_BG1, REG_OFFSET_BG2):
        for word in range(OFFSET_WORDS):
            assert await tables.write(base, word, bench.rng.getrandbits(32)) == OKAY
        await tables.check(f"full words of {base:#x}")
        for word in (0, 3, 5):
            for strb in (0x1, 0x6, 0x8):
                assert await tables.write(base, word, bench.rng.getrandbits(32), strb) == OKAY
        assert await tables.write(base, 5, 0xFFFFFFFF) == OKAY
    await tables.check("after strobed writes")
    last1 = await bench.read(REG_OFFSET_BG1 + 20)
    last2 = await bench.read(REG_OFFSET_BG2 + 20)
    assert last1 == 0x00FFFFFF and last2 == 0x000000FF, f"last words {last1:#x} {last2:#x}"
    dut._log.info("offset tables: strobes honoured, entries past rows 45 and 41 read zero")
    for addr in (0x318, 0x31C, 0x338, 0x33C):
        assert await bench.write(addr, 0xFFFFFFFF) == OKAY
        assert await bench.read(addr) == 0, f"{addr:#x} reads non-zero"
    await tables.check("after writes to the unmapped neighbours")
    dut._log.info("offset tables: 0x318, 0x31C, 0x338 and 0x33C are unmapped")


@cocotb.test()
async def jq_offset_refused(dut):
    """Table writes are refused while a decode ring runs or holds jobs, and accepted once it is idle."""
    bench = await start(dut, 42, 120000, "jq_offset_refused")
    tables = OffsetTables(bench)
    dec = RingSoftware(bench, 3, 4, OP_DECODE, 1)
    enc = RingSoftware(bench, 6, 4, OP_ENCODE, 1)
    await dec.setup()
    await expect_refused(bench, tables, "decode ring running with nothing posted")
    await dec.stop()
    await expect_accepted(bench, tables, "decode ring stopped with nothing posted")

    # An encode ring never holds the decode path
    await enc.setup()
    await enc.post(6)
    await expect_accepted(bench, tables, "encode ring running with jobs")
    await drain(bench, [enc], 20000)

    # Jobs in flight hold the path after their ring stops
    bench.dec.latency = (1500, 1600)
    await dec.enable()
    await dec.post(4)
    await bench.wait_until(lambda: len(bench.dec.seen) >= 2, 5000, "decode jobs in the path")
    await dec.stop()
    await expect_refused(bench, tables, "decode ring stopped with jobs in flight")
    taken = await dec.read(RING_TAIL)
    for _ in range(200):
        await dec.consume()
        if dec.cpl_tail == taken:
            break
        for _ in range(50):
            await RisingEdge(bench.clk)
    assert taken < dec.head and dec.cpl_tail == taken
    await expect_accepted(bench, tables, "decode ring stopped, its taken jobs completed, descriptors still posted",
                          word=4)

    # A ring retyped to encode still holds the path while its decode jobs run
    bench.dec.latency = (800, 900)
    before = len(bench.dec.seen)
    await dec.enable()
    await dec.post(3)
    await bench.wait_until(lambda: len(bench.dec.seen) >= before + dec.head - taken, 5000, "decode jobs in the path")
    await bench.write(ring_reg(dec.ring, RING_CTRL), 0x2 | (dec.prio << 4))
    await expect_refused(bench, tables, "ring retyped to encode while its decode jobs run")
    await bench.wait_until(lambda: not bench.dec.inflight, 5000, "decode jobs to complete")
    for _ in range(50):
        await RisingEdge(bench.clk)
    await expect_accepted(bench, tables, "retyped ring after its decode jobs completed", word=0)
    await drain(bench, [dec], 20000)
    await bench.write(ring_reg(dec.ring, RING_CTRL), dec.prio << 4)

    # The same with decode jobs still waiting in the queue for the path
    bench.dec.stalled = True
    bench.dec.latency = (5, 40)
    await dec.enable()
    dec.stage(2)
    await bench.write(ring_reg(dec.ring, RING_HEAD), dec.head)
    for _ in range(200):
        await RisingEdge(bench.clk)
    assert not bench.dec.inflight and int(dut.u_job_queue.dec_queued.value) == 1
    await bench.write(ring_reg(dec.ring, RING_CTRL), 0x2 | (dec.prio << 4))
    await expect_refused(bench, tables, "ring retyped to encode with decode jobs waiting for the path")
    bench.dec.stalled = False
    await bench.wait_until(lambda: not bench.dec.inflight and int(dut.u_job_queue.dec_queued.value) == 0, 5000,
                           "waiting jobs")
    await drain(bench, [dec], 20000)
    await expect_accepted(bench, tables, "retyped ring idle", word=3)


@cocotb.test()
async def jq_offset_race(dut):
    """A table write right behind a CTRL enable or a HEAD write, and right ahead of a CTRL enable."""
    bench = await start(dut, 43, 80000, "jq_offset_race")
    tables = OffsetTables(bench)
    dec = RingSoftware(bench, 2, 4, OP_DECODE, 0)
    enc = RingSoftware(bench, 5, 4, OP_ENCODE, 0)
    await dec.setup(enable=False)
    await enc.setup(enable=False)
    ctrl = ring_reg(dec.ring, RING_CTRL)
    head = ring_reg(dec.ring, RING_HEAD)

    # Enable of a decode ring with descriptors posted, then the table write
    await dec.post(2)
    value = bench.rng.getrandbits(32)
    resps = await bench.write_pair((ctrl, dec.ctrl_value | 1), (REG_OFFSET_BG1, value))
    assert resps == [OKAY, SLVERR_RESP], f"enable then table write answered {resps}"
    await tables.check("table write right behind an enable")
    await drain(bench, [dec], 20000)
    dut._log.info("offset race: a table write behind a decode ring enable gets SLVERR")

    # Enable of an empty decode ring, then the table write
    await dec.stop()
    resps = await bench.write_pair((ctrl, dec.ctrl_value | 1), (REG_OFFSET_BG1 + 4, value))
    assert resps == [OKAY, SLVERR_RESP], f"enable of an empty ring then table write answered {resps}"
    await tables.check("table write right behind an enable of an empty ring")

    # HEAD write to a running decode ring, then the table write
    dec.stage(1)
    resps = await bench.write_pair((head, dec.head), (REG_OFFSET_BG2, value))
    assert resps == [OKAY, SLVERR_RESP], f"HEAD write to a running ring then table write answered {resps}"
    await tables.check("table write right behind a HEAD write to a running ring")
    await drain(bench, [dec], 20000)
    dut._log.info("offset race: a table write behind a HEAD write to a running decode ring gets SLVERR")

    # HEAD write to a stopped decode ring posts nothing that runs, so the table write is accepted
    await dec.stop()
    dec.stage(2)
    resps = await bench.write_pair((head, dec.head), (REG_OFFSET_BG2 + 8, value))
    assert resps == [OKAY, OKAY], f"HEAD write to a stopped ring then table write answered {resps}"
    tables.accept(REG_OFFSET_BG2, 2, value)
    await tables.check("table write right behind a HEAD write to a stopped ring")
    dut._log.info("offset race: a table write behind a HEAD write to a stopped ring is accepted")

    # Table write, then the enable right behind it
    value = bench.rng.getrandbits(32)
    resps = await bench.write_pair((REG_OFFSET_BG1 + 12, value), (ctrl, dec.ctrl_value | 1))
    assert resps == [OKAY, OKAY], f"table write then enable answered {resps}"
    tables.accept(REG_OFFSET_BG1, 3, value)
    await tables.check("table write right ahead of an enable")
    await drain(bench, [dec], 20000)
    dut._log.info("offset race: a table write right ahead of an enable is accepted")

    # Enable of an encode ring never holds the path
    await dec.stop()
    enc.stage(2)
    await bench.write(ring_reg(enc.ring, RING_HEAD), enc.head)
    value = bench.rng.getrandbits(32)
    resps = await bench.write_pair((ring_reg(enc.ring, RING_CTRL), enc.ctrl_value | 1), (REG_OFFSET_BG2 + 20, value))
    assert resps == [OKAY, OKAY], f"encode ring enable then table write answered {resps}"
    tables.accept(REG_OFFSET_BG2, 5, value)
    await tables.check("table write right behind an encode ring enable")
    await drain(bench, [enc], 20000)
    dut._log.info("offset race: a table write behind an encode ring enable is accepted")


class DecCtrl:
    """Expected DEC_CTRL from the writes that the specification accepts, checked on the register and the port."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.value = DEC_CTRL_RESET

    async def write(self, data, strb=0xF):
        resp = await self.bench.write(REG_DEC_CTRL, data, strb, check=False)
        if resp == OKAY and strb & 1:
            self.value = data & 0x3
        return resp

    async def check(self, what):
        got = await self.bench.read(REG_DEC_CTRL)
        assert got == self.value, f"{what}: DEC_CTRL reads {got:#x}, expected {self.value:#x}"
        port = int(self.port.value)
        assert port == self.value, f"{what}: min1_corr_en {port:#x}, expected {self.value:#x}"


async def expect_ctrl(bench, ctrl, resp_want, what):
    """Write a DEC_CTRL value other than the one in place and check the answer and the value kept."""
    value = ctrl.value ^ bench.rng.randint(1, 3) | (bench.rng.getrandbits(30) << 2)
    status = await dec_status(bench)
    assert status == int(resp_want == OKAY), f"{what}: DEC_STATUS {status:#x}"
    resp = await ctrl.write(value)
    assert resp == resp_want, f"{what}: DEC_CTRL write answered {resp}, expected {resp_want}"
    await ctrl.check(what)
    bench.dut._log.info("DEC_CTRL: %s, write %s, value %#x", what, "accepted" if resp == OKAY else "refused",
                        ctrl.value)


@cocotb.test()
async def jq_dec_ctrl(dut):
    """DEC_CTRL resets to 0x3, keeps two bits under strobes, and follows the offset tables' write rule."""
    bench = await start(dut, 44, 120000, "jq_dec_ctrl")
    ctrl = DecCtrl(bench, dut.u_regfile.min1_corr_en)
    await ctrl.check("after reset")
    for value in (0, 1, 2, 3, 0xFFFFFFFC, 0xFFFFFFFD, 0xFFFFFFFE, 0xFFFFFFFF):
        assert await ctrl.write(value) == OKAY
        await ctrl.check(f"written {value:#x}")
    dut._log.info("DEC_CTRL: 0x3 after reset, values 0 to 3 read back, bits 31:2 read zero")
    assert await ctrl.write(0, strb=0xE) == OKAY
    await ctrl.check("write without byte 0")
    assert await ctrl.write(0xFFFFFF02, strb=0x1) == OKAY
    await ctrl.check("write of byte 0 alone")
    dut._log.info("DEC_CTRL: byte strobes honoured")

    # Refused while a decode ring runs or its jobs are in flight
    dec = RingSoftware(bench, 1, 4, OP_DECODE, 2)
    await dec.setup()
    await expect_ctrl(bench, ctrl, SLVERR_RESP, "decode ring running with nothing posted")
    resp = await ctrl.write(ctrl.value ^ 3, strb=0x0)
    assert resp == SLVERR_RESP, f"DEC_CTRL write without strobes on a running ring answered {resp}"
    await ctrl.check("write without strobes on a running ring")
    bench.dec.latency = (1500, 1600)
    await dec.post(2)
    await bench.wait_until(lambda: len(bench.dec.seen) >= 2, 5000, "decode jobs in the path")
    await dec.stop()
    await expect_ctrl(bench, ctrl, SLVERR_RESP, "decode ring stopped with jobs in flight")
    await drain(bench, [dec], 20000)
    await expect_ctrl(bench, ctrl, OKAY, "decode ring stopped, its jobs completed")

    bench.dec.latency = (5, 40)

    # Writes right behind an enable or a HEAD write, and right ahead of an enable
    ctrl_reg = ring_reg(dec.ring, RING_CTRL)
    head = ring_reg(dec.ring, RING_HEAD)
    resps = await bench.write_pair((ctrl_reg, dec.ctrl_value | 1), (REG_DEC_CTRL, ctrl.value ^ 3))
    assert resps == [OKAY, SLVERR_RESP], f"enable then DEC_CTRL write answered {resps}"
    await ctrl.check("DEC_CTRL write right behind an enable")
    dec.stage(1)
    resps = await bench.write_pair((head, dec.head), (REG_DEC_CTRL, ctrl.value ^ 1))
    assert resps == [OKAY, SLVERR_RESP], f"HEAD write to a running ring then DEC_CTRL write answered {resps}"
    await ctrl.check("DEC_CTRL write right behind a HEAD write to a running ring")
    await drain(bench, [dec], 20000)
    await dec.stop()
    dec.stage(1)
    await bench.write(head, dec.head)
    value = ctrl.value ^ 2
    resps = await bench.write_pair((REG_DEC_CTRL, value), (ctrl_reg, dec.ctrl_value | 1))
    assert resps == [OKAY, OKAY], f"DEC_CTRL write then enable answered {resps}"
    ctrl.value = value
    await ctrl.check("DEC_CTRL write right ahead of an enable")
    await drain(bench, [dec], 20000)
    dut._log.info("DEC_CTRL: refused behind an enable or a HEAD write, accepted ahead of an enable")

    # A reset returns DEC_CTRL to 0x3
    bench.paused = True
    await RisingEdge(bench.clk)
    bench.reset_models()
    bench.idle_inputs()
    await reset(dut, bench.clk)
    bench.paused = False
    ctrl.value = DEC_CTRL_RESET
    await ctrl.check("after a second reset")
    dut._log.info("DEC_CTRL: 0x3 again after a reset")


def test_job_queue():
    run("job_queue", "nrv_job_queue_tb", "test_job_queue",
        sources=["rtl/common/nrv_fifo.v", "rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo_ram.v",
                 "rtl/sys/nrv_dma_burst.v", "rtl/sys/nrv_dma_rd_chan.v", "rtl/sys/nrv_dma_wr_chan.v",
                 "rtl/sys/nrv_dma_arbiter.v", "rtl/sys/nrv_dma.v", "rtl/sys/nrv_regfile.v",
                 "rtl/sys/nrv_job_queue.v", "rtl/sys/nrv_job_queue_record.v", "dv/tests/job_queue/nrv_job_queue_tb.v",
                 "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_regfile_sva.sv", "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_dma_sva.sv",
                 "rtl/sva/nrv_dma_rd_chan_sva.sv", "rtl/sva/nrv_dma_wr_chan_sva.sv", "rtl/sva/nrv_job_queue_sva.sv",
                 "rtl/sva/nrv_job_queue_record_sva.sv", "rtl/sva/nrv_cover_dma.sv",
                 "rtl/sva/nrv_cover_dma_burst.sv", "rtl/sva/nrv_cover_job_queue.sv"],
        test_dir=Path(__file__).parent)


def test_regfile_inline():
    run("job_queue_regfile_inline", "nrv_regfile", "regfile_inline_tests",
        sources=["rtl/sys/nrv_regfile.v", "rtl/sva/nrv_regfile_sva.sv"], parameters={"INLINE": 1, "ENCODER": 0},
        test_dir=Path(__file__).parent)


def test_cmd_fifo():
    run("job_queue_cmd_fifo", "nrv_cmd_fifo", "cmd_fifo_tests",
        sources=["rtl/common/nrv_fifo.v", "rtl/common/nrv_ram_1r1w.v", "rtl/common/nrv_fifo_ram.v",
                 "rtl/sys/nrv_cmd_fifo.v", "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_cmd_fifo_sva.sv",
                 "rtl/sva/nrv_cover_cmd_fifo.sv"],
        test_dir=Path(__file__).parent)
