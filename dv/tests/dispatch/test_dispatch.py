"""Dispatcher, reassembly and iteration pool with stand-ins for the cores and the combiner."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

from dispatch_env import (DECERR, PH_HARQ_RD, PH_HARQ_WR, SLVERR, ST_ABORTED, ST_OK, ST_PARAM_ERR, Env,  # noqa: E402
                          Job)
from nrv_model import job as model_job  # noqa: E402
from nrv_model import params  # noqa: E402

SINGLE_A = list(range(200, 3800, 8))
MULTI_A = [3832, 5000, 7368, 9000, 11520, 15240]


def multi_a(rng):
    """A size that segments into several code blocks on base graph 2."""
    while True:
        a = rng.choice(MULTI_A) + 8 * rng.randrange(-40, 40)
        d = model_job.descriptor(opcode=1, bg2=1, A=a, G=2400 * 8, Qm=2, NL=1, max_iter=4, iter_cap=8)
        tbp = params.derive(d)
        if not tbp["ERR"] and tbp["C"] > 1:
            return a


async def start(dut, seed, **env_args):
    clk = start_clock(dut)
    rng = random.Random(seed)
    env = Env(dut, clk, rng, dut._log, **env_args)
    env.clear_inputs()
    await reset(dut, clk)
    env.start(cocotb)
    return env, clk, rng


async def wait_records(env, count, clk, limit):
    for _ in range(limit):
        if len(env.records) >= count:
            return
        await RisingEdge(clk)
    raise AssertionError(f"{len(env.records)} of {count} records after {limit} cycles")


def check(env, jobs, log):
    """Compare records, output bytes and commands with the reference model."""
    assert not env.errors, env.errors
    assert len(env.records) == len(jobs), f"{len(env.records)} records for {len(jobs)} jobs"
    writes = {w["addr"]: w for w in env.writes}
    for job, rec in zip(jobs, env.records):
        where = f"job {job.seq} (ring {job.ring} index {job.index})"
        assert (rec["ring"], rec["desc_index"], rec["tag"], rec["cookie"]) == (
            job.ring, job.index, job.desc["tag"], job.desc["cookie"]), f"{where}: record out of order {rec}"
        status, phase, resp = job.expected_status()
        log.info("%s: status %d phase %d resp %d C %d fail_map %x iters %d..%d", where, rec["status"], rec["phase"],
                 rec["resp"], rec["C"], rec["fail_map"], rec["iter_min"], rec["iter_max"])
        assert (rec["status"], rec["phase"], rec["resp"]) == (status, phase, resp), \
            f"{where}: status {rec['status']} phase {rec['phase']} resp {rec['resp']}, expected {status} {phase} {resp}"
        if status == ST_PARAM_ERR:
            assert rec == job.expected_record(), f"{where}: {rec} != {job.expected_record()}"
            assert job.desc["out_addr"] not in writes, f"{where}: parameter error wrote output"
            continue
        expected_c = 0 if job.tbp["ERR"] else job.tbp["C"]
        assert rec["C"] == expected_c, f"{where}: C {rec['C']}"
        if status == ST_OK:
            expected = job.expected_record()
            assert rec == expected, f"{where}: record\n{rec}\nexpected\n{expected}"
            write = writes[job.desc["out_addr"]]
            assert write["len"] == job.a // 8, f"{where}: write length {write['len']}"
            assert write["data"] == job.expected_output(), f"{where}: output bytes differ"
        if status != ST_ABORTED:
            check_commands(env, job, where)
        elif job.tbp["ERR"]:
            assert job.desc["out_addr"] not in writes, f"{where}: parameter error wrote output"
        else:
            check_aborted_commands(env, job, where)
    log.info("cores returned %d aborted blocks; order FIFO peak %d, job table peak %d", env.aborted_blocks,
             env.order_peak, env.table_peak)
    log.info("checked %d records, %d writes, %d commands, %d pool answers", len(env.records), len(env.writes),
             len(env.commands), len(env.grants))


def check_commands(env, job, where):
    cmds = [c for c in env.commands if c["seq"] == job.seq % 128 and c["ring"] == job.ring]
    tbp = job.tbp
    assert len(cmds) == tbp["C"], f"{where}: {len(cmds)} commands for C {tbp['C']}"
    stride = params.harq_stride(tbp["NCB"], tbp["HARQ_FMT"])
    for r, cmd in enumerate(cmds):
        assert cmd["cb"] == r, f"{where}: command {r} has index {cmd['cb']}"
        assert cmd["e"] == tbp["e"][r], f"{where}: E_{r} {cmd['e']} expected {tbp['e'][r]}"
        assert cmd["last"] == int(r == tbp["C"] - 1), f"{where}: last flag on {r}"
        assert cmd["harq_addr"] == job.desc["harq_addr"] + r * stride, \
            f"{where}: HARQ address of {r} {cmd['harq_addr']:#x}, expected {job.desc['harq_addr'] + r * stride:#x}"
        assert (cmd["new_data"], cmd["harq_en"]) == (job.desc["new_data"], job.desc["harq_en"])
        expected = params.pack_cbp(model_job.cbp(tbp, job.desc, cmd["tag"]))
        assert cmd["cbp"] == expected, f"{where}: code-block parameters of {r}"
        got = params.unpack(cmd["tbp"])
        for name in ("C", "KPRIME", "NCB", "ZC", "CRC24A", "A", "G", "HARQ_FMT", "HARQ_BYTES", "HARQ_BEATS"):
            assert got[name] == tbp[name], f"{where}: TBP {name} {got[name]} expected {tbp[name]}"


def check_aborted_commands(env, job, where):
    """An aborted job keeps the soft stream aligned: all C commands or none, dropped after the abort."""
    cmds = [c for c in env.commands if c["seq"] == job.seq % 128 and c["ring"] == job.ring]
    assert len(cmds) in (0, job.tbp["C"]), f"{where}: {len(cmds)} commands for C {job.tbp['C']}"
    late = [c for c in cmds if c["cycle"] > job.abort_cycle + 2]
    assert all(c["drop"] for c in late), f"{where}: command sent without drop after the abort"


def random_job(rng, seq, ring, pool=True):
    multi = rng.random() < 0.5
    a = multi_a(rng) if multi else rng.choice(SINGLE_A)
    return Job(rng, seq, ring, index=seq, a=a, bg2=1, max_iter=rng.randrange(2, 6), iter_cap=rng.randrange(6, 10),
               pool_en=int(pool and rng.random() < 0.7))


@cocotb.test()
async def dispatch_random_jobs(dut):
    """Mixed jobs over four rings; blocks finish out of order on the two cores."""
    env, clk, rng = await start(dut, 11)
    start_watchdog(clk, 60000, "dispatch_random_jobs")
    jobs = [random_job(rng, seq, rng.randrange(4)) for seq in range(14)]
    for job in jobs:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 55000)
    out_of_order = sum(1 for a, b in zip(env.core_blocks[0], env.core_blocks[1]) if a != b)
    dut._log.info("core 0 took %d blocks, core 1 took %d; by half %s", len(env.core_blocks[0]),
                  len(env.core_blocks[1]), env.half_blocks)
    assert env.core_blocks[0] and env.core_blocks[1], "both cores must be used"
    assert all(env.half_blocks), "every half of both cores must be used"
    assert out_of_order, "no overlap between the cores"
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_param_error_behind_long_job(dut):
    """A job with a parameter error completes after the long job ahead of it on the same ring."""
    env, clk, rng = await start(dut, 12, decode_cycles=(30, 60))
    start_watchdog(clk, 40000, "dispatch_param_error_behind_long_job")
    long_job = Job(rng, 0, 3, 0, a=15240, max_iter=4, iter_cap=6, pool_en=1)
    broken = Job(rng, 1, 3, 1, a=1000, broken=True)
    follow = Job(rng, 2, 3, 2, a=800)
    for job in (long_job, broken, follow):
        env.submit(job)
    await wait_records(env, 3, clk, 38000)
    check(env, [long_job, broken, follow], dut._log)


@cocotb.test()
async def dispatch_dma_errors(dut):
    """Soft read, HARQ fetch, HARQ write-back and output write errors; the next job on the ring runs normally."""
    env, clk, rng = await start(dut, 13)
    start_watchdog(clk, 60000, "dispatch_dma_errors")
    jobs = []
    for seq in range(8):
        jobs.append(Job(rng, seq, 1, seq, a=multi_a(rng) if seq % 2 == 0 else 2000, pool_en=1))
    jobs[0].read_err = SLVERR
    jobs[2].harq_err = {1: (PH_HARQ_RD, DECERR)}
    jobs[4].harq_err = {0: (PH_HARQ_WR, SLVERR)}
    jobs[6].out_err = DECERR
    for job in jobs:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 55000)
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_abort(dut):
    """Abort a ring while its blocks sit in rate recovery, in both cores and in reassembly."""
    env, clk, rng = await start(dut, 14, decode_cycles=(20, 40))
    start_watchdog(clk, 60000, "dispatch_abort")
    jobs = [Job(rng, 0, 2, 0, a=15240, max_iter=3, iter_cap=5),
            Job(rng, 1, 5, 1, a=1200),
            Job(rng, 2, 2, 2, a=9000),
            Job(rng, 3, 2, 3, a=15240)]
    for job in jobs:
        env.submit(job)

    # Wait until both cores decode ring-2 blocks, more wait in rate recovery and
    # reassembly is part way through a ring-2 job
    for _ in range(30000):
        held = [any(key[0] == 2 for key in keys) for keys in env.core_decoding]
        queued = any(cmd["ring"] == 2 for cmd in env.cmd_queue)
        retiring = int(dut.u_reassembly.rt_state_reg.value) == 1 and int(dut.u_reassembly.rt_cb_reg.value) > 0
        if all(held) and queued and retiring:
            break
        await RisingEdge(clk)
    else:
        raise AssertionError("ring 2 never had blocks in rate recovery, on both cores and in reassembly at once")
    dut._log.info("aborting with %d records out, %d commands queued, cores decoding %s, blocks held %s",
                  len(env.records), len(env.cmd_queue), env.core_decoding, env.core_held)
    await env.abort(2)

    # A job taken after the abort runs normally
    await ClockCycles(clk, 50)
    later = Job(rng, 4, 2, 4, a=2400)
    env.submit(later)
    jobs.append(later)
    await wait_records(env, len(jobs), clk, 50000)
    assert any(job.aborted for job in jobs), "abort hit no job"
    assert env.aborted_blocks >= 2, "both cores must hand back aborted blocks"
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_reset_in_traffic(dut):
    """Reset with jobs in every stage, then run a job presented in the first cycle after reset."""
    env, clk, rng = await start(dut, 15)
    start_watchdog(clk, 40000, "dispatch_reset_in_traffic")
    for seq in range(6):
        env.submit(random_job(rng, seq, rng.randrange(8)))
    await ClockCycles(clk, 900)
    dut._log.info("reset with %d records out and %d blocks loaded", len(env.records),
                  len(env.core_blocks[0]) + len(env.core_blocks[1]))
    for task in env.tasks:
        task.cancel()

    # Restart every stand-in with the job valid in the first cycle
    env = Env(dut, clk, rng, dut._log)
    env.clear_inputs()
    dut.rst_n.value = 0
    await ClockCycles(clk, 4)
    jobs = [random_job(rng, seq, rng.randrange(8)) for seq in range(4)]
    first = jobs[0]
    dut.s_job_valid.value = 1
    dut.s_job_desc.value = first.word()
    dut.s_job_ring.value = first.ring
    dut.s_job_index.value = first.index
    await ReadOnly()
    assert not dut.s_job_ready.value, "job port must not accept during reset"
    await RisingEdge(clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert not dut.s_job_ready.value, "job port must not accept before the first edge out of reset"
    await RisingEdge(clk)
    await ReadOnly()
    assert dut.s_job_ready.value, "job port must accept in the first cycle after reset"
    await RisingEdge(clk)
    env.jobs[first.seq] = first
    env.taken.add(first.seq)
    dut.s_job_valid.value = 0
    env.start(cocotb)
    for job in jobs[1:]:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 35000)
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_pool_order(dut):
    """Higher code blocks wait for lower ones before using the pool; credits follow the reference model."""
    env, clk, rng = await start(dut, 16, core_cycles=[(25, 45), (2, 5)], done_align=12)
    start_watchdog(clk, 60000, "dispatch_pool_order")
    jobs = []
    for seq in range(6):
        job = Job(rng, seq, seq % 2, seq, a=multi_a(rng), max_iter=3, iter_cap=9, pool_en=1)
        job.need = [rng.choice([1, 2, None, 5, 7, 12]) for _ in job.need]
        jobs.append(job)
    for job in jobs:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 55000)
    dut._log.info("pool requests waited %d cycles in all, %d answers", env.pool_wait, len(env.grants))
    dut._log.info("cycles with 1, 2, 3 and 4 halves finishing: %s", env.done_together[1:])
    assert env.pool_wait > 0, "no request had to wait for a lower code block"
    assert sum(env.done_together[2:]) > 0, "no two halves finished in one cycle"
    assert any(g for *_, g in env.grants) and not all(g for *_, g in env.grants), "grants must be mixed"
    check(env, jobs, dut._log)


def limited_tbs(rng, a, bg2):
    """A TBS_LBRM that keeps Ncb between K - 2 Zc and N, and below N."""
    sizes = params.code_block_sizes(a, bg2)
    low = -(-2 * sizes["c"] * (sizes["k"] - 2 * sizes["zc"]) // 3)
    high = 2 * sizes["c"] * (50 if bg2 else 66) * sizes["zc"] // 3 - 3
    return rng.randrange(low, high)


@cocotb.test()
async def dispatch_harq_formats(dut):
    """HARQ addresses of every code block in each format, and harq_fmt 3 as a parameter error."""
    env, clk, rng = await start(dut, 20, busy=0.1, decode_cycles=(2, 6))
    start_watchdog(clk, 40000, "dispatch_harq_formats")
    jobs = []

    def add(ring, **options):
        seq = len(jobs)
        jobs.append(Job(rng, seq, ring, seq, max_iter=3, iter_cap=6, harq_en=options.pop("harq_en", 1),
                        new_data=rng.randrange(2), **options))

    # Multi-block TBs on both graphs, full and limited buffers, in each format
    for fmt in (0, 1, 2):
        a = multi_a(rng)
        add(fmt, a=a, harq_fmt=fmt, tbs_lbrm=limited_tbs(rng, a, 1))
        add(fmt, a=15976, bg2=0, harq_fmt=fmt, tbs_lbrm=limited_tbs(rng, 15976, 0) if fmt else None)

    # harq_fmt 3 behind a job, ignored without HARQ, and a job after it on the same ring
    add(3, a=multi_a(rng), harq_fmt=1)
    add(3, a=2000, harq_fmt=3)
    add(3, a=multi_a(rng), harq_fmt=3, harq_en=0)
    add(3, a=rng.choice(SINGLE_A), harq_fmt=2)
    add(4, a=multi_a(rng), harq_fmt=3)

    for job in jobs:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 35000)
    broken = [job.seq for job in jobs if job.tbp["ERR"]]
    assert broken == [7, 10], f"jobs {broken} are parameter errors in the model, expected 7 and 10"
    check(env, jobs, dut._log)
    for job in jobs:
        cmds = [c for c in env.commands if c["seq"] == job.seq % 128 and c["ring"] == job.ring]
        tbp = job.tbp
        if tbp["ERR"]:
            assert not cmds, f"job {job.seq}: commands sent for a parameter error"
            continue
        dut._log.info("job %d: BG%d C %d Ncb %d N %d harq_en %d harq_fmt %d: stride %d bytes, addresses %s", job.seq,
                      2 if tbp["BG2"] else 1, tbp["C"], tbp["NCB"], tbp["N"], job.desc["harq_en"],
                      job.desc["harq_fmt"], params.harq_stride(tbp["NCB"], tbp["HARQ_FMT"]),
                      [hex(c["harq_addr"]) for c in cmds[:3]])
    limited = {(job.tbp["HARQ_FMT"], job.tbp["BG2"]) for job in jobs if not job.tbp["ERR"]
               and job.tbp["NCB"] < job.tbp["N"] and job.tbp["C"] > 1}
    assert {fmt for fmt, _ in limited} == {0, 1, 2}, f"multi-block jobs on a limited Ncb: {sorted(limited)}"


def rule_step(route):
    """Which step of the dispatch rule set the route apart from plain index order."""
    hints = route["hints"]
    free = [(core, half) for core in (0, 1) for half in (0, 1) if hints[core]["load_free"][half]]

    def match(core):
        return bool(hints[core]["idle"]) or (hints[core]["bg2"], hints[core]["zc"]) == (route["bg2"], route["zc"])

    matching = [(core, half) for core, half in free if match(core)]
    if not matching:
        return "stream change"
    if matching[0] != free[0]:
        return "stream over order" if (route["core"], route["half"]) == matching[0] else "slot over order"
    if (route["core"], route["half"]) != matching[0]:
        return "slot over order"
    return "order"


@cocotb.test()
async def dispatch_rule(dut):
    """Every code block goes to the (core, half) that the rule picks from random slot, idle and stream reports."""
    env, clk, rng = await start(dut, 19, random_hints=True)
    start_watchdog(clk, 80000, "dispatch_rule")
    jobs = []
    for seq in range(16):
        a = multi_a(rng) if seq % 3 else rng.choice(SINGLE_A)
        jobs.append(Job(rng, seq, seq % 4, seq, a=a, max_iter=rng.randrange(2, 5), iter_cap=8, pool_en=seq % 2))
    streams = {(1, job.tbp["ZC"]) for job in jobs}
    env.hint_streams = sorted(streams) + [(0, 384), (1, 2)]
    for job in jobs:
        env.submit(job)
    await wait_records(env, len(jobs), clk, 75000)
    steps = {}
    for route in env.routes:
        step = rule_step(route)
        steps[step] = steps.get(step, 0) + 1
    dut._log.info("%d code blocks routed by the rule: %s; by half %s", len(env.routes), steps, env.half_blocks)
    for step in ("stream change", "stream over order", "slot over order", "order"):
        assert steps.get(step), f"no code block was routed by step '{step}' of the rule"
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_stress(dut):
    """Many jobs with random errors, parameter errors and two aborts, under heavy backpressure."""
    env, clk, rng = await start(dut, 17, busy=0.5)
    start_watchdog(clk, 120000, "dispatch_stress")
    jobs = []
    for seq in range(36):
        if rng.random() < 0.1:
            job = Job(rng, seq, rng.randrange(8), seq, a=rng.choice(SINGLE_A), broken=True)
        else:
            job = random_job(rng, seq, rng.randrange(8))
            roll = rng.random()
            # Each error kind gets DECERR on the lower half of its roll range and SLVERR on the upper
            code = DECERR if (roll * 100) % 8 < 4 else SLVERR
            if roll < 0.08:
                job.read_err = code
            elif roll < 0.16:
                job.harq_err = {rng.randrange(job.tbp["C"]): (rng.choice([PH_HARQ_RD, PH_HARQ_WR]), code)}
            elif roll < 0.22:
                job.out_err = code
        jobs.append(job)
    for job in jobs[:20]:
        env.submit(job)
    await ClockCycles(clk, 1500)
    hit = await env.abort(rng.randrange(8))
    await ClockCycles(clk, 400)
    for job in jobs[20:]:
        env.submit(job)
    await ClockCycles(clk, 1200)
    hit += await env.abort(rng.randrange(8))
    await wait_records(env, len(jobs), clk, 110000)
    dut._log.info("aborts hit %d jobs", len(hit))
    check(env, jobs, dut._log)


@cocotb.test()
async def dispatch_retire_rate(dut):
    """Measure the hard-decision retire rate with instant cores and no backpressure."""
    env, clk, rng = await start(dut, 18, busy=0.0, decode_cycles=(1, 2))
    start_watchdog(clk, 40000, "dispatch_retire_rate")
    jobs = [Job(rng, seq, 0, seq, a=15240, max_iter=1, iter_cap=1) for seq in range(4)]
    for job in jobs:
        job.need = [1] * job.tbp["C"]
        env.submit(job)
    await wait_records(env, len(jobs), clk, 35000)
    span = env.hd_last - env.hd_first + 1
    rate = env.hd_beats / span
    dut._log.info("retired %d hard-decision beats in %d cycles (%.2f beats per cycle)", env.hd_beats, span, rate)
    check(env, jobs, dut._log)


def test_dispatch():
    run("dispatch", "nrv_dispatch_tb", "test_dispatch",
        sources=["rtl/common/nrv_fifo.v", "rtl/tx/nrv_seq_div.v", "rtl/tx/nrv_tb_params.v", "rtl/tx/nrv_crc.v",
                 "rtl/rx/nrv_seg_rx.v", "rtl/rx/nrv_dispatch.v", "rtl/rx/nrv_reassembly.v",
                 "rtl/rx/nrv_iter_pool.v", "rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv",
                 "rtl/sva/nrv_dispatch_sva.sv", "rtl/sva/nrv_reassembly_sva.sv", "rtl/sva/nrv_iter_pool_sva.sv",
                 "rtl/sva/nrv_cover_dispatch.sv", "dv/tests/dispatch/nrv_dispatch_tb.v"],
        test_dir=Path(__file__).parent)
