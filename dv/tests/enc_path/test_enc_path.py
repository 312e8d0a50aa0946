"""Encode-job controller tests: whole jobs through a DMA-client memory model."""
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

from nrv_model import job as model_job  # noqa: E402
from nrv_model import params as model_params  # noqa: E402
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrLDPCEncode, nrRateMatchLDPC  # noqa: E402
from py3gpp.nrDLSCHInfo import getZarray  # noqa: E402

ENCODE_MODULE = sys.modules["py3gpp.nrLDPCEncode"]
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
ST_OK, ST_PARAM_ERR, ST_RD_ERR, ST_WR_ERR, ST_ABORTED = 0, 1, 2, 3, 4
PH_TB_RD, PH_OUT_WR = 5, 6
SLVERR, DECERR = 2, 3


def set_index(zc):
    return next(i for i, sizes in enumerate(getZarray()) if zc in sizes)


def py3gpp_encode(desc, tb_bytes):
    """Coded bytes from py3gpp's CRC, segmentation, LDPC encoding and rate matching."""
    a = desc["A"]
    bits = np.unpackbits(np.frombuffer(tb_bytes, dtype=np.uint8))[:a].astype(int)
    with_crc = nrCRCEncode(bits, "24A" if a > 3824 else "16")[:, 0]
    bgn = 2 if desc["bg2"] else 1
    blocks = nrCodeBlockSegmentLDPC(with_crc, bgn)
    k = blocks.shape[0]
    zc = k // (10 if desc["bg2"] else 22)
    if desc["bg2"] and zc <= 64:
        # py3gpp picks a wrong set index for BG2 at small Zc, so its encoder
        # core is driven with the set of Zc and all ten systematic columns
        matrix = ENCODE_MODULE._load_basegraph(set_index(zc), 2)
        hm_a, hm_b_inv, hm_c1, hm_c2 = ENCODE_MODULE._gen_submat(matrix, 10, zc, 2)
        words = []
        for column in blocks.T:
            clean = np.where(column < 0, 0, column)
            word = np.array(ENCODE_MODULE._encode(clean, hm_a, hm_b_inv, hm_c1, hm_c2)[2 * zc:], dtype=int)
            word[:k - 2 * zc][column[2 * zc:] < 0] = -1
            words.append(word)
        coded = np.array(words).T
    else:
        coded = nrLDPCEncode(blocks, bgn)
    out = nrRateMatchLDPC(coded, desc["G"], desc["rv"], MODULATION[desc["Qm"]], 1)
    return np.packbits(np.array(out, dtype=np.uint8)).tobytes()


def valid_a(rng, bg2, low, high):
    """A random TB size that segments without a parameter error, and its sizes."""
    while True:
        a = rng.randrange(low, high) // 8 * 8
        sizes = model_params.code_block_sizes(a, bg2)
        if sizes["c"] == 1 or sizes["b"] % (8 * sizes["c"]) == 0:
            return a, {"C": sizes["c"], "ZC": sizes["zc"], "F": sizes["f"]}


class Job:
    def __init__(self, desc, ring, index, tb_bytes, status=ST_OK, phase=0, rd_err=0, wr_err=0,
                 expected=None, c=0):
        self.desc = desc
        self.ring = ring
        self.index = index
        self.tb_bytes = tb_bytes
        self.status = status
        self.phase = phase
        # AXI response codes of the injected errors, zero for none; a read error is reported first
        self.rd_err = rd_err
        self.wr_err = wr_err
        self.resp = rd_err or wr_err
        self.expected = expected
        self.c = c
        self.written = None


