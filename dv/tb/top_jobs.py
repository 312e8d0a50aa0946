"""Job stimulus and expected results"""
import sys

import numpy as np
from pyuvm import uvm_sequence_item

from nrv_model import harq as model_harq
from nrv_model import job as model_job
from nrv_model import params as model_params
from nrv_model import segment as model_segment
from nrv_model.encode import encode as model_encode
from nrv_model.graph import set_index, syndrome

OP_DECODE = model_job.OP_DECODE
OP_ENCODE = model_job.OP_ENCODE
ST_OK, ST_PARAM_ERR, ST_RD_ERR, ST_WR_ERR, ST_ABORTED, ST_FLUSHED = 0, 1, 2, 3, 4, 5
PH_SOFT_RD, PH_HARQ_RD, PH_HARQ_WR, PH_TB_RD, PH_OUT_WR = 2, 3, 4, 5, 6
DMA_ERRORS = (ST_RD_ERR, ST_WR_ERR)
# Any DMA error outcome, with the phase and response worked out from the memory's error responses
MAY_FAIL = {ST_OK: 0, ST_RD_ERR: None, ST_WR_ERR: None}
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
IDENTITY_FIELDS = ("tag", "opcode", "ring", "status", "desc_index", "cookie")
FMT_8, FMT_5, FMT_4 = model_harq.FMT_8, model_harq.FMT_5, model_harq.FMT_4
# Byte pattern of a HARQ allocation past the bytes that a write-back covers, which the block never writes
TAIL_SEED = 0x3C


def tail_pattern(address, length):
    """Known bytes for [address, address + length), a function of the address alone."""
    return bytes((TAIL_SEED + 7 * (address + offset) + ((address + offset) >> 8)) & 0xFF for offset in range(length))


def harq_layout(tbp):
    """Stride and write-back bytes of the job's HARQ buffers in its own format."""
    fmt = tbp.get("HARQ_FMT", FMT_8)
    return model_params.harq_stride(tbp["NCB"], fmt), model_harq.buffer_bytes(tbp["NCB"], fmt)


class JobItem(uvm_sequence_item):
    """One descriptor with its buffers and the outcomes the scoreboard accepts."""

    def __init__(self, name, desc, data=b""):
        super().__init__(name)
        self.desc = desc
        self.data = data
        self.ring = None
        self.index = None
        self.expected = None
        self.allowed = {ST_OK: 0}
        self.harq_in = {}
        self.harq_init = {}
        self.tbp = None
        self.out_length = 0
        self.completed = 0
        self.result = None
        self.decoded = None

    @property
    def opcode(self):
        return self.desc["opcode"]

    @property
    def harq_fmt(self):
        return self.tbp.get("HARQ_FMT", FMT_8) if self.tbp is not None else self.desc.get("harq_fmt", FMT_8)

    @property
    def harq_stride(self):
        """Bytes between the HARQ buffers of consecutive code blocks, by the job's format."""
        return harq_layout(self.tbp)[0]

    @property
    def harq_bytes(self):
        """Bytes of one HARQ buffer that a write-back covers, ceil(Ncb b / 8)."""
        return harq_layout(self.tbp)[1]

    def harq_address(self, r):
        return self.desc["harq_addr"] + r * self.harq_stride

    def __str__(self):
        return f"{self.get_name()} ring {self.ring} index {self.index} tag {self.desc['tag']:#06x}"


def decode_descriptor(tag, bg2, a, g, qm=2, nl=1, rv=0, max_iter=8, et_en=1, shift=1, offset=1, harq_en=0,
                      new_data=1, pool_en=0, iter_cap=0, lbrm_en=0, tbs_lbrm=0, harq_addr=0, harq_fmt=0):
    return model_job.descriptor(tag=tag, opcode=OP_DECODE, bg2=bg2, A=a, G=g, Qm=qm, NL=nl, rv=rv,
                                max_iter=max_iter, et_en=et_en, shift=shift, offset=offset, harq_en=harq_en,
                                new_data=new_data, pool_en=pool_en, iter_cap=iter_cap, lbrm_en=lbrm_en,
                                tbs_lbrm=tbs_lbrm, harq_addr=harq_addr, harq_fmt=harq_fmt,
                                cookie=(0xC0DE << 48) | tag)


