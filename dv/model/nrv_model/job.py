"""Descriptors, completion records and whole jobs"""
import numpy as np

from . import decoder, encode, harq as harq_format, params, ratematch, raterecover, segment
from .graph import set_index
from .pool import decode_tb

OP_DECODE = 1
OP_ENCODE = 2

ST_OK = 0
ST_PARAM_ERR = 1
ST_RD_ERR = 2
ST_WR_ERR = 3

# DMA error phases and the status each one gives
PH_SOFT_RD, PH_HARQ_RD, PH_HARQ_WR, PH_TB_RD, PH_OUT_WR = 2, 3, 4, 5, 6
PHASE_STATUS = {PH_SOFT_RD: ST_RD_ERR, PH_HARQ_RD: ST_RD_ERR, PH_HARQ_WR: ST_WR_ERR, PH_TB_RD: ST_RD_ERR,
                PH_OUT_WR: ST_WR_ERR}

DESC_FIELDS = {
    "tag": (15, 0),
    "opcode": (19, 16),
    "bg2": (20, 20),
    "new_data": (21, 21),
    "harq_en": (22, 22),
    "et_en": (23, 23),
    "pool_en": (24, 24),
    "lbrm_en": (25, 25),
    "rv": (27, 26),
    "harq_fmt": (29, 28),
    "A": (51, 32),
    "G": (95, 64),
    "Qm": (99, 96),
    "NL": (102, 100),
    "shift": (106, 104),
    "offset": (111, 108),
    "max_iter": (116, 112),
    "iter_cap": (124, 120),
    "tbs_lbrm": (159, 128),
    "skip_thr": (164, 160),
    "in_addr": (255, 192),
    "out_addr": (319, 256),
    "harq_addr": (383, 320),
    "cookie": (447, 384),
}

RECORD_FIELDS = {
    "tag": (15, 0),
    "opcode": (19, 16),
    "ring": (22, 20),
    "status": (31, 24),
    "tb_crc_ok": (32, 32),
    "resp": (35, 34),
    "phase": (39, 36),
    "C": (46, 40),
    "fail_count": (54, 48),
    "fail_map": (127, 64),
    "iter_sum": (143, 128),
    "iter_min": (151, 144),
    "iter_max": (159, 152),
    "desc_index": (175, 160),
    "cookie": (255, 192),
}


def descriptor(**fields):
    """Descriptor dict with every field present, zero unless given."""
    out = {name: 0 for name in DESC_FIELDS}
    out.update(fields)
    return out


def pack_descriptor(desc):
    return params.pack_fields(desc, DESC_FIELDS)


def unpack_descriptor(word):
    return params.unpack_fields(word, DESC_FIELDS)


def pack_record(record):
    return params.pack_fields(record, RECORD_FIELDS)


def unpack_record(word):
    return params.unpack_fields(word, RECORD_FIELDS)


def to_bytes(word, length=64):
    return word.to_bytes(length, "little")


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def bytes_to_bits(data, count):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))[:count]


def cbp(tbp, desc, tag=0):
    """Decoder-core parameters of one code block."""
    return {"BG2": tbp["BG2"], "ZC": tbp["ZC"], "ILS": set_index(tbp["ZC"]), "KPRIME": tbp["KPRIME"],
            "MAX_ITER": desc["max_iter"], "ITER_CAP": desc["iter_cap"], "ET_EN": desc["et_en"],
            "POOL_EN": desc["pool_en"], "SHIFT": desc["shift"], "OFFSET": desc["offset"], "TAG": tag,
            "SKIP_THR": desc.get("skip_thr", 0)}


def _record(desc, ring, index, status, **fields):
    record = {name: 0 for name in RECORD_FIELDS}
    record.update(tag=desc["tag"], opcode=desc["opcode"], ring=ring, status=status, desc_index=index,
                  cookie=desc["cookie"])
    record.update(fields)
    return record


def graph_table(tbp, tables):
    """The offset table of the job's graph from tables, which maps 1 and 2 to entries, or None."""
    bg = 2 if tbp["BG2"] else 1
    return None if tables is None else tables.get(bg)


def graph_correction(tbp, corrections):
    """Whether the min1 correction of the job's graph is on, from a dict of 1 and 2 to flags, or None (on)."""
    bg = 2 if tbp["BG2"] else 1
    return True if corrections is None else bool(corrections.get(bg, True))


def decode_code_block(soft, tbp, desc, harq=None, extra=0, tables=None, corrections=None):
    """Rate recovery, combine and decode of one code block, with the offset tables and corrections in place.

    harq is the packed HARQ buffer of the code block in the job's format, as fetched from memory.
    """
    sums = raterecover.recover(soft, tbp)
    held = None
    if desc["harq_en"] and not desc["new_data"]:
        held = harq_format.load(harq, tbp["NCB"], tbp["HARQ_FMT"])
    combined = raterecover.combine(sums, tbp, held)
    llr, filler = raterecover.load_stream(combined, tbp)
    bg = 2 if tbp["BG2"] else 1
    result = decoder.decode(llr, filler, bg, tbp["ZC"], tbp["KPRIME"], desc["max_iter"], desc["shift"],
                            desc["offset"], bool(desc["et_en"]), extra, adjust=graph_table(tbp, tables),
                            correction=graph_correction(tbp, corrections), skip_thr=desc.get("skip_thr", 0))
    result.update(sums=sums, combined=combined, llr=llr, filler=filler)
    return result


