"""Rate recovery and HARQ combining, tested together against the model and py3gpp."""
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from nrv_sim import run  # noqa: E402
from nrv_model import harq, params  # noqa: E402
from rx_front_tb import FORMAT_NAMES, RxFrontEnv  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402


def descriptor(a, g, qm, bg2=1, rv=0, nl=1, new_data=1, harq_en=0, lbrm=None, harq_fmt=0):
    return {"opcode": 1, "bg2": bg2, "A": a, "G": g, "Qm": qm, "NL": nl, "rv": rv, "lbrm_en": int(lbrm is not None),
            "tbs_lbrm": lbrm or 0, "max_iter": 8, "pool_en": 0, "iter_cap": 8, "harq_en": harq_en,
            "harq_addr": 0, "new_data": new_data, "harq_fmt": harq_fmt}


def soft_bits(rng, count):
    """Random soft bits, about one in fifty of them -128."""
    values = rng.integers(0, 256, count, dtype=np.int64)
    values[rng.integers(0, count, max(1, count // 50))] = 0x80
    return values.astype(np.uint8)


async def start(dut, seed, pressure=0.3, latency=(4, 40), cycles=200000, name="rx_front"):
    clk = start_clock(dut)
    start_watchdog(clk, cycles, name)
    env = RxFrontEnv(dut, clk, seed, pressure=pressure, latency=latency)
    env.drive_idle()
    await reset(dut, clk)
    return env


async def run_tbs(env, tbs, limit=100000):
    """Submit (descriptor, soft bits, options) tuples and check every code block."""
    for desc, soft, options in tbs:
        tbp = env.submit_tb(desc, soft, **options)
        env.dut._log.info("TB A=%d BG%d Zc=%d C=%d Ncb=%d F=%d k0=%d Qm=%d E=%s", tbp["A"], 2 if tbp["BG2"] else 1,
                          tbp["ZC"], tbp["C"], tbp["NCB"], tbp["F"], tbp["K0"], tbp["QM"], tbp["e"])
    await env.run_until_done(limit)


@cocotb.test()
async def repetition_same_positions(dut):
    """Two rows over the same positions, and two rows a few positions apart."""
    env = await start(dut, 11, name="repetition_same_positions")
    rng = np.random.default_rng(11)
    # BG2, A = 24 gives Zc 7, Ncb 350 and F 30; A = 152 gives Zc 28, Ncb 1400 and F 112
    tbs = [
        (descriptor(24, 640, 2, bg2=1), soft_bits(rng, 640), {"job": 1}),
        (descriptor(152, 2 * (1400 - 112), 2, bg2=1), soft_bits(rng, 2576), {"job": 2}),
        (descriptor(152, 2 * (1400 - 112 + 3), 2, bg2=1), soft_bits(rng, 2582), {"job": 3}),
        (descriptor(24, 2 * 320 + 8, 4, bg2=1, rv=2), soft_bits(rng, 648), {"job": 4}),
        (descriptor(152, 8 * (1400 - 112) + 16, 8, bg2=1, rv=1), soft_bits(rng, 8 * 1288 + 16), {"job": 5}),
    ]
    await run_tbs(env, tbs)
    env.check()


@cocotb.test()
async def fillers_and_wrap(dut):
    """Runs that cross the filler gap, the wrap of a limited Ncb, or both."""
    env = await start(dut, 12, name="fillers_and_wrap")
    rng = np.random.default_rng(12)
    tbs = [
        # BG1, A = 1000: Zc 48, F 40, fillers at positions 920 to 959
        (descriptor(1000, 3000, 2, bg2=0, rv=0), soft_bits(rng, 3000), {"job": 1}),
        (descriptor(1000, 2400, 4, bg2=0, rv=2), soft_bits(rng, 2400), {"job": 2}),
        # BG2, A = 152, Ncb 1200, rv3 starts at 1008 and wraps
        (descriptor(152, 1000, 4, bg2=1, rv=3, lbrm=800), soft_bits(rng, 1000), {"job": 3}),
        (descriptor(152, 3000, 1, bg2=1, rv=3, lbrm=800), soft_bits(rng, 3000), {"job": 4}),
        # BG2, A = 24, Ncb 300: a run from 252 wraps and meets the gap at 26 within 64 values
        (descriptor(24, 200, 1, bg2=1, rv=3, lbrm=200), soft_bits(rng, 200), {"job": 5}),
        (descriptor(24, 1200, 2, bg2=1, rv=3, lbrm=200), soft_bits(rng, 1200), {"job": 6}),
        (descriptor(24, 1206, 6, bg2=1, rv=3, lbrm=200), soft_bits(rng, 1206), {"job": 7}),
        # BG2, A = 56, Ncb 96 = K - 2Zc: the gap ends at the wrap and rv3 starts inside it
        (descriptor(56, 480, 2, bg2=1, rv=3, lbrm=64), soft_bits(rng, 480), {"job": 8}),
        (descriptor(56, 768, 1, bg2=1, rv=1, lbrm=64), soft_bits(rng, 768), {"job": 9}),
        # BG1, A = 24: Zc 2, so one run of 64 values wraps several times
        (descriptor(24, 500, 1, bg2=0, rv=2), soft_bits(rng, 500), {"job": 10}),
        (descriptor(24, 576, 1, bg2=0, rv=3, lbrm=27), soft_bits(rng, 576), {"job": 11}),
        (descriptor(24, 576, 8, bg2=0, rv=1, lbrm=27), soft_bits(rng, 576), {"job": 12}),
    ]
    await run_tbs(env, tbs)
    env.check()


def random_tb(rng):
    """Random descriptor inside the limits of the specification, with its soft bits."""
    while True:
        bg2 = int(rng.integers(0, 2))
        a = 8 * int(rng.integers(3, 1500))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        nl = int(rng.integers(1, 3))
        desc = descriptor(a, 0, qm, bg2=bg2, nl=nl, rv=int(rng.integers(0, 4)))
        sizes = params.code_block_sizes(a, bg2)
        if rng.random() < 0.4:
            low = sizes["k"] - 2 * sizes["zc"]
            desc["lbrm_en"] = 1
            desc["tbs_lbrm"] = int(rng.integers(-(-2 * low * sizes["c"] // 3), 2 * 66 * sizes["zc"] * sizes["c"] // 3))
        probe = params.derive(dict(desc, G=qm * nl * sizes["c"]))
        if probe["ERR"]:
            continue
        passes = rng.choice([0.3, 0.9, 1.7, 4.2])
        q = max(sizes["c"], int(passes * (probe["NCB"] - probe["F"]) * sizes["c"] / (qm * nl)))
        desc["G"] = q * qm * nl
        if not params.derive(desc)["ERR"] and desc["G"] < 40000:
            return desc, soft_bits(rng, desc["G"])


@cocotb.test()
async def random_parameters(dut):
    """Random graphs, sizes, Qm, layers, rv and limited buffers, with HARQ on half of them."""
    env = await start(dut, 19, name="random_parameters")
    rng = np.random.default_rng(19)
    for job in range(16):
        desc, soft = random_tb(rng)
        if job % 2:
            desc.update(harq_en=1, new_data=int(rng.integers(0, 2)), harq_fmt=job // 2 % 3)
        await run_tbs(env, [(desc, soft, {"job": job, "harq_base": 0x20000 * (job % 4)})])
        env.check()


@cocotb.test()
async def every_modulation_order(dut):
    """Qm 1, 2, 4, 6 and 8 with two code blocks and boundaries inside a beat."""
    env = await start(dut, 13, name="every_modulation_order")
    rng = np.random.default_rng(13)
    tbs = []
    for job, (qm, nl) in enumerate([(1, 1), (2, 2), (4, 1), (6, 1), (8, 1), (6, 2)]):
        q = 2 * int(rng.integers(700, 1300)) + 1
        g = qm * nl * q
        # BG2, A = 4008: C 2, Zc 208, F 40
        tbs.append((descriptor(4008, g, qm, bg2=1, nl=nl, rv=int(rng.integers(0, 4))), soft_bits(rng, g),
                    {"job": job}))
    await run_tbs(env, tbs)
    env.check()


@cocotb.test()
async def harq_transmissions(dut):
    """New data, then combining over a second and a third transmission."""
    env = await start(dut, 14, name="harq_transmissions")
    rng = np.random.default_rng(14)
    for step, (rv, new_data) in enumerate([(0, 1), (2, 0), (3, 0)]):
        tbs = [
            (descriptor(1000, 3600, 2, bg2=0, rv=rv, new_data=new_data, harq_en=1), soft_bits(rng, 3600),
             {"job": 3 * step, "harq_base": 0x1000}),
            (descriptor(4008, 6006, 6, bg2=1, rv=rv, new_data=new_data, harq_en=1), soft_bits(rng, 6006),
             {"job": 3 * step + 1, "harq_base": 0x10000}),
            (descriptor(152, 2 * 1288, 2, bg2=1, rv=rv, new_data=new_data, harq_en=1), soft_bits(rng, 2576),
             {"job": 3 * step + 2, "harq_base": 0x20000}),
        ]
        await run_tbs(env, tbs)
        env.check()
        dut._log.info("transmission %d: HARQ buffers equal the model", step + 1)


@cocotb.test()
async def harq_errors(dut):
    """Fetch and write-back errors with their response codes, and good code blocks around them."""
    env = await start(dut, 15, name="harq_errors")
    rng = np.random.default_rng(15)
    first = descriptor(1000, 3600, 2, bg2=0, new_data=1, harq_en=1)
    await run_tbs(env, [(first, soft_bits(rng, 3600), {"job": 1, "harq_base": 0x1000}),
                        (first, soft_bits(rng, 3600), {"job": 2, "harq_base": 0x2000})])
    env.check()
    # DECERR on the fetch and SLVERR on the write-back of one buffer, SLVERR on the write-back of another
    env.rd_error_addrs = {0x1000: 3}
    env.wr_error_addrs = {0x1000: 2, 0x3000: 2}
    again = descriptor(1000, 3600, 2, bg2=0, rv=2, new_data=0, harq_en=1)
    await run_tbs(env, [(again, soft_bits(rng, 3600), {"job": 3, "harq_base": 0x1000}),
                        (again, soft_bits(rng, 3600), {"job": 4, "harq_base": 0x2000}),
                        (first, soft_bits(rng, 3600), {"job": 5, "harq_base": 0x3000}),
                        (first, soft_bits(rng, 3600), {"job": 6, "harq_base": 0x4000})])
    statuses = [(tag, resp, phase) for tag, resp, phase, _ in env.statuses]
    dut._log.info("statuses: %s", statuses)
    env.check()


@cocotb.test()
async def harq_stored_minus_128(dut):
    """Fetched buffers that software wrote, with -128 in them, read as -127 before the add."""
    env = await start(dut, 22, name="harq_stored_minus_128")
    rng = np.random.default_rng(22)
    # BG2, A = 560: Zc 64, Ncb 3200, F 64; three buffers with every byte value, one of them all -128
    for job, base in enumerate((0x5000, 0x6000, 0x7000)):
        stored = rng.integers(0, 256, 3000).astype(np.uint8)
        stored[rng.integers(0, 3000, 300)] = 0x80
        if job == 2:
            stored[:] = 0x80
        env.memory[base:base + 3000] = stored
        env.expected_memory[base:base + 3000] = stored
        env.undefined[base:base + 3000] = False
        desc = descriptor(560, 1800 + 600 * job, 4, bg2=1, rv=2 * job % 4, new_data=0, harq_en=1)
        dut._log.info("buffer %#x: %d stored bytes of -128", base, int((stored == 0x80).sum()))
        await run_tbs(env, [(desc, soft_bits(rng, desc["G"]), {"job": job, "harq_base": base})])
        env.check()


@cocotb.test()
async def abort_and_drop(dut):
    """Dropped commands and an abort of one ring while its code blocks wait."""
    env = await start(dut, 16, name="abort_and_drop")
    rng = np.random.default_rng(16)
    ring = 2
    # BG2, A = 4008 with C 2; three TBs of ring 2 around one of ring 5
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=1, ring=ring, drop=(1,))
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=2, ring=ring)
    env.submit_tb(descriptor(4008, 4004, 2, bg2=1), soft_bits(rng, 4004), job=3, ring=5)
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=4, ring=ring)
    waiting_tag = env.blocks[2].tag
    while waiting_tag not in env.accepted:
        await env.step()
    abort_cycle = env.cycle
    env.abort_at[abort_cycle] = ring
    # Commands still in the dispatcher are sent as drops, as the dispatcher does after an abort
    for block in env.cmds:
        if block.tag >> 13 == ring:
            block.drop = True
    dut._log.info("abort of ring %d at cycle %d, %d commands not yet sent", ring, abort_cycle, len(env.cmds))
    await env.run_until_done(100000)
    ring_tags = [b.tag for b in env.blocks if b.tag >> 13 == ring and not b.drop]
    aborted = {tag for tag in ring_tags if tag not in env.load_first}
    late = [tag for tag in ring_tags if tag in env.load_first and env.load_first[tag] > abort_cycle]
    dut._log.info("aborted tags %s, streams started after the abort %s", sorted(aborted), late)
    assert waiting_tag in aborted, "a code block waiting in rate recovery was streamed after its abort"
    assert not late, "a code block of the aborted ring streamed after the abort"
    env.check(aborted_tags=aborted)

    # Abort while the header of a code block waits for the busy combiner
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=5, ring=6)
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=6, ring=ring)
    env.pressure = 0.95
    header_state = 2
    waiting_tag = env.blocks[2].tag
    while not (env.accepted.get(waiting_tag) is not None and
               int(dut.u_rate_recover.u_drain.state_reg.value) == header_state and
               int(dut.u_rate_recover.u_drain.block_cbp_reg.value) == env.blocks[2].cbp):
        await env.step()
    abort_cycle = env.cycle
    env.abort_at[abort_cycle] = ring
    for block in env.cmds:
        if block.tag >> 13 == ring:
            block.drop = True
    dut._log.info("abort of ring %d at cycle %d with tag %#x waiting as a header", ring, abort_cycle, waiting_tag)
    env.pressure = 0.3
    await env.run_until_done(100000)
    ring_tags = [b.tag for b in env.blocks if b.tag >> 13 == ring and not b.drop]
    aborted = {tag for tag in ring_tags if tag not in env.load_first}
    dut._log.info("aborted tags %s", sorted(aborted))
    assert waiting_tag in aborted, "a waiting header was streamed after its abort"
    assert aborted == set(ring_tags), "a code block of the aborted ring streamed after the abort"
    env.check(aborted_tags=aborted)

    # Ring runs again
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1), soft_bits(rng, 6006), job=7, ring=ring)
    await env.run_until_done(100000)
    env.check()


