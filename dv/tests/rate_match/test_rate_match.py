"""Rate matcher unit tests against py3gpp and the reference model."""
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

from nrv_model import ratematch  # noqa: E402
from nrv_model.params import RV_START, code_block_e  # noqa: E402
from py3gpp import nrRateMatchLDPC  # noqa: E402
from py3gpp.nrDLSCHInfo import getZlist  # noqa: E402

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
LIFTING_SIZES = [int(z) for z in getZlist()]


def make_tb(rng, bg2, zc, c, fillers, qm, nl, rv, g, ncb=None):
    """Random codewords and the command fields of every code block of one TB."""
    sys_cols = 10 if bg2 else 22
    n = (50 if bg2 else 66) * zc
    k = sys_cols * zc
    kprime = k - fillers
    ncb = n if ncb is None else ncb
    k0 = (RV_START[2 if bg2 else 1][rv] * ncb // n) * zc
    blocks = []
    for r in range(c):
        word = [rng.randrange(2) for _ in range(n)]
        for position in range(kprime - 2 * zc, k - 2 * zc):
            word[position] = 0
        blocks.append({"word": word, "e": code_block_e(g, qm, nl, c, r)})
    return {"bg2": bg2, "zc": zc, "n": n, "k": k, "kprime": kprime, "ncb": ncb, "k0": k0, "qm": qm,
            "nl": nl, "rv": rv, "g": g, "blocks": blocks,
            "name": f"bg{bg2 + 1} zc {zc} C {c} F {fillers} Qm {qm} NL {nl} rv {rv} Ncb {ncb} G {g}"}


def expected_py3gpp(tb):
    """Coded bits from py3gpp nrRateMatchLDPC (Ncb = N, NL = 1)."""
    cw = np.array([b["word"] for b in tb["blocks"]], dtype=int).T
    start, stop = tb["kprime"] - 2 * tb["zc"], tb["k"] - 2 * tb["zc"]
    cw[start:stop, :] = -1
    return [int(b) for b in nrRateMatchLDPC(cw, tb["g"], tb["rv"], MODULATION[tb["qm"]], 1)]


def expected_model(tb):
    """Coded bits from the reference model."""
    tbp = {"ZC": tb["zc"], "K0": tb["k0"], "NCB": tb["ncb"], "KPRIME": tb["kprime"], "K": tb["k"],
           "QM": tb["qm"]}
    bits = []
    for block in tb["blocks"]:
        full = [0] * (2 * tb["zc"]) + block["word"]
        bits += [int(b) for b in ratematch.rate_match(full, block["e"], tbp)]
    return bits


def to_words(bits):
    padded = bits + [0] * (-len(bits) % 64 + 128)
    return [sum(padded[i + j] << j for j in range(64)) for i in range(0, len(padded), 64)]


class RateMatchBench:
    def __init__(self, dut, clk, rng, ready_rate=1.0, cw_rate=1.0, cmd_rate=1.0):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.ready_rate = ready_rate
        self.cw_rate = cw_rate
        self.cmd_rate = cmd_rate
        self.cycles_per_block = []
        self.release_cycles = []
        self.total_cycles = 0

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_cmd_valid", "s_cmd_e", "s_cmd_k0", "s_cmd_ncb", "s_cmd_qm", "s_cmd_filler_start",
                     "s_cmd_filler_count", "s_cmd_flush", "s_cw_valid", "s_cw_half", "cw_rd_data_even",
                     "cw_rd_data_odd", "m_out_ready"):
            getattr(dut, name).value = 0

    async def run_tb(self, tb, stop_after=None):
        """Run one TB and compare the packed output; stop_after cuts the run for a reset test."""
        dut = self.dut
        commands = []
        for r, block in enumerate(tb["blocks"]):
            commands.append({
                "e": block["e"], "k0": tb["k0"], "ncb": tb["ncb"], "qm": tb["qm"],
                "filler_start": tb["kprime"] - 2 * tb["zc"], "filler_count": tb["k"] - tb["kprime"],
                "flush": int(r == len(tb["blocks"]) - 1)})
        words = [to_words(block["word"]) for block in tb["blocks"]]
        memory = {0: [], 1: []}
        total_bytes = (tb["g"] + 7) // 8
        beats_expected = (total_bytes + 63) // 64
        beats = []
        cmd_pos, cw_pos, released = 0, 0, 0
        cw_offer = False
        cmd_hold = False
        pending_read = None
        cw_start = None
        cycle = 0
        while len(beats) < beats_expected:
            if stop_after is not None and cycle >= stop_after:
                return
            # Command port
            cmd_hold = cmd_pos < len(commands) and (cmd_hold or self.rng.random() < self.cmd_rate)
            dut.s_cmd_valid.value = int(cmd_hold)
            if cmd_hold:
                command = commands[cmd_pos]
                dut.s_cmd_e.value = command["e"]
                dut.s_cmd_k0.value = command["k0"]
                dut.s_cmd_ncb.value = command["ncb"]
                dut.s_cmd_qm.value = command["qm"]
                dut.s_cmd_filler_start.value = command["filler_start"]
                dut.s_cmd_filler_count.value = command["filler_count"]
                dut.s_cmd_flush.value = command["flush"]

            # Codeword buffer: a half is offered once the block before it was released
            if not cw_offer and cw_pos < len(words) and cw_pos <= released + 1 and \
                    self.rng.random() < self.cw_rate:
                memory[cw_pos % 2] = words[cw_pos]
                cw_offer = True
            dut.s_cw_valid.value = int(cw_offer)
            dut.s_cw_half.value = cw_pos % 2
            if pending_read is not None:
                half_even, row_even, half_odd, row_odd = pending_read
                even = memory[half_even][2 * row_even] if 2 * row_even < len(memory[half_even]) else 0
                odd = memory[half_odd][2 * row_odd + 1] if 2 * row_odd + 1 < len(memory[half_odd]) else 0
                dut.cw_rd_data_even.value = even
                dut.cw_rd_data_odd.value = odd
            dut.m_out_ready.value = int(self.rng.random() < self.ready_rate)

            await ReadOnly()
            if cmd_hold and dut.s_cmd_ready.value:
                cmd_pos += 1
                cmd_hold = False
            if cw_offer and dut.s_cw_ready.value:
                cw_offer = False
                cw_pos += 1
                cw_start = cycle
            if dut.cw_rd_en.value:
                even_addr = int(dut.cw_rd_addr_even.value)
                odd_addr = int(dut.cw_rd_addr_odd.value)
                pending_read = (even_addr >> 8, even_addr & 0xFF, odd_addr >> 8, odd_addr & 0xFF)
            else:
                pending_read = None
            if dut.cw_release.value:
                released += 1
                self.release_cycles.append(self.total_cycles + cycle)
                if cw_start is not None:
                    self.cycles_per_block.append(cycle - cw_start)
            if dut.m_out_valid.value and dut.m_out_ready.value:
                beats.append(int(dut.m_out_data.value).to_bytes(64, "little"))
            await RisingEdge(self.clk)
            cycle += 1
        self.total_cycles += cycle

        # The stream must end exactly after its last beat
        for _ in range(40):
            dut.s_cmd_valid.value = 0
            dut.s_cw_valid.value = 0
            dut.m_out_ready.value = 1
            await ReadOnly()
            assert not dut.m_out_valid.value, f"{tb['name']}: extra output beat"
            await RisingEdge(self.clk)
        assert released == len(tb["blocks"]), f"{tb['name']}: {released} releases"
        got = b"".join(beats)[:total_bytes]
        bits = tb["expected"] + [0] * (-len(tb["expected"]) % 8)
        want = np.packbits(np.array(bits, dtype=np.uint8)).tobytes()
        if got != want:
            first = next(i for i in range(total_bytes) if got[i] != want[i])
            raise AssertionError(f"{tb['name']}: output differs first at byte {first}")
        dut._log.info("rate_match: %s matches (%d bits, %d beats)", tb["name"], tb["g"], len(beats))