def encode_descriptor(tag, bg2, a, g, qm=2, nl=1, rv=0, lbrm_en=0, tbs_lbrm=0):
    return model_job.descriptor(tag=tag, opcode=OP_ENCODE, bg2=bg2, A=a, G=g, Qm=qm, NL=nl, rv=rv,
                                lbrm_en=lbrm_en, tbs_lbrm=tbs_lbrm, cookie=(0xE0C0 << 48) | tag)


def coded_bits(desc, tb_bytes, lanes):
    """Rate-matched bits of a TB from the model's encode chain."""
    encode = dict(desc, opcode=OP_ENCODE)
    result = model_job.encode_job(encode, tb_bytes, lanes=lanes)
    assert not result["tbp"]["ERR"], result["tbp"]["error"]
    return np.asarray(result["coded"], dtype=np.uint8)


def sizes_at(bg2, zc, lanes, low=24, high=8424):
    """TB sizes A from low to high whose TB is one code block at lifting size zc."""
    found = []
    for a in range(-(-low // 8) * 8, high + 1, 8):
        sizes = model_params.code_block_sizes(a, bg2)
        if sizes["c"] == 1 and sizes["zc"] == zc and zc <= lanes:
            found.append(a)
    return found


def sizes_with_blocks(bg2, count, lanes):
    """TB sizes A whose TB splits into count code blocks of one size, at a lifting size within the lane count."""
    kcb = 3840 if bg2 else 8448
    low = max(24, ((count - 1) * (kcb - 24) - 24) // 8 * 8)
    found = []
    for a in range(low, count * (kcb - 24) + 1, 8):
        sizes = model_params.code_block_sizes(a, bg2)
        if sizes["c"] == count and sizes["b"] % (8 * count) == 0 and sizes["zc"] <= lanes:
            found.append(a)
    return found


def coded_length(a, rate, qm=2, nl=1):
    """G for a TB of A bits at roughly the given code rate, a whole number of symbols on every layer."""
    step = qm * nl
    return max(step, round(a / rate / step) * step)


def noisy_llrs(rng, bits, amplitude=24.0, sigma=12.0):
    """8-bit soft bits of BPSK or QPSK symbols with Gaussian noise, positive for a zero bit."""
    noise = np.array([rng.gauss(0.0, sigma) for _ in range(len(bits))])
    values = np.rint(amplitude * (1 - 2 * bits.astype(np.float64)) + noise)
    return np.clip(values, -128, 127).astype(np.int8).tobytes()


def py3gpp_encode(desc, tb_bytes):
    """Packed coded bits of a TB from py3gpp's CRC, segmentation, LDPC encoding and rate matching."""
    from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrLDPCEncode, nrRateMatchLDPC

    a = desc["A"]
    bits = np.unpackbits(np.frombuffer(tb_bytes, dtype=np.uint8))[:a].astype(int)
    with_crc = nrCRCEncode(bits, "24A" if a > 3824 else "16")[:, 0]
    bgn = 2 if desc["bg2"] else 1
    blocks = nrCodeBlockSegmentLDPC(with_crc, bgn)
    zc = blocks.shape[0] // (10 if desc["bg2"] else 22)
    if desc["bg2"] and zc <= 64:
        # Drive py3gpp's encoder core directly with the set of Zc, because its BG2 wrapper picks
        # the wrong set index for small lifting sizes
        module = sys.modules["py3gpp.nrLDPCEncode"]
        matrix = module._load_basegraph(set_index(zc), 2)
        hm_a, hm_b_inv, hm_c1, hm_c2 = module._gen_submat(matrix, 10, zc, 2)
        words = []
        for column in blocks.T:
            clean = np.where(column < 0, 0, column)
            word = np.array(module._encode(clean, hm_a, hm_b_inv, hm_c1, hm_c2)[2 * zc:], dtype=int)
            systematic = word[:len(column) - 2 * zc]
            systematic[column[2 * zc:] < 0] = -1
            words.append(word)
        coded = np.array(words).T
    else:
        coded = nrLDPCEncode(blocks, bgn)
    out = nrRateMatchLDPC(coded, desc["G"], desc["rv"], MODULATION[desc["Qm"]], desc["NL"])
    return np.packbits(np.array(out, dtype=np.uint8)).tobytes()


class HarqPredictor:
    """Model state of every HARQ buffer, advanced in the order the decode path takes the jobs.

    A buffer is held as the packed bytes of its format, keyed by its address, or False once a failed or aborted
    job has left it undefined.
    """

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.buffers = {}
        # Lowest value of a random 8-bit starting entry; -128 is read as -127 by the block and the model
        self.lowest = -128

    def random_buffer(self, ncb, fmt):
        """Packed bytes of a buffer of random entries, with random bits after the last entry."""
        rng = self.rng
        if fmt == FMT_8:
            return bytes((rng.randint(self.lowest, 127) & 0xFF) for _ in range(ncb))
        bits = model_harq.entry_bits(fmt)
        entries = np.array([rng.getrandbits(bits) for _ in range(ncb)], dtype=np.int64)
        data = bytearray(model_harq.pack(entries, fmt))
        used = ncb * bits % 8
        if used:
            data[-1] |= rng.getrandbits(8 - used) << used
        return bytes(data)

    def layout(self, item):
        """Start address and write-back bytes of every HARQ buffer of the job."""
        stride, length = harq_layout(item.tbp)
        return [(item.desc["harq_addr"] + r * stride, length) for r in range(item.tbp["C"])], stride

    def predict_decode(self, item):
        desc = item.desc
        tbp = model_params.derive(desc, self.lanes, OP_DECODE)
        item.tbp = tbp
        harq = {}
        item.harq_init = {}
        if not tbp["ERR"] and desc["harq_en"]:
            buffers, stride = self.layout(item)
            for r, (address, length) in enumerate(buffers):
                # Mark the bytes that no write-back may touch
                if length < stride:
                    item.harq_init[address + length] = tail_pattern(address + length, stride - length)
                if desc["new_data"]:
                    continue
                held = self.buffers.get(address)
                if held is not None:
                    assert held is not False, f"{item}: HARQ buffer {address:#x} is undefined after a failed job"
                    harq[r] = held
                else:
                    # Start an unknown buffer from random entries of its format, written before the job is posted
                    held = self.random_buffer(tbp["NCB"], tbp["HARQ_FMT"])
                    harq[r] = held
                    item.harq_init[address] = held
        item.harq_in = harq
        result = model_job.decode_job(desc, np.frombuffer(item.data, dtype=np.uint8), harq, lanes=self.lanes)
        item.out_length = desc["A"] // 8 if not tbp["ERR"] else 0
        item.expected = result
        item.tbp = tbp
        if ST_OK in item.allowed and len(item.allowed) == 1:
            self.commit(item)
        else:
            self.forget(item)
        return result

    def plant(self, address, data):
        """Take the packed bytes of a buffer that a test wrote itself as the held state of that process."""
        self.buffers[address] = bytes(data)

    def commit(self, item):
        tbp = item.tbp
        if tbp["ERR"] or not item.desc["harq_en"]:
            return
        buffers, _ = self.layout(item)
        for r, data in item.expected["harq"].items():
            self.buffers[buffers[r][0]] = data

    def forget(self, item):
        tbp = item.tbp
        if tbp["ERR"] or not item.desc["harq_en"]:
            return
        buffers, _ = self.layout(item)
        for address, _ in buffers:
            self.buffers[address] = False


def predict_encode(item, lanes):
    result = model_job.encode_job(item.desc, item.data, lanes=lanes)
    item.expected = result
    item.tbp = result["tbp"]
    item.out_length = 0 if result["tbp"]["ERR"] else -(-item.desc["G"] // 8)
    return result


def dma_regions(item):
    """Address ranges of the traffic of a job, as (low, high, read phase, write phase)."""
    desc = item.desc
    tbp = item.tbp
    if tbp["ERR"]:
        return []
    out = (desc["out_addr"], desc["out_addr"] + item.out_length, None, PH_OUT_WR)
    if item.opcode != OP_DECODE:
        return [(desc["in_addr"], desc["in_addr"] + len(item.data), PH_TB_RD, None), out]
    regions = [(desc["in_addr"], desc["in_addr"] + len(item.data), PH_SOFT_RD, None), out]
    if desc["harq_en"]:
        stride, _ = harq_layout(tbp)
        regions.append((desc["harq_addr"], desc["harq_addr"] + tbp["C"] * stride, PH_HARQ_RD, PH_HARQ_WR))
    return regions


def write_regions(item):
    """Byte ranges that the job may write, as (low, high): its output and the write-back bytes of its buffers."""
    desc = item.desc
    tbp = item.tbp
    if tbp is None or tbp["ERR"]:
        return []
    regions = [(desc["out_addr"], desc["out_addr"] + item.out_length)] if item.out_length else []
    if item.opcode == OP_DECODE and desc["harq_en"]:
        stride, length = harq_layout(tbp)
        regions += [(desc["harq_addr"] + r * stride, desc["harq_addr"] + r * stride + length) for r in range(tbp["C"])]
    return regions


def harq_blocks(item):
    """Start address and write-back bytes of each HARQ buffer of a decode job with HARQ, as (base, length)."""
    desc = item.desc
    tbp = item.tbp
    if tbp is None or tbp["ERR"] or item.opcode != OP_DECODE or not desc["harq_en"]:
        return []
    stride, length = harq_layout(tbp)
    return [(desc["harq_addr"] + r * stride, length) for r in range(tbp["C"])]


def tail_regions(item):
    """Byte ranges of the job's HARQ allocation past each buffer's write-back bytes, as (low, high)."""
    desc = item.desc
    tbp = item.tbp
    if tbp is None or tbp["ERR"] or item.opcode != OP_DECODE or not desc["harq_en"]:
        return []
    stride, length = harq_layout(tbp)
    return [(desc["harq_addr"] + r * stride + length, desc["harq_addr"] + (r + 1) * stride) for r in range(tbp["C"])
            if length < stride]


def error_phase(item, event):
    """Phase of an error response to the traffic of a job, or None when it is not this job's."""
    low, high = event["addr"], event["addr"] + event["length"]
    for start, stop, read_phase, write_phase in dma_regions(item):
        phase = write_phase if event["write"] else read_phase
        if phase is not None and low < stop and start < high:
            return phase
    return None


def failed_records(item, phase, resp):
    """Every record that a decode or encode job may give after a DMA error, one per set of decoded code blocks.

    Which code blocks were decoded before the job ended depends on timing, so each subset (each prefix past
    eight code blocks) is a candidate, and with every block decoded the TB CRC may read as passed or as zero.
    """
    result = item.expected
    count = item.tbp["C"]
    if item.opcode != OP_DECODE:
        return [(model_job.failed_record(item.desc, result, phase, resp), ())]
    if count <= 8:
        subsets = [tuple(r for r in range(count) if mask >> r & 1) for mask in range(1 << count)]
    else:
        subsets = [tuple(range(length)) for length in range(count + 1)]
    options = []
    for decoded in subsets:
        options.append((model_job.failed_record(item.desc, result, phase, resp, decoded), decoded))
        if len(decoded) == count:
            options.append((model_job.failed_record(item.desc, result, phase, resp, decoded, tb_crc_ok=0), decoded))
    return options


def parity_problems(desc, tbp, payload, good, tb_crc_ok, model_blocks=None):
    """Check every code block reported good against the parity-check matrix.

    The K systematic bits of each good block are rebuilt from the decoded payload with its CRCs and fillers,
    encoded by the model's encoder, and the syndrome of that codeword is taken from the base graph. The last
    block carries the TB CRC, so it is rebuilt only when the TB CRC passed. Where the model's hard decisions are
    given, the codeword must also equal them.
    """
    problems = []
    bg = 2 if tbp["BG2"] else 1
    zc = tbp["ZC"]
    count = tbp["C"]
    bits = model_job.bytes_to_bits(payload, desc["A"])
    if len(bits) < desc["A"]:
        return [f"payload of {len(payload)} bytes is too short to check parity"]
    blocks, _ = model_segment.segment(bits, tbp)
    if count == 1 and good[0] and not tb_crc_ok:
        problems.append("the only code block is reported good but the TB CRC failed")
    for r in range(count):
        if not good[r] or (r == count - 1 and not tb_crc_ok):
            continue
        codeword = model_encode(blocks[r], bg, zc)
        checks = syndrome(codeword, bg, zc)
        if checks.any():
            problems.append(f"code block {r} reported good breaks {int(checks.sum())} parity checks")
        elif model_blocks is not None:
            hard = np.asarray(model_blocks[r]["full_hard"], dtype=np.uint8)
            if not np.array_equal(hard, codeword):
                problems.append(f"code block {r} reported good is not the codeword the model converged to")
    return problems