def decode_job(desc, soft, harq=None, ring=0, index=0, lanes=params.DEFAULT_LANES, ring_type=OP_DECODE,
               tables=None, corrections=None):
    """Decode a TB from its G soft bytes, with harq mapping each code block to its packed HARQ buffer.

    tables holds the offset tables that were in place when the job was posted, as a dict from base graph
    (1 or 2) to its entries. None, or a graph left out, decodes with the descriptor's offset in every layer.
    corrections maps base graph to the min1 correction flag in place for the job; None, or a graph left out,
    decodes with the correction on, its state after reset.

    Returns the A/8 output bytes, the completion record, the HARQ buffers written back (the ceil(Ncb b / 8) bytes
    of each, packed in the job's format) and the per-block results.
    """
    tbp = params.derive(desc, lanes, ring_type)
    if tbp["ERR"]:
        return {"output": b"", "record": _record(desc, ring, index, ST_PARAM_ERR), "harq": {}, "blocks": [],
                "tbp": tbp}
    harq = harq or {}
    pieces = raterecover.split_tb(soft, tbp)

    def one(r, extra):
        return decode_code_block(pieces[r], tbp, desc, harq.get(r), extra, tables, corrections)

    blocks = decode_tb(range(tbp["C"]), desc["max_iter"], desc["iter_cap"], desc["pool_en"], one)
    payload, tb_ok, block_ok = segment.desegment([b["hard"] for b in blocks], tbp)
    good = [b["converged"] and ok for b, ok in zip(blocks, block_ok)]
    fail_map = sum(1 << r for r, g in enumerate(good) if not g)
    iterations = [b["iterations"] for b in blocks]
    record = _record(desc, ring, index, ST_OK, tb_crc_ok=int(tb_ok), C=tbp["C"], fail_count=good.count(False),
                     fail_map=fail_map, iter_sum=sum(iterations), iter_min=min(iterations),
                     iter_max=max(iterations))
    written = {}
    if desc["harq_en"]:
        written = {r: harq_format.store(b["combined"], tbp["HARQ_FMT"]) for r, b in enumerate(blocks)}
    return {"output": bits_to_bytes(payload), "record": record, "harq": written, "blocks": blocks, "tbp": tbp,
            "good": good, "tb_ok": bool(tb_ok)}


def failed_record(desc, result, phase, resp, decoded=(), ring=0, index=0, tb_crc_ok=None):
    """Record of a job ended by a DMA error, given the code blocks that were decoded before it ended.

    A code block that was not decoded counts as not good. tb_crc_ok is zero unless every code block was
    decoded, and then it is the TB CRC result unless the caller gives it.
    """
    tbp = result["tbp"]
    status = PHASE_STATUS[phase]
    if desc["opcode"] != OP_DECODE:
        return _record(desc, ring, index, status, resp=resp, phase=phase, C=tbp["C"])
    decoded = sorted(set(decoded))
    good = [r in decoded and result["good"][r] for r in range(tbp["C"])]
    iterations = [result["blocks"][r]["iterations"] for r in decoded]
    if tb_crc_ok is None:
        tb_crc_ok = int(result["tb_ok"]) if len(decoded) == tbp["C"] else 0
    fields = dict(resp=resp, phase=phase, C=tbp["C"], tb_crc_ok=tb_crc_ok, fail_count=good.count(False),
                  fail_map=sum(1 << r for r, g in enumerate(good) if not g))
    if iterations:
        fields.update(iter_sum=sum(iterations), iter_min=min(iterations), iter_max=max(iterations))
    return _record(desc, ring, index, status, **fields)


def encode_job(desc, tb_bytes, ring=0, index=0, lanes=params.DEFAULT_LANES, ring_type=OP_ENCODE):
    """Encode a TB into the packed G coded bits and its completion record."""
    tbp = params.derive(desc, lanes, ring_type)
    if tbp["ERR"]:
        return {"output": b"", "record": _record(desc, ring, index, ST_PARAM_ERR), "tbp": tbp}
    bits = bytes_to_bits(tb_bytes, desc["A"])
    blocks, _ = segment.segment(bits, tbp)
    bg = 2 if tbp["BG2"] else 1
    codewords = [encode.encode(block, bg, tbp["ZC"]) for block in blocks]
    coded = ratematch.rate_match_tb(codewords, tbp)
    record = _record(desc, ring, index, ST_OK, C=tbp["C"])
    return {"output": bits_to_bytes(coded), "record": record, "codewords": codewords, "coded": coded, "tbp": tbp}
