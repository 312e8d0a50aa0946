"""Inline top HARQ DMA error tests"""
import numpy as np

import cocotb

from nrv_model import job
from tb.axi_mem import DECERR, SLVERR
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import (LANES, command, command_word, compare, derive, expect_decode, expect_dma_error,
                            harq_stride, transmit)

RESPONSES = {SLVERR: "SLVERR", DECERR: "DECERR"}

HARQ_BASE = 0x40000
FRESH = "fresh"


def harq_limits(desc):
    """Byte range of every HARQ buffer of a command."""
    return desc["harq_addr"], desc["harq_addr"] + derive(desc)["C"] * harq_stride(desc)


def fill_harq(env, rng, address, length):
    """Start a HARQ buffer from random bytes, with -128 among them, which the block reads as -127."""
    values = rng.integers(-128, 128, length).astype(np.int8).tobytes()
    env.memory.memory[address:address + length] = values


async def finish(env, expected, checked):
    """Wait for every command, then compare outputs, sidebands, the memory rules and the HARQ scoreboard."""
    await env.sink.wait_for(len(expected), 400_000)
    await env.quiesce()
    problems = compare(expected, env.sink.done, env.log) + env.memory.errors + env.sink.errors + env.harq.problems
    problems += env.harq.unseen({entry["tag"] for entry in env.sink.done})
    problems += [f"tag {entry['tag']}: HARQ buffers not compared at its TLAST beat" for entry in checked
                 if not entry["compared"]]
    env.log.info("HARQ scoreboard: %d commands compared, %d in order with their B responses", env.harq.compared,
                 env.harq.ordered)
    return problems


async def client_errors(dut, is_write, seed):
    env = InlineEnv(dut, seed=seed)
    start_watchdog(env.clk, 200_000, "client_errors")
    rng = np.random.default_rng(seed)
    await env.start(LANES)
    phase = job.PH_HARQ_WR if is_write else job.PH_HARQ_RD
    tag = 0x0600 + seed
    expected = []
    checked = []
    address = HARQ_BASE
    fill_harq(env, rng, HARQ_BASE, 0x8000)
    for resp in (SLVERR, DECERR):
        # Fail the client on one command, then run one on the next buffer and a plain one
        bad = command(tag, 1000, 2400, Qm=4, harq_en=1, new_data=int(is_write), rv=2, harq_addr=address)
        low, high = harq_limits(bad)
        _, soft = transmit(bad, rng)
        held = {0: env.harq_buffer(low, derive(bad)["NCB"])}
        expected.append(expect_dma_error(bad, soft, phase, resp, None if is_write else held))
        env.memory.add_error(low, high, resp, reads=not is_write, writes=is_write, count=1)
        after = command(tag + 1, 560, 1800, bg2=1, Qm=2, harq_en=1, new_data=0, harq_addr=high)
        _, after_soft = transmit(after, rng)
        start, stop = harq_limits(after)
        want = expect_decode(after, after_soft, harq={0: env.harq_buffer(start, derive(after)["NCB"])})
        expected.append(want)
        env.harq.track(bad)
        checked.append(env.harq.track(after, want))
        plain = command(tag + 2, 800, 2400, Qm=6)
        _, plain_soft = transmit(plain, rng)
        expected.append(expect_decode(plain, plain_soft))
        for desc, stream in ((bad, soft), (after, after_soft), (plain, plain_soft)):
            await env.push(command_word(desc))
            env.source.send(desc["tag"], stream)
        dut._log.info("tag %d: %s on its HARQ %s, tags %d and %d follow", tag, RESPONSES[resp],
                      "write-back" if is_write else "fetch", tag + 1, tag + 2)
        tag += 3
        address = stop + 4096
    problems = await finish(env, expected, checked)
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


@cocotb.test()
async def harq_fetch_responses(dut):
    """SLVERR and DECERR on a HARQ fetch end that command with its response; the next commands run normally."""
    await client_errors(dut, False, 41)


@cocotb.test()
async def harq_write_responses(dut):
    """SLVERR and DECERR on a HARQ write-back end that command with its response; the next commands run normally."""
    await client_errors(dut, True, 42)


