"""Parameter derivation tests against py3gpp and the reference model."""
import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from py3gpp.nrDLSCHInfo import getCBSInfo

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from nrv_sim import ROOT, run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

LANES = int(os.environ.get("NRV_TB_PARAMS_LANES", "384"))
OP_DECODE, OP_ENCODE = 1, 2
KCB = {1: 8448, 2: 3840}
X_RV = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def read_fields(prefix):
    """Return {name: (high, low)} for the `define prefix* bit fields of nrv_defs.vh."""
    fields = {}
    text = (ROOT / "rtl" / "common" / "nrv_defs.vh").read_text()
    for name, high, low in re.findall(rf"`define {prefix}(\w+) (\d+)(?::(\d+))?\s*$", text, re.M):
        fields[name] = (int(high), int(low or high))
    return fields


DESC = read_fields("NRV_D_")
TBP = {k: v for k, v in read_fields("NRV_TBP_").items() if k != "W"}


def pack_desc(**values):
    """Build a 512-bit descriptor from field values named as in the NRV_D_ macros."""
    word = 0
    for name, value in values.items():
        high, low = DESC[name.upper()]
        assert 0 <= value < (1 << (high - low + 1)), f"{name}={value} does not fit"
        word |= value << low
    return word


def unpack_tbp(value):
    return {name: (value >> low) & ((1 << (high - low + 1)) - 1) for name, (high, low) in TBP.items()}


def make_job(bg, a, g, qm=2, nl=1, rv=0, lbrm=False, tbs_lbrm=0, opcode=OP_DECODE, **extra):
    fields = dict(opcode=opcode, bg2=int(bg == 2), a=a, g=g, qm=qm, nl=nl, rv=rv,
                  lbrm_en=int(lbrm), tbs_lbrm=tbs_lbrm, max_iter=8, iter_cap=8)
    fields.update(extra)
    return fields


def cbs_info(bg, a):
    """C, K, Zc and F from py3gpp for a TB of A bits."""
    b = a + (24 if a > 3824 else 16)
    info = getCBSInfo(b, bg)
    return b, {"C": int(info["C"]), "K": int(info["K"]), "ZC": int(info["Zc"]), "F": int(info["F"])}


