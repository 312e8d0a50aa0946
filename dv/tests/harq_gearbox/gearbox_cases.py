"""HARQ gearbox cases for both units"""
import math
import random

import numpy as np
from nrv_model import harq, params

from harq_gearbox_tb import DECERR, FORMAT_NAMES, FORMATS, GROUP, SLVERR, halfway_values, make_bench
from tb.clock import reset, start_clock, start_watchdog

# Circular buffers of BG1 and BG2 at Zc 2, and of BG1 at Zc 384
NCB_ZC2 = (132, 100)
NCB_FULL = 25344


def limited_ncb():
    """Limited-buffer Ncb of BG1 at Zc 384 whose last entry ends inside a byte and straddles a beat at 5 bits."""
    desc = {"opcode": 1, "bg2": 0, "A": 8424, "G": 20000, "Qm": 2, "NL": 1, "rv": 0, "lbrm_en": 1,
            "tbs_lbrm": 6281, "max_iter": 8, "pool_en": 0, "iter_cap": 8, "harq_en": 1, "harq_addr": 0,
            "new_data": 1}
    tbp = params.derive(desc)
    assert not tbp["ERR"] and tbp["ZC"] == 384
    ncb = tbp["NCB"]
    assert ncb < NCB_FULL and (5 * ncb) % 8 and (4 * ncb) % 8 and 0 < (5 * ncb) % 512 < 5
    return ncb


# Lifting sizes of TS 38.212 Table 5.3.2-1
LIFTING_SIZES = sorted(a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384)