async def abort_header_run(dut, clk, abort_cycle=None):
    """Two TBs of ring 3 and one of ring 4 from reset; return the cycles of the header takes."""
    env = RxFrontEnv(dut, clk, 21, pressure=0.0)
    env.drive_idle()
    await reset(dut, clk)
    rng = np.random.default_rng(21)
    env.submit_tb(descriptor(1000, 3600, 2, bg2=0), soft_bits(rng, 3600), job=1, ring=3)
    env.submit_tb(descriptor(1000, 3600, 2, bg2=0), soft_bits(rng, 3600), job=2, ring=3)
    env.submit_tb(descriptor(1000, 3600, 2, bg2=0), soft_bits(rng, 3600), job=3, ring=4)
    if abort_cycle is not None:
        env.abort_at[abort_cycle] = 3
    combiner = dut.u_harq_combine
    taken = []

    def probe(now):
        if combiner.s_sbuf_valid.value == 1 and combiner.s_sbuf_ready.value == 1 and combiner.s_sbuf_header.value == 1:
            taken.append(now)

    env.probe = probe
    await env.run_until_done(20000)
    return env, taken


@cocotb.test()
async def abort_on_header_take(dut):
    """An abort in the very cycle in which the combiner takes a header."""
    clk = start_clock(dut)
    start_watchdog(clk, 60000, "abort_on_header_take")
    _, taken = await abort_header_run(dut, clk)
    dut._log.info("headers taken at cycles %s; abort at cycle %d on the rerun", taken, taken[1])
    env, again = await abort_header_run(dut, clk, abort_cycle=taken[1])
    assert again[:2] == taken[:2], f"rerun took its headers at cycles {again}"
    second = env.blocks[1].tag
    assert env.blocks[0].tag in env.load_first, "the code block streamed before the abort is missing"
    assert env.blocks[2].tag in env.load_first, "the code block of the other ring is missing"
    assert second not in env.load_first, "the code block whose header met the abort was streamed"
    env.check(aborted_tags={second})


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset in mid-traffic, then a command and soft bits in the first cycle after reset."""
    env = await start(dut, 17, name="reset_mid_stream")
    rng = np.random.default_rng(17)
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1, harq_en=1), soft_bits(rng, 6006), job=1, harq_base=0x8000)
    env.submit_tb(descriptor(4008, 6006, 6, bg2=1, harq_en=1), soft_bits(rng, 6006), job=2, harq_base=0x10000)
    while not env.loads or not env.fetches and not env.writes:
        await env.step()
    for _ in range(int(rng.integers(5, 60))):
        await env.step()
    dut._log.info("reset at cycle %d with %d loads and %d statuses seen", env.cycle, len(env.loads),
                  len(env.statuses))
    dut.rst_n.value = 0
    env.drive_idle()
    for _ in range(6):
        await ClockCycles(env.clk, 1)
        await ReadOnly()
        for name in ("s_cmd_ready", "s_soft_ready", "m_harq_rd_req_valid", "m_harq_rd_ready", "m_harq_wr_req_valid",
                     "m_harq_wr_valid", "m_harq_wr_resp_ready", "m_load_valid", "m_status_valid"):
            assert getattr(dut, name).value == 0, f"{name} high during reset"
    await RisingEdge(env.clk)
    dut.rst_n.value = 1
    await RisingEdge(env.clk)
    env.clear()
    env.undefined[0x8000:0x20000] = True
    env.submit_tb(descriptor(1000, 3600, 2, bg2=0, harq_en=1), soft_bits(rng, 3600), job=3, harq_base=0x30000)
    env.pressure = 0.0
    await env.step()
    assert not env.cmds, "command in the first cycle after reset was not accepted"
    env.pressure = 0.3
    await env.run_until_done(100000)
    env.check()


def planted_buffer(rng, ncb, fmt, sign_zero=0.25):
    """Packed buffer with sign-set zero entries (or -128 at 8 bits) and nonzero bits after the last entry."""
    bits = harq.entry_bits(fmt)
    entries = rng.integers(0, 1 << bits, ncb)
    marked = rng.random(ncb) < sign_zero
    entries[marked] = 1 << (bits - 1)
    data = bytearray(harq.pack(entries, fmt))
    used = (ncb * bits) % 8
    if used:
        data[-1] |= int(rng.integers(1, 1 << (8 - used))) << used
    return bytes(data), int(marked.sum())


async def wait_for(env, condition, limit, what):
    """Step until condition() holds."""
    for _ in range(limit):
        if condition():
            return
        await env.step()
    raise AssertionError(f"{what} did not happen within {limit} cycles")


async def reset_and_restart(env, dut, cycles=6):
    """Reset the block and its peers, checking that no port takes or offers a transfer meanwhile."""
    dut.rst_n.value = 0
    env.drive_idle()
    for _ in range(cycles):
        await ClockCycles(env.clk, 1)
        await ReadOnly()
        for name in ("s_cmd_ready", "s_soft_ready", "m_harq_rd_req_valid", "m_harq_rd_ready", "m_harq_wr_req_valid",
                     "m_harq_wr_valid", "m_harq_wr_resp_ready", "m_load_valid", "m_status_valid"):
            assert getattr(dut, name).value == 0, f"{name} high during reset"
    await RisingEdge(env.clk)
    dut.rst_n.value = 1
    await RisingEdge(env.clk)
    env.clear()


@cocotb.test()
async def harq_four_transmissions_compressed(dut):
    """HARQ processes over rv 0, 2, 3 and 1 at 5 and 4 bits, with two code blocks and with fillers."""
    env = await start(dut, 31, name="harq_four_transmissions_compressed")
    rng = np.random.default_rng(31)
    for step, rv in enumerate((0, 2, 3, 1)):
        options = {"rv": rv, "new_data": int(step == 0), "harq_en": 1}
        tbs = [
            # BG2, A = 4008: C 2, Zc 208, Ncb 10400, F 40; rv 3 starts at 8944 and wraps
            (descriptor(4008, 3006, 6, bg2=1, harq_fmt=harq.FMT_5, **options), soft_bits(rng, 3006),
             {"job": 4 * step, "harq_base": 0x80000}),
            # BG1, A = 1000: Zc 48, Ncb 3168, fillers at 920 to 959
            (descriptor(1000, 2400, 2, bg2=0, harq_fmt=harq.FMT_4, **options), soft_bits(rng, 2400),
             {"job": 4 * step + 1, "harq_base": 0xA0000}),
        ]
        await run_tbs(env, tbs)
        env.check()
        dut._log.info("transmission %d (rv %d): 5-bit and 4-bit buffers equal the model", step + 1, rv)


@cocotb.test()
async def harq_mixed_formats(dut):
    """TBs in 8, 5 and 4 bits back to back, each fetching a buffer of its own format and process."""
    env = await start(dut, 32, name="harq_mixed_formats")
    rng = np.random.default_rng(32)
    formats = (harq.FMT_8, harq.FMT_5, harq.FMT_4, harq.FMT_5, harq.FMT_8, harq.FMT_4, harq.FMT_4)
    tbs = []
    for index, fmt in enumerate(formats):
        # BG2, A = 560: Zc 64, Ncb 3200, F 64; every other TB on a limited Ncb of 1501
        lbrm = 1001 if index % 2 else None
        desc = descriptor(560, 1500, 2, bg2=1, rv=2 * index % 4, new_data=0, harq_en=1, harq_fmt=fmt, lbrm=lbrm)
        base = 0x100000 + 0x2000 * index
        env.plant(base, planted_buffer(rng, params.derive(desc)["NCB"], fmt, sign_zero=0)[0])
        tbs.append((desc, soft_bits(rng, 1500), {"job": index, "harq_base": base}))
    await run_tbs(env, tbs)
    env.check()
    dut._log.info("formats %s back to back: every buffer equals the model",
                  ", ".join(FORMAT_NAMES[fmt] for fmt in formats))


@cocotb.test()
async def harq_zc2_limited_fillers(dut):
    """Zc 2, limited buffers whose last entry ends inside a byte, and filler positions, at 5 and 4 bits."""
    env = await start(dut, 33, name="harq_zc2_limited_fillers")
    rng = np.random.default_rng(33)
    cases = [
        # BG1, A = 24: Zc 2, F 4; Ncb 132 (660 bits at 5 bits), or 43 with TBS_LBRM 29
        (24, 0, None, 500, 1),
        (24, 0, 29, 300, 1),
        # BG1, A = 1000: Zc 48, fillers at 920 to 959, Ncb 1501 with TBS_LBRM 1001
        (1000, 0, 1001, 2400, 2),
    ]
    checked = 0
    for step, rv in enumerate((0, 3)):
        tbs = []
        blocks = []
        for index, (a, bg2, lbrm, g, qm) in enumerate(cases):
            for fmt_index, fmt in enumerate((harq.FMT_5, harq.FMT_4, harq.FMT_8)):
                desc = descriptor(a, g, qm, bg2=bg2, rv=rv, new_data=int(step == 0), harq_en=1, harq_fmt=fmt,
                                  lbrm=lbrm)
                base = 0x140000 + 0x2000 * (3 * index + fmt_index)
                tbs.append((desc, soft_bits(rng, g), {"job": 16 * step + 3 * index + fmt_index, "harq_base": base}))
                blocks.append((desc, base))
        await run_tbs(env, tbs)
        env.check()

        # Check the filler entries and the bit where each buffer ends
        for desc, base in blocks:
            tbp = params.derive(desc)
            fmt = tbp["HARQ_FMT"]
            entries = harq.unpack(env.memory[base:base + tbp["HARQ_BYTES"]], tbp["NCB"], fmt)
            start_filler, stop_filler = tbp["KPRIME"] - 2 * tbp["ZC"], tbp["K"] - 2 * tbp["ZC"]
            top = harq.compress(np.array([127]), fmt)[0]
            assert np.all(entries[start_filler:stop_filler] == top), f"{base:#x}: filler entries not stored as +127"
            checked += 1
            dut._log.info("buffer %#x: %s, Zc %d, Ncb %d, %d bytes, last entry ends at bit %d of its byte", base,
                          FORMAT_NAMES[fmt], tbp["ZC"], tbp["NCB"], tbp["HARQ_BYTES"],
                          (tbp["NCB"] * harq.entry_bits(fmt) - 1) % 8)
    assert checked == 18


@cocotb.test()
async def harq_fetch_errors_compressed(dut):
    """Fetch errors on the first, a middle and the last beat at 5 and 4 bits; the next code block is exact."""
    env = await start(dut, 34, name="harq_fetch_errors_compressed")
    rng = np.random.default_rng(34)
    # BG2, A = 560: Zc 64, Ncb 1501 with TBS_LBRM 1001: 15 beats at 5 bits and 12 at 4 bits
    tbs = []
    failed = 0
    for fmt in (harq.FMT_5, harq.FMT_4):
        for where in ("first", "middle", "last"):
            desc = descriptor(560, 1500, 2, bg2=1, rv=2, new_data=0, harq_en=1, harq_fmt=fmt, lbrm=1001)
            beats = harq.buffer_beats(1501, fmt)
            beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[where]
            for follows in (False, True):
                base = 0x180000 + 0x1000 * len(tbs)
                env.plant(base, planted_buffer(rng, 1501, fmt)[0])
                if not follows:
                    env.rd_error_addrs[base] = (2 if failed % 2 else 3, beat)
                    failed += 1
                tbs.append((desc, soft_bits(rng, 1500), {"job": len(tbs), "harq_base": base}))
    await run_tbs(env, tbs)
    errors = [(tag, resp, phase) for tag, resp, phase, _ in env.statuses if phase]
    dut._log.info("statuses with an error: %s", errors)
    assert len(errors) == failed, f"{len(errors)} fetch errors reported for {failed} injected"
    env.check()


async def abort_under_transfer(env, dut, rng, phase, ring, other_ring, bases, job):
    """Abort ring while its first code block fetches or writes back, then check the next one on another process."""
    fmt_ring, fmt_other = harq.FMT_5, harq.FMT_4
    busy, later, other = bases
    new_data = int(phase == "write-back")
    # BG1, A = 4008: Zc 192, Ncb 12672, 124 beats at 5 bits and 99 at 4 bits
    if not new_data:
        env.plant(busy, planted_buffer(rng, 12672, fmt_ring)[0])
    env.plant(other, planted_buffer(rng, 12672, fmt_other)[0])
    env.submit_tb(descriptor(4008, 3000, 2, bg2=0, new_data=new_data, harq_en=1, harq_fmt=fmt_ring),
                  soft_bits(rng, 3000), job=job, ring=ring, harq_base=busy)
    env.submit_tb(descriptor(1000, 2400, 2, bg2=0, new_data=1, harq_en=1, harq_fmt=fmt_ring), soft_bits(rng, 2400),
                  job=job + 1, ring=ring, harq_base=later)
    env.submit_tb(descriptor(4008, 3000, 2, bg2=0, rv=2, new_data=0, harq_en=1, harq_fmt=fmt_other),
                  soft_bits(rng, 3000), job=job + 2, ring=other_ring, harq_base=other)
    busy_tag = env.blocks[-3].tag
    beats = harq.buffer_beats(12672, fmt_ring)
    counts = env.rd_beat_count if phase == "fetch" else env.wr_beat_count
    await wait_for(env, lambda: beats // 4 <= counts.get(busy, 0) < beats // 2, 20000, f"a {phase} under way")
    env.abort_at[env.cycle] = ring
    for block in env.cmds:
        if block.tag >> 13 == ring:
            block.drop = True
    dut._log.info("abort of ring %d at cycle %d, %d of %d beats of the %s done", ring, env.cycle, counts[busy], beats,
                  phase)
    await env.run_until_done(40000)
    ring_tags = [b.tag for b in env.blocks if b.tag >> 13 == ring and not b.drop]
    aborted = {tag for tag in ring_tags if tag not in env.load_first}
    assert busy_tag not in aborted, f"the code block whose {phase} had started was cut short"
    assert counts[busy] == beats, f"{counts[busy]} of {beats} beats of the {phase} moved"
    env.check(aborted_tags=aborted)
    dut._log.info("abort during a %s: the started pass ran to its end, the next code block is exact", phase)


@cocotb.test()
async def abort_compressed_transfers(dut):
    """Abort while a 5-bit fetch and while a 5-bit write-back is under way; the next process stays exact."""
    env = await start(dut, 35, name="abort_compressed_transfers")
    rng = np.random.default_rng(35)
    await abort_under_transfer(env, dut, rng, "fetch", 2, 5, (0x0, 0x8000, 0x10000), 1)
    await abort_under_transfer(env, dut, rng, "write-back", 3, 6, (0x20000, 0x28000, 0x30000), 4)


@cocotb.test()
async def harq_planted_entries(dut):
    """Fetched 5-bit and 4-bit entries with the sign set on index 0, and 8-bit -128, read as 0 and -127."""
    env = await start(dut, 36, name="harq_planted_entries")
    rng = np.random.default_rng(36)
    tbs = []
    planted = []
    # BG2, A = 560: Zc 64, F 64, Ncb 1501 with TBS_LBRM 1001; a quarter of the positions get soft bits
    for index, fmt in enumerate((harq.FMT_5, harq.FMT_4, harq.FMT_8, harq.FMT_5, harq.FMT_4)):
        base = 0x60000 + 0x1000 * index
        if fmt == harq.FMT_8:
            data = rng.integers(0, 256, 1501).astype(np.uint8)
            data[rng.random(1501) < 0.25] = 0x80
            data, marked = bytes(data), int((data == 0x80).sum())
        else:
            data, marked = planted_buffer(rng, 1501, fmt)
        env.plant(base, data)
        planted.append((base, fmt, data))
        dut._log.info("buffer %#x: %s with %d planted %s", base, FORMAT_NAMES[fmt], marked,
                      "entries of -128" if fmt == harq.FMT_8 else "sign-set zero entries")
        desc = descriptor(560, 400, 2, bg2=1, rv=2 * index % 4, new_data=0, harq_en=1, harq_fmt=fmt, lbrm=1001)
        tbs.append((desc, soft_bits(rng, 400), {"job": index, "harq_base": base}))
    await run_tbs(env, tbs)
    env.check()

    # Entries that were sign-set zero and got no soft bit must come back as plain zero
    for base, fmt, data in planted:
        if fmt == harq.FMT_8:
            continue
        before = harq.unpack(data, 1501, fmt)
        after = harq.unpack(env.memory[base:base + len(data)], 1501, fmt)
        sign_zero = before == 1 << (harq.entry_bits(fmt) - 1)
        assert not np.any(after == 1 << (harq.entry_bits(fmt) - 1)), f"{base:#x}: a sign-set zero entry was written"
        dut._log.info("buffer %#x: %d sign-set zero entries read back, %d of them written as plain zero", base,
                      int(sign_zero.sum()), int((sign_zero & (after == 0)).sum()))


async def reset_under_transfer(env, dut, rng, phase, busy, following, job):
    """Reset in the middle of a compressed fetch or write-back, then a command in the first cycle after it."""
    fmt = harq.FMT_5 if phase == "fetch" else harq.FMT_4
    # BG1, A = 4008: Zc 192, Ncb 12672
    beats = harq.buffer_beats(12672, fmt)
    env.submit_tb(descriptor(4008, 3000, 2, bg2=0, new_data=int(phase == "write-back"), harq_en=1, harq_fmt=fmt),
                  soft_bits(rng, 3000), job=job, harq_base=busy)
    counts = env.rd_beat_count if phase == "fetch" else env.wr_beat_count
    await wait_for(env, lambda: beats // 3 <= counts.get(busy, 0) < beats - 2, 20000, f"a {phase} under way")
    dut._log.info("reset at cycle %d with %d of %d beats of the %s done", env.cycle, counts[busy], beats, phase)
    await reset_and_restart(env, dut)
    env.undefined[busy:busy + harq.buffer_bytes(12672, fmt)] = True

    # A fetch of a planted buffer in the same format shows anything left in a gearbox
    env.plant(following, planted_buffer(rng, 12672, fmt)[0])
    env.submit_tb(descriptor(4008, 3000, 2, bg2=0, rv=3, new_data=0, harq_en=1, harq_fmt=fmt), soft_bits(rng, 3000),
                  job=job + 1, harq_base=following)
    env.pressure = 0.0
    await env.step()
    assert not env.cmds, "command in the first cycle after reset was not accepted"
    env.pressure = 0.3
    await env.run_until_done(40000)
    env.check()


@cocotb.test()
async def reset_mid_transfer_compressed(dut):
    """Reset during a 5-bit fetch and during a 4-bit write-back, each followed by an exact code block."""
    env = await start(dut, 37, name="reset_mid_transfer_compressed")
    rng = np.random.default_rng(37)
    await reset_under_transfer(env, dut, rng, "fetch", 0x40000, 0x48000, 1)
    await reset_under_transfer(env, dut, rng, "write-back", 0x50000, 0x58000, 3)


# Cycles that compression may add per code block against 8-bit buffers, as pipeline latency
FORMAT_ALLOWANCE = 8


@cocotb.test()
async def throughput_bg1_zc384(dut):
    """Cycles per code block, BG1 at Zc 384 with E = Ncb and HARQ fetch and write-back, in every format."""
    env = await start(dut, 18, pressure=0.0, latency=(20, 20), name="throughput_bg1_zc384")
    rng = np.random.default_rng(18)
    means = {}
    for fmt in (harq.FMT_8, harq.FMT_5, harq.FMT_4):
        # BG1, A = 8424: C 1, K' 8448, Zc 384, F 0, Ncb 25344
        count = 3 if fmt == harq.FMT_8 else 2
        for job in range(count):
            env.submit_tb(descriptor(8424, 25344, 2, bg2=0, new_data=0, harq_en=1, harq_fmt=fmt),
                          soft_bits(rng, 25344), job=4 * fmt + job, harq_base=0x20000 * (3 * fmt + job))
        await env.run_until_done(40000)
        ends = [env.load_last[b.tag] for b in env.blocks]
        gaps = np.diff(ends)
        means[fmt] = float(gaps.mean())
        dut._log.info("%s: load ends at cycles %s", FORMAT_NAMES[fmt], ends)
        dut._log.info("%s: cycles per code block (BG1, Zc 384, E = Ncb = 25344, HARQ on, %d beats each way): %s, "
                      "mean %.1f", FORMAT_NAMES[fmt], harq.buffer_beats(25344, fmt), gaps.tolist(), means[fmt])
        env.check()
        # Two passes of (E + N)/64 cycles plus memory latencies
        assert gaps.max() <= (25344 + 25344) // 64 + 2 * 20 + 64, "rate recovery and combining slower than budgeted"
    dut._log.info("cycles per code block: %s", ", ".join(f"{FORMAT_NAMES[fmt]} {mean:.1f}" for fmt, mean in
                                                         means.items()))
    for fmt in (harq.FMT_5, harq.FMT_4):
        assert means[fmt] <= means[harq.FMT_8] + FORMAT_ALLOWANCE, \
            f"{FORMAT_NAMES[fmt]} buffers add {means[fmt] - means[harq.FMT_8]:.1f} cycles per code block"


def test_rx_front():
    run("rx_front", "nrv_rx_front", "test_rx_front",
        sources=["rtl/common/nrv_fifo.v", "rtl/common/nrv_ram_1r1w.v", "rtl/rx/nrv_rate_recover_setup.v",
                 "rtl/rx/nrv_rate_recover_gather.v", "rtl/rx/nrv_rate_recover_update.v",
                 "rtl/rx/nrv_rate_recover_drain.v", "rtl/rx/nrv_rate_recover.v", "rtl/rx/nrv_harq_combine.v",
                 "rtl/rx/nrv_harq_expand.v", "rtl/rx/nrv_harq_compress.v", "rtl/rx/nrv_rx_front.v",
                 "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_rate_recover_sva.sv",
                 "rtl/sva/nrv_rate_recover_gather_sva.sv", "rtl/sva/nrv_rate_recover_update_sva.sv",
                 "rtl/sva/nrv_rate_recover_drain_sva.sv", "rtl/sva/nrv_harq_combine_sva.sv",
                 "rtl/sva/nrv_harq_expand_sva.sv", "rtl/sva/nrv_harq_compress_sva.sv",
                 "rtl/sva/nrv_cover_rate_recover.sv", "rtl/sva/nrv_cover_harq_fmt.sv"],
        test_dir=Path(__file__).parent, split=True)
