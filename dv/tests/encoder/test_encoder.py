"""LDPC encoder unit tests against py3gpp."""
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

import py3gpp  # noqa: E402,F401
from py3gpp import nrLDPCEncode  # noqa: E402
from py3gpp.nrDLSCHInfo import getZarray, getZlist  # noqa: E402

ENCODE_MODULE = sys.modules["py3gpp.nrLDPCEncode"]
TBP_BG2 = 0
TBP_ZC = 1
TBP_ILS = 10


def set_index(zc):
    return next(i for i, sizes in enumerate(getZarray()) if zc in sizes)


def reference_codeword(bits, fillers, bg2, zc):
    """Return the N transmitted codeword bits (first 2Zc punctured), fillers as zero."""
    sys_cols = 10 if bg2 else 22
    block = np.array(bits, dtype=int).reshape(-1, 1)
    if fillers:
        block[-fillers:, 0] = -1
    if bg2 and zc <= 64:
        # py3gpp picks its set index from K and a shortened Kb here, so it is
        # driven with the set of Zc and all ten systematic columns instead
        matrix = ENCODE_MODULE._load_basegraph(set_index(zc), 2)
        clean = np.where(block[:, 0] < 0, 0, block[:, 0])
        hm_a, hm_b_inv, hm_c1, hm_c2 = ENCODE_MODULE._gen_submat(matrix, sys_cols, zc, 2)
        word = ENCODE_MODULE._encode(clean, hm_a, hm_b_inv, hm_c1, hm_c2)[2 * zc:]
    else:
        word = nrLDPCEncode(block, 2 if bg2 else 1)[:, 0]
    return [0 if b < 0 else int(b) for b in word]


def pack_words(bits):
    """Pack bits MSB first per byte into 64-bit words of memory byte order."""
    data = np.packbits(np.array(bits + [0] * (-len(bits) % 64), dtype=np.uint8))
    return [int.from_bytes(bytes(data[i:i + 8]), "little") for i in range(0, len(data), 8)]


def tbp_value(bg2, zc):
    return (int(bg2) << TBP_BG2) | (int(zc) << TBP_ZC) | (set_index(zc) << TBP_ILS)


class EncoderBench:
    def __init__(self, dut, clk, rng, valid_rate=1.0, ready_rate=1.0):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.cycle = 0
        self.start_cycle = {}
        self.done_cycle = {}

    def idle_inputs(self):
        dut = self.dut
        dut.s_bits_valid.value = 0
        dut.s_bits_data.value = 0
        dut.s_bits_last.value = 0
        dut.s_bits_tbp.value = 0
        dut.m_cw_ready.value = 0
        dut.cw_release.value = 0
        dut.cw_rd_en.value = 0
        dut.cw_rd_addr_even.value = 0
        dut.cw_rd_addr_odd.value = 0

    async def run_blocks(self, blocks):
        """Send code blocks and check every codeword read back from the buffer."""
        dut = self.dut
        words = []
        for index, block in enumerate(blocks):
            packed = pack_words(block["bits"])
            for position, word in enumerate(packed):
                words.append((index, word, position == len(packed) - 1, block["tbp"]))
        pending = list(blocks)
        send_pos = 0
        reader = "wait"
        read_row, read_rows, read_half, captured = 0, 0, 0, []
        lag = None
        checked = 0
        holding = False
        while checked < len(blocks):
            # Drive the bit stream, holding an offered word until it is taken
            drive = send_pos < len(words) and (holding or self.rng.random() < self.valid_rate)
            holding = drive
            if drive:
                index, word, last, tbp = words[send_pos]
                dut.s_bits_valid.value = 1
                dut.s_bits_data.value = word
                dut.s_bits_last.value = int(last)
                dut.s_bits_tbp.value = tbp
            else:
                dut.s_bits_valid.value = 0

            # Drive the reader
            dut.cw_release.value = 0
            dut.cw_rd_en.value = 0
            dut.m_cw_ready.value = 0
            issued = None
            if reader == "wait":
                dut.m_cw_ready.value = int(self.rng.random() < self.ready_rate)
            elif reader == "read" and read_row < read_rows:
                dut.cw_rd_en.value = 1
                dut.cw_rd_addr_even.value = (read_half << 8) | read_row
                dut.cw_rd_addr_odd.value = (read_half << 8) | read_row
                issued = read_row
                read_row += 1
            elif reader == "release":
                dut.cw_release.value = 1

            await ReadOnly()
            if lag is not None:
                captured.append(int(dut.cw_rd_data_even.value))
                captured.append(int(dut.cw_rd_data_odd.value))
            lag = issued
            if drive and dut.s_bits_ready.value:
                if words[send_pos][0] not in self.start_cycle:
                    self.start_cycle[words[send_pos][0]] = self.cycle
                send_pos += 1
                holding = False
            next_reader = reader
            if reader == "wait" and dut.m_cw_valid.value and dut.m_cw_ready.value:
                block = pending[0]
                self.done_cycle[checked] = self.cycle
                read_half = int(dut.m_cw_half.value)
                read_rows = (len(block["expected"]) + 127) // 128
                read_row, captured = 0, []
                next_reader = "read"
            elif reader == "read" and read_row >= read_rows and lag is None:
                block = pending.pop(0)
                bits = []
                for word in captured:
                    bits += [(word >> i) & 1 for i in range(64)]
                got = bits[:len(block["expected"])]
                if got != block["expected"]:
                    first = next(i for i, (a, b) in enumerate(zip(got, block["expected"])) if a != b)
                    raise AssertionError(f"{block['name']}: codeword differs first at bit {first}")
                dut._log.info("encoder: %s matches (%d bits)", block["name"], len(got))
                checked += 1
                next_reader = "release"
            elif reader == "release":
                next_reader = "wait"
            reader = next_reader
            await RisingEdge(self.clk)
            self.cycle += 1


