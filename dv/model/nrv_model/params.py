"""Transport-block parameter derivation"""
from . import harq
from .graph import LIFTING_SIZES, set_index

# Field positions of the derived-parameter bus, as (msb, lsb)
TBP_FIELDS = {
    "BG2": (0, 0),
    "ZC": (9, 1),
    "ILS": (12, 10),
    "KB": (17, 13),
    "C": (24, 18),
    "KPRIME": (38, 25),
    "K": (52, 39),
    "F": (66, 53),
    "N": (81, 67),
    "NCB": (96, 82),
    "E_LO": (116, 97),
    "E_HI": (136, 117),
    "C_SPLIT": (143, 137),
    "K0": (158, 144),
    "CRC24A": (159, 159),
    "LCB": (160, 160),
    "A": (180, 161),
    "G": (212, 181),
    "QM": (216, 213),
    "NL": (219, 217),
    "RV": (221, 220),
    "ERR": (222, 222),
    "HARQ_FMT": (224, 223),
    "HARQ_BYTES": (239, 225),
    "HARQ_BEATS": (248, 240),
}
TBP_W = 249

# Code-block parameter bus into a decoder core
CBP_FIELDS = {
    "BG2": (0, 0),
    "ZC": (9, 1),
    "ILS": (12, 10),
    "KPRIME": (26, 13),
    "MAX_ITER": (31, 27),
    "ITER_CAP": (36, 32),
    "ET_EN": (37, 37),
    "POOL_EN": (38, 38),
    "SHIFT": (41, 39),
    "OFFSET": (45, 42),
    "TAG": (61, 46),
    "SKIP_THR": (66, 62),
}
CBP_W = 67

RV_START = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
MAX_C = 64
MAX_REPETITIONS = 16
DEFAULT_LANES = 384


def pack_fields(values, fields):
    word = 0
    for name, (msb, lsb) in fields.items():
        value = int(values.get(name, 0))
        width = msb - lsb + 1
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def unpack_fields(word, fields):
    return {name: (word >> lsb) & ((1 << (msb - lsb + 1)) - 1) for name, (msb, lsb) in fields.items()}


def pack(tbp):
    """Pack a derived-parameter dict into the NRV_TBP_W-bit bus value."""
    return pack_fields(tbp, TBP_FIELDS)


def unpack(word):
    return unpack_fields(word, TBP_FIELDS)


def pack_cbp(cbp):
    return pack_fields(cbp, CBP_FIELDS)


def unpack_cbp(word):
    return unpack_fields(word, CBP_FIELDS)


def code_block_sizes(a, bg2):
    """TB CRC length, B, C, K', Kb, Zc, K and F of TS 38.212 clause 5.2.2."""
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = 3840 if bg2 else 8448
    if b <= kcb:
        c = 1
        b_prime = b
    else:
        c = -(-b // (kcb - 24))
        b_prime = b + 24 * c
    kprime = -(-b_prime // c)

    if not bg2:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    zc = min(z for z in LIFTING_SIZES if kb * z >= kprime)
    k = (10 if bg2 else 22) * zc
    return {"crc_len": crc_len, "b": b, "c": c, "kprime": kprime, "kb": kb, "zc": zc, "k": k, "f": k - kprime}


def code_block_e(g, qm, nl, c, r):
    """E_r of code block r."""
    q = g // (nl * qm)
    if r < c - q % c:
        return nl * qm * (q // c)
    return nl * qm * (-(-q // c))


def derive(desc, lanes=DEFAULT_LANES, ring_type=None):
    """Derive the TBP fields from a descriptor dict. A broken limit sets ERR and names the reason in 'error'."""
    opcode = desc["opcode"]
    bg2 = int(desc["bg2"])
    bg = 2 if bg2 else 1
    a, g, qm, nl, rv = desc["A"], desc["G"], desc["Qm"], desc["NL"], desc["rv"]
    tbp = {"BG2": bg2, "A": a, "G": g, "QM": qm, "NL": nl, "RV": rv, "ERR": 0}
    tbp["error"] = None

    def fail(reason):
        tbp["ERR"] = 1
        tbp["error"] = reason
        return tbp

    # Check descriptor fields
    if opcode not in (1, 2):
        return fail("opcode")
    if ring_type is not None and opcode != ring_type:
        return fail("ring type")
    if qm not in (1, 2, 4, 6, 8) or not 1 <= nl <= 4:
        return fail("Qm or NL")
    if a < 24 or a % 8:
        return fail("A")

    # Segment
    sizes = code_block_sizes(a, bg2)
    c, zc, k, f, kprime = sizes["c"], sizes["zc"], sizes["k"], sizes["f"], sizes["kprime"]
    n = (50 if bg2 else 66) * zc
    tbp.update({"ZC": zc, "ILS": set_index(zc), "KB": sizes["kb"], "C": c, "KPRIME": kprime, "K": k, "F": f,
                "N": n, "CRC24A": int(sizes["crc_len"] == 24), "LCB": int(c > 1)})
    tbp.update({"tb_crc_len": sizes["crc_len"], "b": sizes["b"]})
    if c > MAX_C:
        return fail("C")
    if c > 1 and sizes["b"] % (8 * c):
        return fail("B not a multiple of 8C")
    if zc > lanes:
        return fail("Zc above lanes")

    # Limit the circular buffer
    ncb = n
    if desc["lbrm_en"]:
        ncb = min(n, (3 * desc["tbs_lbrm"]) // (2 * c))
    tbp["NCB"] = ncb

    # Size the HARQ buffers, 8 bits unless a decode job with HARQ asks for another format
    fmt = desc.get("harq_fmt", 0) if opcode == 1 and desc["harq_en"] else 0
    tbp["HARQ_FMT"] = fmt
    if fmt in harq.FORMAT_BITS:
        tbp["HARQ_BYTES"] = harq.buffer_bytes(ncb, fmt)
        tbp["HARQ_BEATS"] = harq.buffer_beats(ncb, fmt)
    tbp["K0"] = (RV_START[bg][rv] * ncb // n) * zc

    # Size the code blocks
    if g == 0 or g % (nl * qm) or g // (nl * qm) < c:
        return fail("G")
    if ncb < k - 2 * zc:
        return fail("Ncb below K - 2Zc")
    q = g // (nl * qm)
    tbp["E_LO"] = nl * qm * (q // c)
    tbp["E_HI"] = nl * qm * (-(-q // c))
    tbp["C_SPLIT"] = c - q % c
    tbp["e"] = [code_block_e(g, qm, nl, c, r) for r in range(c)]
    if max(tbp["e"]) > MAX_REPETITIONS * (ncb - f):
        return fail("E above sixteen transmissions")

    # Check decode fields
    if opcode == 1:
        if desc["max_iter"] == 0:
            return fail("max_iter")
        if desc["pool_en"] and desc["iter_cap"] < desc["max_iter"]:
            return fail("iter_cap")
        if desc["harq_en"] and desc["harq_addr"] % 64:
            return fail("harq_addr")
        if desc["harq_en"] and fmt not in harq.FORMAT_BITS:
            return fail("harq_fmt")
    return tbp


def harq_stride(ncb, fmt=harq.FMT_8):
    """Bytes between the HARQ buffers of consecutive code blocks."""
    return harq.stride(ncb, fmt)