@cocotb.test()
async def random_harq_errors(dut):
    """SLVERR and DECERR on random beats of random HARQ fetches and write-backs, over chains of HARQ processes."""
    seed = 43
    env = InlineEnv(dut, seed=seed)
    start_watchdog(env.clk, 700_000, "random_harq_errors")
    rng = np.random.default_rng(seed)
    await env.start(LANES)

    # Lay out adjoining HARQ processes, each big enough for every size used
    sizes = [(0, 1000, 2400, 4), (1, 560, 1800, 2), (0, 800, 3000, 6), (1, 400, 1200, 2)]
    stride = max(harq_stride(command(0, a, g, bg2=bg2, Qm=qm)) for bg2, a, g, qm in sizes)
    processes = [HARQ_BASE + index * stride for index in range(4)]
    fill_harq(env, rng, HARQ_BASE, 4 * stride)

    # A process holds its size and buffer, FRESH before its first command, or None once a failure left it undefined
    state = {address: FRESH for address in processes}
    checked = []
    pending = {}
    expected = []
    armed = 0
    tag = 0x0700
    for number in range(28):
        bg2, a, g, qm = sizes[int(rng.integers(len(sizes)))]
        desc = command(tag + number, a, g, bg2=bg2, Qm=qm, rv=int(rng.integers(4)), max_iter=int(rng.integers(3, 9)))
        _, soft = transmit(desc, rng, sigma=float(rng.uniform(6.0, 14.0)))
        harq = None
        if rng.random() < 0.8:
            process = processes[int(rng.integers(len(processes)))]
            held = state[process]
            desc.update(harq_en=1, harq_addr=process)
            if held is FRESH:
                held = ((bg2, a), env.harq_buffer(process, derive(desc)["NCB"]))
                reuse = rng.random() < 0.7
            else:
                reuse = held is not None and held[0] == (bg2, a) and rng.random() < 0.7
            desc["new_data"] = int(not reuse)
            if reuse:
                harq = {0: held[1]}

        # Arm one error on a random beat of the fetch or the write-back
        error = None
        if desc["harq_en"] and rng.random() < 0.4:
            # Let earlier commands on this process finish, so that only this command meets the error
            if desc["harq_addr"] in pending:
                await env.sink.wait_for(pending[desc["harq_addr"]] + 1, 200_000)
                await env.quiesce(50)
            is_write = bool(desc["new_data"]) or rng.random() < 0.5
            low = desc["harq_addr"] + int(rng.integers(derive(desc)["NCB"]))
            resp = int(rng.choice((SLVERR, DECERR)))
            env.memory.add_error(low, low + 1, resp, reads=not is_write, writes=is_write, count=1, per_beat=True)
            error = (job.PH_HARQ_WR if is_write else job.PH_HARQ_RD, resp)
            armed += 1
        if error is None:
            want = expect_decode(desc, soft, harq)
            if desc["harq_en"]:
                state[desc["harq_addr"]] = ((bg2, a), want["harq"][0])
                checked.append(env.harq.track(desc, want))
        else:
            want = expect_dma_error(desc, soft, *error, harq)
            state[desc["harq_addr"]] = None
            env.harq.track(desc)
        expected.append(want)
        if desc["harq_en"]:
            pending[desc["harq_addr"]] = len(expected) - 1
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        dut._log.info("tag %d: BG%d A %d G %d, HARQ %s%s", desc["tag"], 2 if bg2 else 1, a, g,
                      f"at {desc['harq_addr']:#x} new_data {desc['new_data']}" if desc["harq_en"] else "off",
                      f", error phase {error[0]} resp {error[1]}" if error else "")

        # Let the stream drain now and then so that the FIFO depth varies
        if rng.random() < 0.2:
            await env.sink.wait_for(len(expected), 200_000)
    problems = await finish(env, expected, checked)
    for problem in problems:
        env.log.error(problem)
    dut._log.info("random HARQ errors: %d commands, %d errors armed", len(expected), armed)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