class EncPathBench:
    def __init__(self, dut, clk, rng, rate=0.7):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.rate = rate
        self.memory = {}
        self.cycle = 0
        self.read_requests = 0
        self.write_requests = 0

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_job_valid", "s_job_desc", "s_job_ring", "s_job_index", "abort_valid", "abort_ring",
                     "m_tb_rd_req_ready", "m_tb_rd_valid", "m_tb_rd_data", "m_tb_rd_last", "m_tb_rd_resp",
                     "m_out_wr_req_ready", "m_out_wr_ready", "m_out_wr_resp_valid", "m_out_wr_resp_code",
                     "m_cpl_ready"):
            getattr(dut, name).value = 0

    async def run_jobs(self, jobs, abort_at=None, stop_after=None):
        """Run jobs to completion; abort_at is (tag, output beats seen, ring)."""
        dut = self.dut
        rng = self.rng
        by_addr = {}
        for item in jobs:
            if item.tb_bytes is not None:
                by_addr[item.desc["in_addr"]] = item
        by_out = {item.desc["out_addr"]: item for item in jobs}
        job_pos = 0
        job_hold = False
        read_queue = []  # (item, beats)
        read_delay = 0
        write_queue = []  # [item, length, beats collected]
        responses = []  # [due cycle, error]
        records = []
        out_beats = {}
        aborted = False
        raised = set()
        beat_valid = False
        start = self.cycle
        while len(records) < len(jobs):
            if stop_after is not None and self.cycle - start >= stop_after:
                return records
            # Job port
            job_hold = job_pos < len(jobs) and (job_hold or rng.random() < self.rate)
            dut.s_job_valid.value = int(job_hold)
            if job_hold:
                item = jobs[job_pos]
                dut.s_job_desc.value = model_job.pack_descriptor(item.desc)
                dut.s_job_ring.value = item.ring
                dut.s_job_index.value = item.index

            # Abort pulse once the chosen job has written enough beats
            dut.abort_valid.value = 0
            abort_now = False
            if abort_at and not aborted and out_beats.get(abort_at[0], 0) >= abort_at[1]:
                dut.abort_valid.value = 1
                dut.abort_ring.value = abort_at[2]
                aborted = True
                abort_now = True
                dut._log.info("enc_path: abort ring %d at cycle %d", abort_at[2], self.cycle)

            # Read client
            dut.m_tb_rd_req_ready.value = int(rng.random() < self.rate)
            if read_queue and read_delay == 0 and (beat_valid or rng.random() < self.rate):
                item, beats = read_queue[0]
                beat_valid = True
                dut.m_tb_rd_valid.value = 1
                dut.m_tb_rd_data.value = int.from_bytes(beats[0], "little")
                dut.m_tb_rd_last.value = int(len(beats) == 1)
                dut.m_tb_rd_resp.value = item.rd_err if len(beats) == 1 else 0
            else:
                beat_valid = False
                dut.m_tb_rd_valid.value = 0
            if read_delay:
                read_delay -= 1

            # Write client
            dut.m_out_wr_req_ready.value = int(rng.random() < self.rate)
            dut.m_out_wr_ready.value = int(rng.random() < self.rate)
            resp_valid = bool(responses) and responses[0][0] <= self.cycle
            dut.m_out_wr_resp_valid.value = int(resp_valid)
            dut.m_out_wr_resp_code.value = responses[0][1] if resp_valid else 0
            dut.m_cpl_ready.value = int(rng.random() < self.rate)

            await ReadOnly()
            if job_hold and dut.s_job_ready.value:
                job_pos += 1
                job_hold = False
            if dut.m_cpl_valid.value:
                raised.add(int(dut.m_cpl_record.value) & 0xFFFF)
            if abort_now:
                # Every job of the ring taken so far and without a raised record ends aborted
                for item in jobs[:job_pos]:
                    if item.ring == abort_at[2] and item.desc["tag"] not in raised and item.status == ST_OK:
                        item.status = ST_ABORTED
                        item.expected = None
            if dut.m_tb_rd_req_valid.value and dut.m_tb_rd_req_ready.value:
                addr = int(dut.m_tb_rd_req_addr.value)
                length = int(dut.m_tb_rd_req_len.value)
                item = by_addr[addr]
                assert length == len(item.tb_bytes), f"tag {item.desc['tag']}: read length {length}"
                data = item.tb_bytes + bytes(-len(item.tb_bytes) % 64)
                read_queue.append((item, [data[i:i + 64] for i in range(0, len(data), 64)]))
                read_delay = rng.randrange(2, 30)
                self.read_requests += 1
            if beat_valid and dut.m_tb_rd_ready.value:
                beat_valid = False
                read_queue[0][1].pop(0)
                if not read_queue[0][1]:
                    read_queue.pop(0)
            if dut.m_out_wr_req_valid.value and dut.m_out_wr_req_ready.value:
                addr = int(dut.m_out_wr_req_addr.value)
                length = int(dut.m_out_wr_req_len.value)
                item = by_out[addr]
                assert length == (item.desc["G"] + 7) // 8, f"tag {item.desc['tag']}: write length {length}"
                write_queue.append([item, length, []])
                self.write_requests += 1
            if dut.m_out_wr_valid.value and dut.m_out_wr_ready.value:
                assert write_queue, "write beat without a request"
                entry = write_queue[0]
                entry[2].append(int(dut.m_out_wr_data.value).to_bytes(64, "little"))
                tag = entry[0].desc["tag"]
                out_beats[tag] = out_beats.get(tag, 0) + 1
                total = (entry[1] + 63) // 64
                assert int(dut.m_out_wr_last.value) == int(len(entry[2]) == total), \
                    f"tag {tag}: wr_last wrong on beat {len(entry[2])} of {total}"
                if len(entry[2]) == total:
                    entry[0].written = b"".join(entry[2])[:entry[1]]
                    responses.append([self.cycle + rng.randrange(3, 40), entry[0].wr_err])
                    write_queue.pop(0)
            if resp_valid and dut.m_out_wr_resp_ready.value:
                responses.pop(0)
            if dut.m_cpl_valid.value and dut.m_cpl_ready.value:
                record = model_job.unpack_record(int(dut.m_cpl_record.value))
                records.append(record)
                dut._log.info("enc_path: record tag %d status %d phase %d C %d at cycle %d", record["tag"],
                              record["status"], record["phase"], record["C"], self.cycle)
            await RisingEdge(self.clk)
            self.cycle += 1

        # Check records and data
        for item, record in zip(jobs, records):
            tag = item.desc["tag"]
            want = {"tag": tag, "opcode": item.desc["opcode"], "ring": item.ring, "status": item.status,
                    "phase": item.phase, "resp": item.resp, "C": item.c, "desc_index": item.index, "cookie": item.desc["cookie"]}
            for name, value in want.items():
                assert record[name] == value, f"tag {tag}: record {name} {record[name]}, expected {value}"
            for name in ("tb_crc_ok", "fail_count", "fail_map", "iter_sum", "iter_min", "iter_max"):
                assert record[name] == 0, f"tag {tag}: record {name} not zero"
            if item.status in (ST_PARAM_ERR,) or (item.status == ST_ABORTED and item.written is None):
                assert item.written is None, f"tag {tag}: data written for a job without data"
            if item.expected is not None:
                assert item.written is not None, f"tag {tag}: nothing written"
                if item.written != item.expected:
                    first = next(i for i in range(len(item.expected)) if item.written[i] != item.expected[i])
                    raise AssertionError(f"tag {tag}: output differs first at byte {first}")
                dut._log.info("enc_path: tag %d output matches (%d bytes)", tag, len(item.expected))
        return records