def make_block(rng, bg2, zc, name):
    sys_cols = 10 if bg2 else 22
    k = sys_cols * zc
    fillers = rng.randrange(0, max(1, k // 5))
    bits = [rng.randrange(2) for _ in range(k - fillers)] + [0] * fillers
    return {
        "name": name,
        "bits": bits,
        "tbp": tbp_value(bg2, zc),
        "expected": reference_codeword(bits, fillers, bg2, zc),
    }


@cocotb.test()
async def encoder_every_lifting_size(dut):
    """Every lifting size on both graphs with fillers and random backpressure."""
    clk = start_clock(dut)
    start_watchdog(clk, 400000, "encoder_every_lifting_size")
    rng = random.Random(11)
    bench = EncoderBench(dut, clk, rng, valid_rate=0.8, ready_rate=0.5)
    bench.idle_inputs()
    await reset(dut, clk)
    blocks = []
    for bg2 in (0, 1):
        for zc in map(int, getZlist()):
            blocks.append(make_block(rng, bg2, zc, f"bg{bg2 + 1} zc {zc}"))
    rng.shuffle(blocks)
    dut._log.info("encoder: %d code blocks queued", len(blocks))
    await bench.run_blocks(blocks)


@cocotb.test()
async def encoder_cycles_bg1_zc384(dut):
    """Back-to-back BG1 Zc 384 code blocks with no backpressure; report cycles per code block."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "encoder_cycles_bg1_zc384")
    rng = random.Random(12)
    bench = EncoderBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    blocks = [make_block(rng, 0, 384, f"bg1 zc 384 #{i}") for i in range(4)]
    blocks += [make_block(rng, 1, 384, f"bg2 zc 384 #{i}") for i in range(4)]
    await bench.run_blocks(blocks)
    for first, last, label in ((0, 3, "BG1"), (4, 7, "BG2")):
        period = (bench.done_cycle[last] - bench.done_cycle[first]) / (last - first)
        latency = bench.done_cycle[first] - bench.start_cycle[first]
        dut._log.info("encoder: %s Zc 384 latency %d cycles, %.1f cycles per code block",
                      label, latency, period)


@cocotb.test()
async def encoder_reset_mid_block(dut):
    """Reset while a code block is being encoded; the next block must be clean."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "encoder_reset_mid_block")
    rng = random.Random(13)
    bench = EncoderBench(dut, clk, rng, valid_rate=0.9)
    bench.idle_inputs()
    await reset(dut, clk)
    block = make_block(rng, 0, 208, "before reset")
    words = pack_words(block["bits"])
    position = 0
    while position < len(words) - 3:
        dut.s_bits_valid.value = 1
        dut.s_bits_data.value = words[position]
        dut.s_bits_last.value = 0
        dut.s_bits_tbp.value = block["tbp"]
        await ReadOnly()
        if dut.s_bits_ready.value:
            position += 1
        await RisingEdge(clk)
    dut.s_bits_valid.value = 0
    dut._log.info("encoder: reset in the middle of a code block")
    await reset(dut, clk, cycles=3)
    blocks = [make_block(rng, 1, 52, "after reset bg2"), make_block(rng, 0, 2, "after reset bg1")]
    await bench.run_blocks(blocks)


def test_encoder():
    run("encoder", "nrv_ldpc_encoder", "test_encoder",
        sources=["rtl/core/nrv_bg_rom.v", "rtl/core/nrv_cyclic_shift.v", "rtl/common/nrv_ram_1r1w.v",
                 "rtl/common/nrv_fifo.v", "rtl/tx/nrv_enc_packer.v", "rtl/tx/nrv_ldpc_encoder.v", "rtl/sva/nrv_hs_checker.sv",
                 "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_ldpc_encoder_sva.sv"],
        test_dir=Path(__file__).parent)