def legal_a(bg, c, rng):
    """A random TB size whose B splits into C byte-aligned blocks."""
    unit = KCB[bg] - 24
    while True:
        low = ((c - 1) * unit) // c + 1 if c > 1 else 3
        high = unit if c > 1 else KCB[bg]
        per_block = 8 * rng.randint((low + 7) // 8, high // 8)
        b = c * per_block
        a = b - (24 if b - 24 > 3824 else 16)
        if a >= 24 and a % 8 == 0 and cbs_info(bg, a)[1]["C"] == c and a + (24 if a > 3824 else 16) == b:
            return a


def lift_set(zc):
    while zc % 2 == 0:
        zc //= 2
    return 0 if zc == 1 else (zc - 1) // 2


class Harness:
    """Drives descriptors with random gaps and takes results with random backpressure."""

    def __init__(self, dut, clk, rng):
        self.dut, self.clk, self.rng = dut, clk, rng
        self.cycles = []

    async def derive_all(self, jobs, ready_rate=0.7):
        """Return one result per job, in order, and record cycles from acceptance to first valid."""
        dut, rng = self.dut, self.rng
        results, accepted = [], []
        pending = list(jobs)
        cycle, current, fresh = 0, None, True
        dut.s_valid.value = 0
        dut.m_ready.value = 0
        while len(results) < len(jobs):
            if current is None and pending and rng.random() < 0.8:
                current = pending.pop(0)
                dut.s_desc.value = pack_desc(**current)
                dut.s_valid.value = 1
            dut.m_ready.value = int(rng.random() < ready_rate)
            await ReadOnly()
            if current is not None and dut.s_ready.value:
                accepted.append(cycle)
                current = None
            if dut.m_valid.value and fresh:
                self.cycles.append(cycle - accepted.pop(0))
                fresh = False
            if dut.m_valid.value and dut.m_ready.value:
                results.append(unpack_tbp(int(dut.m_tbp.value)))
                fresh = True
                if len(results) % 250 == 0:
                    dut._log.info("%d of %d descriptors derived", len(results), len(jobs))
            await RisingEdge(self.clk)
            cycle += 1
            if current is None:
                dut.s_valid.value = 0
        dut.s_valid.value = 0
        dut.m_ready.value = 0
        return results


def check_cbs(job, got):
    bg = 2 if job["bg2"] else 1
    b, want = cbs_info(bg, job["a"])
    for name, value in want.items():
        assert got[name] == value, f"A={job['a']} BG{bg}: {name} is {got[name]}, py3gpp gives {value}"
    assert got["KPRIME"] == (b + 24 * want["C"] if want["C"] > 1 else b) // want["C"], f"A={job['a']}: K'"
    assert got["ILS"] == lift_set(want["ZC"]), f"A={job['a']}: set index"
    assert got["CRC24A"] == int(job["a"] > 3824), f"A={job['a']}: TB CRC type"
    assert got["LCB"] == int(want["C"] > 1), f"A={job['a']}: code-block CRC flag"


def legal_g(bg, a, qm, nl, rng, ncb=None):
    """Coded bits that keep Q at least C and every E_r within sixteen passes of Ncb - F."""
    _, info = cbs_info(bg, a)
    c = info["C"]
    n = (66 if bg == 1 else 50) * info["ZC"]
    limit = 16 * ((ncb or n) - info["F"])
    q_max = c * (limit // (qm * nl))
    return qm * nl * rng.randint(c, min(q_max, c * 600))


def legal_lbrm(bg, a, rng):
    """A TBS_LBRM that keeps Ncb at least K - 2 Zc, and the Ncb it gives."""
    _, info = cbs_info(bg, a)
    c, zc = info["C"], info["ZC"]
    n = (66 if bg == 1 else 50) * zc
    floor_tbs = -(-2 * c * (info["K"] - 2 * zc) // 3)
    tbs = rng.randint(floor_tbs, floor_tbs + 3 * n * c // 2)
    return tbs, min(n, 3 * tbs // (2 * c))


def sweep_jobs(rng):
    """Legal jobs over both graphs, C = 1 and C > 1, every lifting-size set and both TB CRCs."""
    jobs = []

    def add(bg, a, lbrm=None, rv=None):
        qm, nl = rng.choice((1, 2, 4, 6, 8)), rng.randint(1, 4)
        rv = rng.randrange(4) if rv is None else rv
        lbrm = rng.random() < 0.4 if lbrm is None else lbrm
        tbs, ncb = legal_lbrm(bg, a, rng) if lbrm else (0, None)
        jobs.append(make_job(bg, a, legal_g(bg, a, qm, nl, rng, ncb), qm=qm, nl=nl, rv=rv, lbrm=lbrm,
                             tbs_lbrm=tbs))

    for bg in (1, 2):
        for a in range(24, 1200, 8):
            add(bg, a)
        for a in (3816, 3824, 3832, 8400, 8424):
            add(bg, a)
        for c in list(range(1, 9)) + [63, 64]:
            for rv in range(4):
                add(bg, legal_a(bg, c, rng), lbrm=True, rv=rv)
                add(bg, legal_a(bg, c, rng), lbrm=False, rv=rv)
    for _ in range(150):
        bg = rng.choice((1, 2))
        a = 8 * rng.randint(3, 2000) if rng.random() < 0.6 else legal_a(bg, rng.randint(1, 20), rng)
        c = cbs_info(bg, a)[1]["C"]
        if c > 1 and cbs_info(bg, a)[0] % (8 * c):
            continue
        add(bg, a)
    return jobs


def error_jobs():
    """Pairs of (job, breaks a limit) for every parameter-error rule and its in-range neighbour."""
    cases = []
    base = dict(bg=1, a=1000, g=4000)

    def case(expect, **changes):
        fields = dict(base)
        fields.update(changes)
        cases.append((make_job(**fields), expect))

    # Opcode
    case(False, opcode=OP_DECODE)
    case(False, opcode=OP_ENCODE)
    for bad in (0, 3, 15):
        case(True, opcode=bad)

    # Modulation order and layers
    for qm in (1, 2, 4, 6, 8):
        case(False, qm=qm, g=qm * 4000)
    for qm in (0, 3, 5, 7, 9, 15):
        case(True, qm=qm, g=qm * 4000 if qm else 4000)
    for nl in (1, 2, 3, 4):
        case(False, nl=nl, g=nl * 2 * 2000)
    for nl in (0, 5, 7):
        case(True, nl=nl, g=nl * 2 * 2000 if nl else 4000)

    # TB size
    case(False, a=24, g=2048)
    case(True, a=24, g=2050)
    case(True, a=16)
    case(True, a=0)
    case(True, a=25)
    case(True, a=1004)
    case(False, a=1008)

    # Code-block count and split
    case(False, a=539136 - 24, g=64 * 200)
    case(True, a=539136 + 8 * 65 - 24, g=65 * 200)
    case(True, bg=2, a=3816 * 65 - 24 + 8 * 65, g=65 * 200)
    case(False, bg=2, a=3816 * 64 - 24, g=64 * 200)
    case(True, a=8432, g=400)
    case(False, a=8440, g=400)
    case(True, bg=2, a=3840, g=400)
    case(False, bg=2, a=3832, g=400)

    # Coded bits
    case(True, g=0)
    case(False, g=2)
    case(True, g=3)
    case(True, g=4002, qm=4)
    case(False, g=4004, qm=4)
    case(True, a=19992, g=4)
    case(False, a=19992, g=6)

    # Limited buffer too small
    k, zc, c = 22 * 48, 48, 1
    case(False, a=1000, lbrm=True, tbs_lbrm=(2 * (k - 2 * zc) + 2) // 3, g=4000)
    case(True, a=1000, lbrm=True, tbs_lbrm=(2 * (k - 2 * zc) + 2) // 3 - 1, g=4000)

    # Repetition limit, BG1 A=1000: Zc 48, N 3168, F 40, E above 16 (Ncb - F) is broken
    limit = 16 * (66 * 48 - (22 * 48 - 1016))
    case(False, g=limit)
    case(True, g=limit + 2)
    case(False, g=limit, qm=1)
    case(True, g=limit + 1, qm=1)

    # Decode-only fields
    case(True, max_iter=0)
    case(False, max_iter=1)
    case(False, opcode=OP_ENCODE, max_iter=0)
    case(True, pool_en=1, iter_cap=7, max_iter=8)
    case(False, pool_en=1, iter_cap=8, max_iter=8)
    case(False, pool_en=0, iter_cap=0, max_iter=8)
    case(True, harq_en=1, harq_addr=0x1000 + 32)
    case(False, harq_en=1, harq_addr=0x1040)
    case(False, harq_en=0, harq_addr=0x1001)
    case(False, opcode=OP_ENCODE, harq_en=1, harq_addr=0x1001)

    # HARQ format
    for fmt in (0, 1, 2):
        case(False, harq_en=1, harq_addr=0x1040, harq_fmt=fmt)
    case(True, harq_en=1, harq_addr=0x1040, harq_fmt=3)
    case(True, harq_en=1, new_data=1, harq_addr=0x1040, harq_fmt=3)
    case(True, a=15976, g=6000, harq_en=1, harq_addr=0, harq_fmt=3)
    case(False, a=15976, g=6000, harq_en=1, harq_addr=0, harq_fmt=2)
    case(False, harq_en=0, harq_addr=0x1040, harq_fmt=3)
    case(False, harq_en=0, new_data=1, harq_fmt=3)
    case(False, opcode=OP_ENCODE, harq_en=1, harq_addr=0x1040, harq_fmt=3)
    case(False, opcode=OP_ENCODE, harq_en=0, harq_fmt=3)
    return cases


@cocotb.test()
async def tb_params_sweep(dut):
    """C, K', K, Zc, F, set index and CRC types against py3gpp over a sweep of A."""
    clk = start_clock(dut)
    start_watchdog(clk, 400000, "tb_params_sweep")
    rng = random.Random(21)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    harness = Harness(dut, clk, rng)
    jobs = sweep_jobs(rng)
    dut._log.info("sweep: %d descriptors", len(jobs))
    results = await harness.derive_all(jobs)
    sets = set()
    for job, got in zip(jobs, results):
        assert not got["ERR"], f"legal job flagged: {job}"
        check_cbs(job, got)
        sets.add(got["ILS"])
    assert sets == set(range(8)), f"lifting-size sets hit: {sorted(sets)}"
    cycles = harness.cycles
    dut._log.info("sweep: %d descriptors match py3gpp, all 8 sets hit", len(jobs))
    dut._log.info("cycles per derivation: min %d, mean %.1f, max %d", min(cycles),
                  sum(cycles) / len(cycles), max(cycles))


@cocotb.test()
async def tb_params_errors(dut):
    """Every parameter-error rule and its in-range neighbour."""
    clk = start_clock(dut)
    start_watchdog(clk, 100000, "tb_params_errors")
    rng = random.Random(22)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    cases = error_jobs()
    results = await Harness(dut, clk, rng).derive_all([job for job, _ in cases])
    for (job, expect), got in zip(cases, results):
        assert got["ERR"] == int(expect), f"error flag {got['ERR']}, expected {int(expect)}: {job}"
        if not expect:
            check_cbs(job, got)
    dut._log.info("errors: %d rule and neighbour cases match", len(cases))


@cocotb.test()
async def tb_params_reset_mid_derivation(dut):
    """Reset while a derivation runs; the next descriptor is taken in the first cycle after reset."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "tb_params_reset_mid_derivation")
    rng = random.Random(23)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    job = make_job(1, 50040, 2 * 6 * 3000)
    dut.s_desc.value = pack_desc(**job)
    dut.s_valid.value = 1
    await RisingEdge(clk)
    dut.s_valid.value = 0
    for _ in range(30):
        await RisingEdge(clk)
    dut.rst_n.value = 0
    await RisingEdge(clk)
    await ReadOnly()
    assert not dut.s_ready.value and not dut.m_valid.value, "ready or valid high in reset"
    await RisingEdge(clk)

    # Offer a descriptor while reset is released; it must wait one cycle
    jobs = [make_job(2, 1000, 3000, rv=3), job]
    dut.rst_n.value = 1
    dut.s_desc.value = pack_desc(**jobs[0])
    dut.s_valid.value = 1
    dut.m_ready.value = 1
    await ReadOnly()
    assert not dut.s_ready.value, "descriptor taken in the cycle reset is released"
    await RisingEdge(clk)
    await ReadOnly()
    assert dut.s_ready.value and not dut.m_valid.value, "not ready in the first cycle after reset"
    await RisingEdge(clk)
    dut.s_valid.value = 0
    while True:
        await ReadOnly()
        if dut.m_valid.value:
            break
        await RisingEdge(clk)
    results = [unpack_tbp(int(dut.m_tbp.value))]
    await RisingEdge(clk)
    results += await Harness(dut, clk, rng).derive_all(jobs[1:], ready_rate=1.0)
    for job, got in zip(jobs, results):
        check_cbs(job, got)
    dut._log.info("reset in mid-derivation: next two descriptors derive normally")


def model_desc(job):
    """The reference model's descriptor dict for a test job."""
    from nrv_model import job as model_job
    names = {"a": "A", "g": "G", "qm": "Qm", "nl": "NL"}
    return model_job.descriptor(**{names.get(name, name): value for name, value in job.items()})


def random_jobs(rng, count):
    """Descriptors with every field drawn at random, legal and not."""
    jobs = []
    for _ in range(count):
        bg = rng.choice((1, 2))
        pick = rng.random()
        if pick < 0.4:
            a = legal_a(bg, rng.randint(1, 64 if rng.random() < 0.2 else 6), rng)
        elif pick < 0.9:
            a = 8 * rng.randint(3, 3000)
        else:
            a = rng.randrange(1 << 20)
        qm = rng.choice((1, 2, 4, 6, 8)) if rng.random() < 0.95 else rng.randrange(16)
        nl = rng.randint(1, 4) if rng.random() < 0.95 else rng.randrange(8)
        c = cbs_info(bg, a)[1]["C"] if a >= 24 else 1
        units = max(1, qm * nl)
        g = units * rng.randint(max(1, c - 2), c * rng.choice((4, 60, 2000)))
        if rng.random() < 0.05:
            g += rng.randint(1, 3)
        lbrm = rng.random() < 0.5
        tbs = rng.choice((rng.randint(0, 400), rng.randint(a // 2 + 1, 2 * a + 1000),
                          rng.randrange(1 << 32))) if lbrm else 0
        jobs.append(make_job(bg, a, g & 0xFFFFFFFF, qm=qm, nl=nl, rv=rng.randrange(4), lbrm=lbrm,
                             tbs_lbrm=tbs, opcode=rng.choice((OP_DECODE, OP_ENCODE, OP_DECODE, 0, 3)),
                             max_iter=rng.choice((0, 1, 8, 31)), iter_cap=rng.randrange(32),
                             pool_en=rng.randrange(2), harq_en=rng.randrange(2),
                             harq_addr=rng.choice((0, 64, 0x10000, 0x10020, 7)), harq_fmt=rng.randrange(4)))
    return jobs


@cocotb.test()
async def tb_params_model(dut):
    """Every field against the reference model: sweep, error cases and random descriptors."""
    from nrv_model import params
    clk = start_clock(dut)
    start_watchdog(clk, 600000, "tb_params_model")
    rng = random.Random(25)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    jobs = sweep_jobs(rng) + [job for job, _ in error_jobs()] + random_jobs(rng, 600)
    dut._log.info("model: %d descriptors", len(jobs))
    harness = Harness(dut, clk, rng)
    results = await harness.derive_all(jobs)
    errors, limited_rv3 = 0, 0
    for index, (job, got) in enumerate(zip(jobs, results)):
        want = params.derive(model_desc(job), lanes=LANES)
        assert got["ERR"] == want["ERR"], (f"descriptor {index}: ERR {got['ERR']}, model {want['ERR']} "
                                           f"({want['error']}): {job}")
        errors += want["ERR"]
        if want["ERR"]:
            continue
        for name in TBP:
            assert got[name] == want[name], f"descriptor {index}: {name} {got[name]}, model {want[name]}: {job}"
        limited_rv3 += int(want["NCB"] < want["N"] and want["RV"] == 3)
    assert limited_rv3 >= 10, f"only {limited_rv3} rv3 jobs on a limited Ncb"
    dut._log.info("model: %d descriptors match every field, %d with a parameter error, %d rv3 on a limited Ncb",
                  len(jobs), errors, limited_rv3)
    dut._log.info("cycles per derivation: min %d, mean %.1f, max %d", min(harness.cycles),
                  sum(harness.cycles) / len(harness.cycles), max(harness.cycles))


ENTRY_BITS = {0: 8, 1: 5, 2: 4}


def harq_jobs(rng):
    """Decode jobs with HARQ in every format, over limited and full buffers of every size class."""
    jobs = []

    def add(bg, a, fmt, lbrm=None, harq_en=1, opcode=OP_DECODE):
        qm, nl = rng.choice((1, 2, 4, 6, 8)), rng.randint(1, 4)
        _, info = cbs_info(bg, a)
        ncb = None if lbrm is None else min((66 if bg == 1 else 50) * info["ZC"], 3 * lbrm // (2 * info["C"]))
        jobs.append(make_job(bg, a, legal_g(bg, a, qm, nl, rng, ncb), qm=qm, nl=nl, rv=rng.randrange(4),
                             lbrm=lbrm is not None, tbs_lbrm=lbrm or 0, opcode=opcode, harq_en=harq_en,
                             harq_addr=64 * rng.randrange(1 << 20), harq_fmt=fmt, new_data=rng.randrange(2)))

    # Step Ncb through the smallest buffers, so the last entry ends at every bit of a byte
    for bg, a, step in ((1, 24, 1), (2, 24, 5)):
        _, info = cbs_info(bg, a)
        low = -(-2 * (info["K"] - 2 * info["ZC"]) // 3)
        high = (66 if bg == 1 else 50) * info["ZC"] * 2 // 3 + 2
        for tbs in range(low, high, step):
            add(bg, a, tbs % 3, lbrm=tbs)

    # Buffers that end on a beat and one entry either side at Zc 384
    for ncb in (7680, 7681, 8192, 8193, 25280, 25281, 25343, 25344):
        add(1, 8424, rng.randrange(3), lbrm=-(-2 * ncb // 3))
    for fmt in (0, 1, 2):
        add(1, 8424, fmt)
        add(2, 3816, fmt)
        for c in (2, 5, 64):
            add(1, legal_a(1, c, rng), fmt)
            a = legal_a(2, c, rng)
            add(2, a, fmt, lbrm=legal_lbrm(2, a, rng)[0])

    # Random legal jobs, and formats that must be ignored
    for job in rng.sample(sweep_jobs(rng), 100):
        job.update(harq_en=1, harq_addr=64 * rng.randrange(1 << 20), harq_fmt=rng.randrange(3))
        jobs.append(job)
    for fmt in (1, 2, 3):
        add(1, 1000, fmt, harq_en=0)
        add(2, 4008, fmt, harq_en=0)
        add(1, 1000, fmt, opcode=OP_ENCODE)
        add(2, 4008, fmt, opcode=OP_ENCODE, harq_en=0)
    return jobs


@cocotb.test()
async def tb_params_harq_formats(dut):
    """HARQ_FMT, HARQ_BYTES and HARQ_BEATS of every format against the model and the buffer formulas."""
    from nrv_model import params
    clk = start_clock(dut)
    start_watchdog(clk, 300000, "tb_params_harq_formats")
    rng = random.Random(26)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    for name in ("HARQ_FMT", "HARQ_BYTES", "HARQ_BEATS"):
        assert TBP.get(name) == params.TBP_FIELDS[name], \
            f"NRV_TBP_{name} is {TBP.get(name)}, model {params.TBP_FIELDS[name]}"
    jobs = harq_jobs(rng)
    dut._log.info("HARQ formats: %d descriptors", len(jobs))
    results = await Harness(dut, clk, rng).derive_all(jobs)

    # Check every field, then the size fields against ceil(Ncb b / 8) and ceil(Ncb b / 512)
    ends, whole_beats, ignored, formats = set(), 0, 0, set()
    for index, (job, got) in enumerate(zip(jobs, results)):
        want = params.derive(model_desc(job), lanes=LANES)
        assert not want["ERR"], f"descriptor {index}: the test built an illegal job ({want['error']}): {job}"
        assert got["ERR"] == 0, f"descriptor {index}: parameter error on a legal job: {job}"
        for name in TBP:
            assert got[name] == want[name], f"descriptor {index}: {name} {got[name]}, model {want[name]}: {job}"
        used = job["opcode"] == OP_DECODE and job.get("harq_en", 0)
        fmt = job["harq_fmt"] if used else 0
        bits = got["NCB"] * ENTRY_BITS[fmt]
        assert got["HARQ_FMT"] == fmt, f"descriptor {index}: HARQ_FMT {got['HARQ_FMT']}, expected {fmt}: {job}"
        assert got["HARQ_BYTES"] == -(-bits // 8), f"descriptor {index}: HARQ_BYTES {got['HARQ_BYTES']}: {job}"
        assert got["HARQ_BEATS"] == -(-bits // 512), f"descriptor {index}: HARQ_BEATS {got['HARQ_BEATS']}: {job}"
        ignored += int(not used and job["harq_fmt"] != 0)
        formats.add(fmt)
        if fmt:
            ends.add((fmt, bits % 8))
        whole_beats += int(bits % 512 == 0 and fmt != 0)
    assert formats == {0, 1, 2}, f"formats hit: {sorted(formats)}"
    assert {end for fmt, end in ends if fmt == 1} == set(range(0, 8)), "5-bit buffers miss an end bit"
    assert {end for fmt, end in ends if fmt == 2} == {0, 4}, "4-bit buffers miss an end bit"
    assert whole_beats and ignored >= 9, f"{whole_beats} compressed buffers end on a beat, {ignored} formats ignored"
    dut._log.info("HARQ formats: %d descriptors match, %d compressed buffers end on a beat, %d formats ignored",
                  len(jobs), whole_beats, ignored)


@cocotb.test()
async def tb_params_lane_limit(dut):
    """The largest lifting size of the build is legal and the next one is a parameter error."""
    clk = start_clock(dut)
    start_watchdog(clk, 20000, "tb_params_lane_limit")
    rng = random.Random(24)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_desc.value = 0
    await reset(dut, clk)
    sizes = sorted({cbs_info(1, a)[1]["ZC"] for a in range(24, 8448 - 24, 8)})
    top = max(size for size in sizes if size <= LANES)
    jobs = [make_job(1, 22 * top - 16 - 8 * rng.randint(0, 1), 4000)]
    above = [size for size in sizes if size > LANES]
    if above:
        jobs.append(make_job(1, 22 * top + 8 - 16, 4000))
    results = await Harness(dut, clk, rng).derive_all(jobs)
    assert results[0]["ERR"] == 0 and results[0]["ZC"] == top, f"Zc {top} in a {LANES}-lane build"
    if above:
        assert results[1]["ERR"] == 1, f"Zc {above[0]} accepted by a {LANES}-lane build"
    dut._log.info("lane limit: Zc %d legal%s in a %d-lane build", top,
                  f", Zc {above[0]} rejected" if above else "", LANES)


def test_tb_params():
    run("tb_params", "nrv_tb_params", "test_tb_params",
        sources=["rtl/tx/nrv_seq_div.v", "rtl/tx/nrv_tb_params.v", "rtl/sva/nrv_hs_checker.sv",
                 "rtl/sva/nrv_tb_params_sva.sv"],
        test_dir=Path(__file__).parent)


def test_tb_params_narrow(monkeypatch):
    monkeypatch.setenv("NRV_TB_PARAMS_LANES", "64")
    monkeypatch.setenv("COCOTB_TEST_FILTER", "tb_params_lane_limit")
    run("tb_params_lanes64", "nrv_tb_params", "test_tb_params",
        sources=["rtl/tx/nrv_seq_div.v", "rtl/tx/nrv_tb_params.v", "rtl/sva/nrv_hs_checker.sv",
                 "rtl/sva/nrv_tb_params_sva.sv"],
        parameters={"LANES": 64}, test_dir=Path(__file__).parent)