def random_ncb(rng, largest=None):
    """Full circular buffers of either graph, or a limited buffer below one."""
    zc = rng.choice([z for z in LIFTING_SIZES if largest is None or 66 * z <= largest])
    ncb = (66 if rng.random() < 0.5 else 50) * zc
    if rng.random() < 0.3:
        ncb = rng.randint(max(ncb // 2, 1), ncb)
    return ncb


async def start(dut, kind, seed, name, cycles, **options):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    bench = make_bench(kind, dut, clk, seed, name, **options)
    bench.drive_idle()
    await reset(dut, clk)
    return bench


def summary(bench):
    bench.report()
    assert bench.transfers_checked == bench.created, \
        f"{bench.name}: {bench.transfers_checked} of {bench.created} transfers checked"


async def last_entry_sweep(dut, kind):
    """Ncb sweeps that put the end of the last entry at every bit position a format allows in a beat."""
    bench = await start(dut, kind, 101, "last_entry_sweep", 60000)
    for fmt in FORMATS:
        bits = harq.entry_bits(fmt)
        positions = 512 // math.gcd(bits, 512)
        sizes = range(100, 100 + positions)
        ends = {(bits * ncb - 1) % 512 for ncb in sizes}
        assert len(ends) == positions
        for ncb in sizes:
            bench.add(fmt, ncb)
        await bench.run_until_idle(30000)
        dut._log.info("last_entry_sweep: %s, Ncb %d to %d, last entry ending at %d bit positions of a beat, "
                      "%d on a beat boundary", FORMAT_NAMES[fmt], sizes[0], sizes[-1], len(ends),
                      sum(1 for e in ends if e == 511))
    summary(bench)


async def edge_sizes(dut, kind):
    """Zc 2 of both graphs, a limited buffer ending inside a byte and the largest buffer."""
    bench = await start(dut, kind, 102, "edge_sizes", 60000, producer=0.7, consumer=0.7, req_ready=0.7)
    sizes = NCB_ZC2 + (limited_ncb(), NCB_FULL)
    for fmt in FORMATS:
        for ncb in sizes:
            bench.add(fmt, ncb)
            bench.add(fmt, ncb)
    dut._log.info("edge_sizes: Ncb %s at every format", ", ".join(str(n) for n in sizes))
    await bench.run_until_idle(50000)
    summary(bench)


def steady_state(bench, transfer, margin=4):
    """Cycles between consecutive groups away from the ends of a transfer."""
    cycles = transfer.group_cycles
    return np.diff(cycles[margin:len(cycles) - margin])


async def full_rate(dut, kind):
    """Every peer always ready at Ncb 25,344: one group a cycle in steady state at every format."""
    bench = await start(dut, kind, 103, "full_rate", 20000, producer=1.0, consumer=1.0, req_ready=1.0,
                        latency=(0, 0))
    side = "out of" if kind == "expand" else "into"
    slow = []
    for fmt in FORMATS:
        transfers = [bench.add(fmt, NCB_FULL) for _ in range(3)]
        await bench.run_until_idle(6000)
        for transfer in transfers:
            cycles = transfer.group_cycles
            span = cycles[-1] - cycles[0] + 1
            beats = transfer.beat_cycles
            gaps = steady_state(bench, transfer)
            dut._log.info("full_rate: %s, %d groups %s the unit in %d cycles (%.3f a cycle), %d beats in %d cycles, "
                          "longest steady-state gap %d", FORMAT_NAMES[fmt], transfer.groups, side, span,
                          transfer.groups / span, transfer.beats, beats[-1] - beats[0] + 1, int(gaps.max()))
            if np.any(gaps != 1):
                late = [int(index) + 5 for index in np.flatnonzero(gaps != 1)]
                slow.append(f"{transfer.describe()} waits before groups {late[:8]}")
        between = [b.group_cycles[0] - a.group_cycles[-1] for a, b in zip(transfers, transfers[1:])]
        dut._log.info("full_rate: %s, cycles from the last group of a transfer to the first of the next: %s",
                      FORMAT_NAMES[fmt], between)
    bench.report()
    assert not slow, "full_rate: fewer than one group a cycle in steady state: " + "; ".join(slow)
    summary(bench)


async def backpressure(dut, kind):
    """Random sizes and formats with both sides stalling about half the time."""
    bench = await start(dut, kind, 104, "backpressure", 120000, producer=0.5, consumer=0.5, req_ready=0.5,
                        latency=(0, 30), log_every=20)
    rng = random.Random(104)
    for _ in range(60):
        bench.add(rng.choice(FORMATS), random_ncb(rng, 8000))
    await bench.run_until_idle(100000)
    summary(bench)


async def back_to_back(dut, kind):
    """Mixed formats and sizes with requests queued ahead of their data."""
    bench = await start(dut, kind, 105, "back_to_back", 120000, producer=0.95, consumer=0.9, req_ready=0.9,
                        latency=(0, 6), log_every=25)
    rng = random.Random(105)
    for index in range(100):
        ncb = rng.choice((NCB_ZC2[0], NCB_ZC2[1], 64, 65)) if index % 4 == 0 else random_ncb(rng)
        bench.add(FORMATS[index % 3] if index < 30 else rng.choice(FORMATS), ncb)
    await bench.run_until_idle(100000)
    dut._log.info("back_to_back: %d requests taken by the DMA client while an earlier transfer was still owed",
                  bench.overlapped)
    assert bench.overlapped > 20, "back_to_back: too few requests overlapped an earlier transfer"
    summary(bench)


async def every_value(dut, kind):
    """Every combined value -127..127 at every format, and every entry code a fetch can hold."""
    bench = await start(dut, kind, 106, "every_value", 40000, producer=0.8, consumer=0.8)
    rng = np.random.default_rng(106)
    values = np.arange(-127, 128, dtype=np.int64)
    for fmt in FORMATS:
        halfway = halfway_values(fmt)
        shuffled = np.concatenate([rng.permutation(values) for _ in range(3)])
        if kind == "compress":
            bench.add(fmt, len(values), values=values)
            bench.add(fmt, len(shuffled), values=shuffled)
        else:
            # Fetch stored values, then every entry code with sign-set index 0 and an 8-bit -128 among them
            bits = harq.entry_bits(fmt)
            bench.add(fmt, len(shuffled), payload=harq.store(shuffled, fmt))
            codes = np.concatenate([rng.permutation(1 << bits) for _ in range(512 // (1 << bits) + 2)])
            negative_zero = 1 << (bits - 1)
            assert np.count_nonzero(codes == negative_zero) >= 3
            bench.add(fmt, len(codes), payload=harq.pack(codes, fmt))
        dut._log.info("every_value: %s with %d values halfway between two levels", FORMAT_NAMES[fmt],
                      2 * len(halfway))
    await bench.run_until_idle(30000)
    summary(bench)


async def read_errors(dut, kind):
    """Error responses from the first, a middle and the last beat, each followed by a clean fetch."""
    bench = await start(dut, kind, 107, "read_errors", 120000, producer=0.8, consumer=0.7, log_every=18)
    code = SLVERR
    for fmt in FORMATS:
        for ncb in (NCB_FULL, limited_ncb(), NCB_ZC2[1]):
            beats = harq.buffer_beats(ncb, fmt)
            for beat in (0, beats // 2, beats - 1):
                bench.add(fmt, ncb, error=(beat, code))
                bench.add(fmt, ncb)
                code = DECERR if code == SLVERR else SLVERR
    await bench.run_until_idle(100000)
    summary(bench)


async def reset_mid_transfer(dut, kind):
    """Reset with a partly filled gearbox, then a request in the first cycle after reset."""
    bench = await start(dut, kind, 108, "reset_mid_transfer", 80000, producer=0.8, consumer=0.5)
    rng = random.Random(108)
    ncb = limited_ncb()
    cuts = 0
    for fmt in FORMATS:
        bits = harq.entry_bits(fmt)
        for taken in (1, 2, 3):
            cut = bench.add(fmt, ncb)
            bench.add(rng.choice(FORMATS), random_ncb(rng))

            # Run until the gearbox holds bits of the cut transfer
            for _ in range(4000):
                if kind == "expand":
                    held = len(cut.beat_cycles) * 512 - len(cut.group_cycles) * GROUP * bits
                    ready = len(cut.beat_cycles) >= taken and held > 0
                else:
                    held = len(cut.group_cycles) * GROUP * bits - len(cut.beat_cycles) * 512
                    ready = len(cut.group_cycles) >= 2 * taken - 1 and held > 0
                if ready:
                    break
                await bench.step()
            assert ready, f"reset_mid_transfer: {cut.describe()} never reached its cut point"
            dut._log.info("reset_mid_transfer: %s, reset after %d beats and %d groups of %s, %d bits held",
                          FORMAT_NAMES[fmt], len(cut.beat_cycles), len(cut.group_cycles), cut.describe(), held)
            await bench.reset_cut(cycles=2 + taken)
            cuts += 1

            # Request in the first cycle after reset and once more, both checked exactly
            await bench.first_cycle_access(bench.make(rng.choice(FORMATS), random_ncb(rng, 4000)))
            bench.add(fmt, ncb)
            await bench.run_until_idle(20000)
    bench.report()
    dut._log.info("reset_mid_transfer: %d resets, each followed by an exact transfer", cuts)
    assert bench.transfers_checked == 2 * cuts