PORT_OUTPUTS = ("s_job_ready", "m_tb_rd_req_valid", "m_tb_rd_ready", "m_out_wr_req_valid", "m_out_wr_valid",
                "m_out_wr_resp_ready", "m_cpl_valid")


async def reset_checked(dut, clk, cycles):
    """Reset, checking that no port offers or accepts a transfer up to the first edge that samples rst_n high."""
    dut.rst_n.value = 0
    for cycle in range(cycles + 1):
        await ReadOnly()
        for name in PORT_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset cycle {cycle}"
        await RisingEdge(clk)
        if cycle == cycles - 1:
            dut.rst_n.value = 1


def make_job(rng, tag, ring, bg2, a, g, qm, rv, nl=1, lbrm=0, tbs_lbrm=0, reference="py3gpp", **flags):
    desc = model_job.descriptor(tag=tag, opcode=2, bg2=bg2, A=a, G=g, Qm=qm, NL=nl, rv=rv, lbrm_en=lbrm,
                                tbs_lbrm=tbs_lbrm, in_addr=0x10000 * (tag + 1) + rng.randrange(64),
                                out_addr=0x8000000 + 0x10000 * (tag + 1) + rng.randrange(64),
                                cookie=rng.getrandbits(64))
    tb_bytes = bytes(rng.getrandbits(8) for _ in range(a // 8))
    tbp = model_params.derive(desc)
    assert not tbp["ERR"], tbp["error"]
    if reference == "py3gpp":
        expected = py3gpp_encode(desc, tb_bytes)
        model = model_job.encode_job(desc, tb_bytes)["output"]
        assert model == expected, f"tag {tag}: model and py3gpp disagree"
    else:
        expected = model_job.encode_job(desc, tb_bytes)["output"]
    return Job(desc, ring, rng.randrange(1 << 16), tb_bytes, expected=expected, c=tbp["C"], **flags)


@cocotb.test()
async def enc_path_jobs_py3gpp(dut):
    """Back-to-back encode jobs with C = 1 and C > 1, both TB CRCs and fillers, against py3gpp."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "enc_path_jobs_py3gpp")
    rng = random.Random(31)
    bench = EncPathBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    jobs = []
    specs = [(1, 24, 300, 2, 0), (0, 3000, 3800, 4, 1), (0, 4000, 9000, 6, 2), (1, 300, 3000, 8, 3),
             (0, 9000, 20000, 2, 0), (1, 4000, 12000, 1, 1)]
    for tag, (bg2, low, high, qm, rv) in enumerate(specs):
        a, tbp = valid_a(rng, bg2, low, high)
        n = (50 if bg2 else 66) * tbp["ZC"]
        g = max(tbp["C"], int(tbp["C"] * n * rng.uniform(0.3, 0.9))) // qm * qm
        jobs.append(make_job(rng, tag, tag % 8, bg2, a, g, qm, rv))
        dut._log.info("enc_path: tag %d bg%d A %d C %d Zc %d F %d G %d Qm %d rv %d", tag, bg2 + 1, a,
                      tbp["C"], tbp["ZC"], tbp["F"], g, qm, rv)
    # A parameter error moves no data
    bad = model_job.descriptor(tag=40, opcode=2, bg2=0, A=1000, G=3000, Qm=3, NL=1, in_addr=0x700000,
                               out_addr=0x900000, cookie=0x1234)
    jobs.insert(3, Job(bad, 5, 77, None, status=ST_PARAM_ERR))
    await bench.run_jobs(jobs)
    assert bench.read_requests == len(jobs) - 1, "parameter-error job issued a read"
    assert bench.write_requests == len(jobs) - 1, "parameter-error job issued a write"


@cocotb.test()
async def enc_path_limited_buffer(dut):
    """Limited-buffer rate matching with a wrapping RV start and NL above one, against the model."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "enc_path_limited_buffer")
    rng = random.Random(32)
    bench = EncPathBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    jobs = []
    for tag, (bg2, low, high, qm, nl, rv, ratio) in enumerate(
            [(0, 9000, 16000, 4, 2, 3, 0.7), (1, 500, 3000, 2, 3, 3, 0.75), (0, 4000, 8000, 6, 4, 2, 0.8)]):
        a, tbp = valid_a(rng, bg2, low, high)
        n = (50 if bg2 else 66) * tbp["ZC"]
        k = (10 if bg2 else 22) * tbp["ZC"]
        ncb = max(k - 2 * tbp["ZC"], int(n * ratio))
        tbs_lbrm = -(-ncb * 2 * tbp["C"] // 3)
        unit = qm * nl
        g = max(tbp["C"] * unit, int(tbp["C"] * ncb * 1.3) // unit * unit)
        jobs.append(make_job(rng, tag, 2, bg2, a, g, qm, rv, nl=nl, lbrm=1, tbs_lbrm=tbs_lbrm,
                             reference="model"))
        dut._log.info("enc_path: tag %d LBRM bg%d A %d C %d Zc %d G %d Qm %d NL %d rv %d", tag, bg2 + 1, a,
                      tbp["C"], tbp["ZC"], g, qm, nl, rv)
    await bench.run_jobs(jobs)


@cocotb.test()
async def enc_path_dma_errors(dut):
    """A read error on the last beat and a write error, each followed by a good job."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "enc_path_dma_errors")
    rng = random.Random(33)
    bench = EncPathBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    a, tbp = valid_a(rng, 0, 9000, 14000)
    g = tbp["C"] * 4000
    first = make_job(rng, 1, 3, 0, a, g, 2, 0, status=ST_RD_ERR, phase=PH_TB_RD, rd_err=DECERR)
    first.expected = None
    second = make_job(rng, 2, 3, 1, 800, 2000, 4, 1)
    third = make_job(rng, 3, 4, 1, 1200, 3000, 2, 2, status=ST_WR_ERR, phase=PH_OUT_WR, wr_err=SLVERR)
    third.expected = None
    fourth = make_job(rng, 4, 4, 0, 4000, 9000, 6, 0)
    await bench.run_jobs([first, second, third, fourth])


@cocotb.test()
async def enc_path_abort(dut):
    """Abort a ring while its job is half written; the DMA streams stay whole."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "enc_path_abort")
    rng = random.Random(34)
    bench = EncPathBench(dut, clk, rng)
    bench.idle_inputs()
    await reset(dut, clk)
    a, tbp = valid_a(rng, 0, 30000, 40000)
    long_job = make_job(rng, 1, 6, 0, a, tbp["C"] * 6000, 2, 0, status=ST_ABORTED)
    long_job.expected = None
    queued = make_job(rng, 2, 6, 1, 600, 1200, 2, 0, status=ST_ABORTED)
    queued.expected = None
    other = make_job(rng, 3, 1, 1, 2000, 5000, 4, 3)
    dut._log.info("enc_path: long job C %d", tbp["C"])
    await bench.run_jobs([long_job, queued, other], abort_at=(1, 10, 6))
    assert long_job.written is not None and len(long_job.written) == (long_job.desc["G"] + 7) // 8
    # The job stopped at a code-block boundary, so its stream ends in zero padding
    tail = long_job.written[-128:-64]
    assert tail == bytes(64), "aborted job wrote coded bits up to its end"
    dut._log.info("enc_path: aborted job padded its write stream")


@cocotb.test()
async def enc_path_random_jobs(dut):
    """Many small jobs on four rings with read and write errors, and an abort of one ring."""
    clk = start_clock(dut)
    start_watchdog(clk, 200000, "enc_path_random_jobs")
    rng = random.Random(37)
    bench = EncPathBench(dut, clk, rng, rate=0.6)
    bench.idle_inputs()
    await reset(dut, clk)
    jobs = []
    for tag in range(16):
        bg2 = rng.randrange(2)
        ring = rng.randrange(4)
        a, tbp = valid_a(rng, bg2, 24, 2400 if bg2 else 5000)
        qm = rng.choice((1, 2, 4, 6, 8))
        n = (50 if bg2 else 66) * tbp["ZC"]
        g = max(tbp["C"] * qm, int(tbp["C"] * n * rng.uniform(0.2, 1.2)) // qm * qm)
        flags = {}
        if ring != 2 and rng.random() < 0.15:
            flags = {"status": ST_RD_ERR, "phase": PH_TB_RD, "rd_err": rng.choice((SLVERR, DECERR))}
        elif ring != 2 and rng.random() < 0.15:
            flags = {"status": ST_WR_ERR, "phase": PH_OUT_WR, "wr_err": rng.choice((SLVERR, DECERR))}
        item = make_job(rng, tag, ring, bg2, a, g, qm, rng.randrange(4), reference="model", **flags)
        if flags:
            item.expected = None
        jobs.append(item)
    target = next(item for item in jobs[4:] if item.ring == 2)
    await bench.run_jobs(jobs, abort_at=(target.desc["tag"], 1, 2))
    counts = {}
    for item in jobs:
        counts[item.status] = counts.get(item.status, 0) + 1
    dut._log.info("enc_path: %d random jobs, statuses %s", len(jobs), counts)


@cocotb.test()
async def enc_path_throughput(dut):
    """A BG1 Zc 384 job of several code blocks with no backpressure; report cycles per code block."""
    clk = start_clock(dut)
    start_watchdog(clk, 50000, "enc_path_throughput")
    rng = random.Random(36)
    bench = EncPathBench(dut, clk, rng, rate=1.0)
    bench.idle_inputs()
    await reset(dut, clk)
    a, tbp = valid_a(rng, 0, 40000, 42000)
    item = make_job(rng, 1, 0, 0, a, tbp["C"] * 25344, 2, 0)
    start = bench.cycle
    await bench.run_jobs([item])
    cycles = bench.cycle - start
    dut._log.info("enc_path: C %d, E 25344, %d cycles for the job, %.0f cycles per code block",
                  tbp["C"], cycles, cycles / tbp["C"])


@cocotb.test()
async def enc_path_reset_mid_job(dut):
    """Reset while a job is running, then run a clean job."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "enc_path_reset_mid_job")
    rng = random.Random(35)
    bench = EncPathBench(dut, clk, rng)
    bench.idle_inputs()
    await reset_checked(dut, clk, 4)
    a, tbp = valid_a(rng, 0, 9000, 14000)
    await bench.run_jobs([make_job(rng, 1, 0, 0, a, tbp["C"] * 5000, 2, 0)], stop_after=600)
    bench.idle_inputs()
    dut._log.info("enc_path: reset in the middle of a job")
    await reset_checked(dut, clk, 3)
    await bench.run_jobs([make_job(rng, 2, 0, 1, 1600, 4000, 2, 1)])


def test_enc_path():
    run("enc_path", "nrv_enc_path", "test_enc_path",
        sources=["rtl/core/nrv_bg_rom.v", "rtl/core/nrv_cyclic_shift.v", "rtl/common/nrv_ram_1r1w.v",
                 "rtl/common/nrv_fifo.v", "rtl/tx/nrv_seq_div.v", "rtl/tx/nrv_crc.v", "rtl/tx/nrv_tb_params.v",
                 "rtl/tx/nrv_seg_tx.v", "rtl/tx/nrv_enc_packer.v", "rtl/tx/nrv_ldpc_encoder.v", "rtl/tx/nrv_rate_match.v",
                 "rtl/tx/nrv_enc_path.v", "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv",
                 "rtl/sva/nrv_ldpc_encoder_sva.sv", "rtl/sva/nrv_rate_match_sva.sv",
                 "rtl/sva/nrv_enc_path_sva.sv"],
        test_dir=Path(__file__).parent, split=True)