def random_g(rng, tb_n, c, qm, nl, low=0.2, high=1.6):
    unit = qm * nl
    g = int(c * tb_n * rng.uniform(low, high)) // unit * unit
    return max(g, unit * c)


@cocotb.test()
async def rate_match_py3gpp(dut):
    """Every RV and every Qm with Ncb = N, fillers and backpressure, against py3gpp."""
    clk = start_clock(dut)
    start_watchdog(clk, 400000, "rate_match_py3gpp")
    rng = random.Random(21)
    bench = RateMatchBench(dut, clk, rng, ready_rate=0.7, cw_rate=0.8, cmd_rate=0.8)
    bench.idle_inputs()
    await reset(dut, clk)
    count = 0
    for rv in range(4):
        for qm in (1, 2, 4, 6, 8):
            bg2 = rng.randrange(2)
            zc = rng.choice([z for z in LIFTING_SIZES if z <= 96])
            c = rng.randrange(1, 4)
            k = (10 if bg2 else 22) * zc
            fillers = rng.randrange(0, k // 6)
            n = (50 if bg2 else 66) * zc
            g = random_g(rng, n, c, qm, 1)
            tb = make_tb(rng, bg2, zc, c, fillers, qm, 1, rv, g)
            tb["expected"] = expected_py3gpp(tb)
            await bench.run_tb(tb)
            count += 1
    # A start inside the filler range (rv1 at k0 = 17 Zc with fillers from 16 Zc)
    tb = make_tb(rng, 0, 10, 1, 45, 2, 1, 1, 900)
    tb["expected"] = expected_py3gpp(tb)
    await bench.run_tb(tb)
    count += 1
    dut._log.info("rate_match: %d transport blocks match py3gpp", count)


@cocotb.test()
async def rate_match_limited_buffer(dut):
    """Limited Ncb with a wrapping RV start, repetition and NL above one, against the model."""
    clk = start_clock(dut)
    start_watchdog(clk, 400000, "rate_match_limited_buffer")
    rng = random.Random(22)
    bench = RateMatchBench(dut, clk, rng, ready_rate=0.6, cw_rate=0.7, cmd_rate=0.7)
    bench.idle_inputs()
    await reset(dut, clk)
    cases = [
        # bg2, zc, C, F, Qm, NL, rv, Ncb fraction, G factor
        (0, 64, 2, 100, 2, 1, 3, 0.75, 0.9),
        (0, 36, 1, 0, 4, 2, 3, 0.70, 1.0),
        (1, 7, 1, 30, 2, 1, 3, 0.80, 2.5),
        (1, 2, 2, 5, 6, 3, 2, 0.90, 3.0),
        (0, 15, 3, 40, 8, 4, 1, 0.70, 0.8),
        (1, 52, 1, 120, 1, 2, 3, 0.72, 1.2),
        (0, 384, 1, 700, 6, 2, 3, 0.68, 0.5),
        # Ncb ends exactly at the filler end, and k0 inside the filler range
        (1, 10, 1, 20, 2, 1, 2, 0.0, 4.0),
        (0, 10, 2, 45, 4, 1, 1, 1.0, 1.5),
    ]
    for bg2, zc, c, fillers, qm, nl, rv, fraction, factor in cases:
        n = (50 if bg2 else 66) * zc
        k = (10 if bg2 else 22) * zc
        ncb = max(k - 2 * zc, int(n * fraction))
        g = random_g(rng, ncb, c, qm, nl, factor, factor)
        tb = make_tb(rng, bg2, zc, c, fillers, qm, nl, rv, g, ncb)
        tb["expected"] = expected_model(tb)
        wraps = tb["k0"] + tb["blocks"][0]["e"] > ncb
        dut._log.info("rate_match: %s, k0 %d, start run wraps Ncb: %s", tb["name"], tb["k0"], wraps)
        await bench.run_tb(tb)


@cocotb.test()
async def rate_match_cycles(dut):
    """BG1 Zc 384 code blocks with no backpressure; report cycles per code block."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "rate_match_cycles")
    rng = random.Random(23)
    bench = RateMatchBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    for qm in (2, 8):
        tb = make_tb(rng, 0, 384, 3, 200, qm, 1, 0, 3 * 25344)
        tb["expected"] = expected_py3gpp(tb)
        bench.cycles_per_block = []
        bench.release_cycles = []
        await bench.run_tb(tb)
        periods = [b - a for a, b in zip(bench.release_cycles, bench.release_cycles[1:])]
        dut._log.info("rate_match: Qm %d, E 25344, streaming cycles per code block %s, release to release %s",
                      qm, bench.cycles_per_block, periods)


@cocotb.test()
async def rate_match_reset_mid_block(dut):
    """Reset while a TB is streaming; the next TB must be clean."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "rate_match_reset_mid_block")
    rng = random.Random(24)
    bench = RateMatchBench(dut, clk, rng, ready_rate=0.8)
    bench.idle_inputs()
    await reset(dut, clk)
    tb = make_tb(rng, 0, 128, 2, 50, 4, 1, 1, 2 * 4000)
    tb["expected"] = expected_py3gpp(tb)
    await bench.run_tb(tb, stop_after=150)
    bench.idle_inputs()
    dut._log.info("rate_match: reset while streaming")
    await reset(dut, clk, cycles=3)
    tb = make_tb(rng, 1, 20, 1, 10, 2, 1, 2, 1000)
    tb["expected"] = expected_py3gpp(tb)
    await bench.run_tb(tb)


def test_rate_match():
    run("rate_match", "nrv_rate_match", "test_rate_match",
        sources=["rtl/tx/nrv_rate_match.v", "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_rate_match_sva.sv"],
        test_dir=Path(__file__).parent)
