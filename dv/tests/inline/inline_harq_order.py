"""Inline top HARQ write-back ordering tests"""
import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

from nrv_model import job
from tb.axi_mem import DECERR, SLVERR
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import (LANES, command, command_word, derive, either, expect_decode, expect_dma_error,
                            expect_empty, expect_failed, harq_stride, transmit)

REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
ST_ABORTED = 4
RESPONSES = {SLVERR: "SLVERR", DECERR: "DECERR"}

HARQ_A = 0x10000
HARQ_B = 0x20000
HARQ_C = 0x30000
HARQ_D = 0x40000
HOLD = 5000


def hold_command(env, entry, cycles):
    """Hold the B responses of every write burst of one tracked command."""
    return env.memory.hold_responses(lambda burst: burst["owner"] is entry, cycles)


def first_address(entry):
    return min(burst["aw_cycle"] for burst in entry["bursts"])


def check_waited(env, entry, hold, cycles):
    """Check that the TLAST beat came after the last held B response and no earlier than the hold allows."""
    name = f"tag {entry['tag']}"
    assert entry["bursts"], f"{name}: no HARQ write burst seen"
    assert hold["bursts"] and all(burst["owner"] is entry for burst in hold["bursts"]), \
        f"{name}: the hold caught no burst of the command, or another command's"
    assert entry["tlast"] is not None, f"{name}: TLAST beat never seen"
    assert entry["tlast"] > entry["last_b"], f"{name}: TLAST at cycle {entry['tlast']}, last B at {entry['last_b']}"
    waited = entry["tlast"] - first_address(entry)
    assert waited >= cycles, f"{name}: TLAST {waited} cycles after its first write address, hold {cycles}"
    env.log.info("%s: %d write bursts, addresses taken from cycle %d, last B at cycle %d, TLAST at cycle %d",
                 name, len(entry["bursts"]), first_address(entry), entry["last_b"], entry["tlast"])


def expect_aborted(desc):
    """An aborted command ends with one empty beat, or with its A/8 undefined bytes once its output started."""
    return either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8))


@cocotb.test()
async def write_responses_held(dut):
    """The B responses of one command's HARQ write-back held for 5,000 cycles: its TLAST beat waits for the last
    of them, the buffer is right at that beat, and a retransmission pushed right behind fetches it only then."""
    env = InlineEnv(dut, seed=71)
    start_watchdog(env.clk, 120_000, "write_responses_held")
    rng = np.random.default_rng(71)
    await env.start(LANES)
    tag = 0x0900

    # Run the first transmission unheld and time it
    first = command(tag, 560, 1800, bg2=1, Qm=4, harq_en=1, new_data=1, rv=0, harq_addr=HARQ_A, max_iter=6)
    tb, soft = transmit(first, rng, 10.0, 20.0)
    want = expect_decode(first, soft)
    entry = env.harq.track(first, want)
    started = env.memory.cycle
    await env.push(command_word(first))
    env.source.send(tag, soft)
    await env.check([want])
    unheld = entry["tlast"] - started
    dut._log.info("unheld: push to TLAST %d cycles, last B %d cycles before TLAST", unheld,
                  entry["tlast"] - entry["last_b"])
    assert unheld < HOLD, f"an unheld command takes {unheld} cycles, so a hold of {HOLD} proves nothing"

    # Hold the write-back of the second transmission and queue a third and a plain command behind it
    base = len(env.sink.done)
    second = dict(first, tag=tag + 1, new_data=0, rv=2)
    _, soft = transmit(second, rng, 10.0, 20.0, tb=tb)
    expected = [expect_decode(second, soft, harq={0: want["harq"][0]})]
    held = env.harq.track(second, expected[0])
    hold = hold_command(env, held, HOLD)
    third = dict(first, tag=tag + 2, new_data=0, rv=3)
    _, third_soft = transmit(third, rng, 10.0, 20.0, tb=tb)
    expected.append(expect_decode(third, third_soft, harq={0: expected[0]["harq"][0]}))
    behind = env.harq.track(third, expected[1])
    plain = command(tag + 3, 1000, 2400, Qm=4)
    _, plain_soft = transmit(plain, rng)
    expected.append(expect_decode(plain, plain_soft))
    for desc, stream in ((second, soft), (third, third_soft), (plain, plain_soft)):
        await env.push(command_word(desc))
        env.source.send(desc["tag"], stream)
    dut._log.info("tag %d: write responses held %d cycles, tags %d and %d queued behind", tag + 1, HOLD, tag + 2,
                  tag + 3)
    await env.check(expected, base, cycles=30_000)

    # Check the wait and the buffers
    check_waited(env, held, hold, HOLD)
    assert held["compared"] and behind["compared"], "HARQ buffers not compared at the TLAST beats"
    fetches = [address for address, _ in env.memory.reads if HARQ_A <= address < HARQ_A + harq_stride(first)]
    dut._log.info("%d HARQ fetch bursts on the process, retransmission buffers equal the model at each TLAST",
                  len(fetches))


async def write_error_held(env, rng, resp, tag, address, hold_cycles):
    """One command whose write-back gets resp on one burst with every response held, then a HARQ and a plain
    command; returns the expectations and the tracked entries."""
    bad = command(tag, 1000, 2400, Qm=4, harq_en=1, new_data=1, rv=0, harq_addr=address)
    _, soft = transmit(bad, rng)
    expected = [expect_dma_error(bad, soft, job.PH_HARQ_WR, resp)]
    entry = env.harq.track(bad)
    env.memory.add_error(address, address + harq_stride(bad), resp, reads=False, writes=True, count=1)
    hold = hold_command(env, entry, hold_cycles)

    # Follow it on a buffer of its own, and with a plain command
    after = command(tag + 1, 560, 1800, bg2=1, Qm=2, harq_en=1, new_data=0, rv=1,
                    harq_addr=address + 2 * harq_stride(bad))
    _, after_soft = transmit(after, rng)
    held = env.harq_buffer(after["harq_addr"], derive(after)["NCB"])
    expected.append(expect_decode(after, after_soft, harq={0: held}))
    next_entry = env.harq.track(after, expected[1])
    plain = command(tag + 2, 800, 2400, Qm=6)
    _, plain_soft = transmit(plain, rng)
    expected.append(expect_decode(plain, plain_soft))
    for desc, stream in ((bad, soft), (after, after_soft), (plain, plain_soft)):
        await env.push(command_word(desc))
        env.source.send(desc["tag"], stream)
    env.log.info("tag %d: %s on one write-back burst, every response held %d cycles, tags %d and %d follow", tag,
                 RESPONSES[resp], hold_cycles, tag + 1, tag + 2)
    return expected, entry, hold, next_entry


@cocotb.test()
async def write_error_responses_held(dut):
    """SLVERR and then DECERR on a HARQ write-back whose responses are held for 3,000 cycles: the command ends
    after the last of them with a DMA write error in phase 4 and that response, and the next commands run."""
    env = InlineEnv(dut, seed=72)
    start_watchdog(env.clk, 150_000, "write_error_responses_held")
    rng = np.random.default_rng(72)
    await env.start(LANES)
    tag = 0x0A00
    for step, (resp, address) in enumerate(((SLVERR, HARQ_B), (DECERR, HARQ_C))):
        base = len(env.sink.done)
        expected, entry, hold, after = await write_error_held(env, rng, resp, tag + 3 * step, address, 3000)
        await env.check(expected, base, cycles=30_000)
        check_waited(env, entry, hold, 3000)
        assert entry["failed"], f"tag {entry['tag']}: the memory gave no {RESPONSES[resp]}"
        assert after["compared"], f"tag {after['tag']}: HARQ buffer not compared at its TLAST beat"


@cocotb.test()
async def abort_with_responses_held(dut):
    """CMD_CTRL abort while a command's HARQ write responses are held: that command and the one queued behind it
    end aborted, the first only after its last B response, and a command pushed after the abort runs normally."""
    env = InlineEnv(dut, seed=73)
    start_watchdog(env.clk, 120_000, "abort_with_responses_held")
    rng = np.random.default_rng(73)
    await env.start(LANES)
    tag = 0x0B00

    # Start a HARQ command with its responses held, and queue a plain one behind it
    first = command(tag, 1000, 2400, Qm=4, harq_en=1, new_data=1, harq_addr=HARQ_D)
    _, soft = transmit(first, rng)
    entry = env.harq.track(first)
    hold = hold_command(env, entry, HOLD)
    second = command(tag + 1, 560, 1800, bg2=1, Qm=4)
    _, second_soft = transmit(second, rng)
    for desc, stream in ((first, soft), (second, second_soft)):
        await env.push(command_word(desc))
        env.source.send(desc["tag"], stream)

    # Wait until the whole write-back has been addressed, then abort
    for _ in range(40_000):
        if len(entry["written"]) == entry["beats"]:
            break
        await RisingEdge(env.clk)
    assert len(entry["written"]) == entry["beats"], \
        f"write-back addressed {len(entry['written'])} of {entry['beats']} beats"
    await env.cycles(20)
    assert entry["tlast"] is None, "TLAST beat presented with the write responses still held"
    aborted_at = env.memory.cycle
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    dut._log.info("tag %d: abort written at cycle %d with %d write bursts held", tag, aborted_at,
                  sum(burst["b_cycle"] is None for burst in entry["bursts"]))
    expected = [expect_aborted(first), expect_aborted(second)]

    # Push a command after the abort
    after = command(tag + 2, 560, 1800, bg2=1, Qm=2, harq_en=1, new_data=1, harq_addr=HARQ_A)
    _, after_soft = transmit(after, rng)
    expected.append(expect_decode(after, after_soft))
    next_entry = env.harq.track(after, expected[-1])
    await env.push(command_word(after))
    env.source.send(after["tag"], after_soft)
    await env.check(expected, cycles=30_000)

    check_waited(env, entry, hold, HOLD)
    assert entry["last_b"] > aborted_at, "the held responses were given before the abort"
    assert next_entry["compared"], "HARQ buffer of the command after the abort not compared at its TLAST beat"
    dut._log.info("abort at cycle %d, last held B at cycle %d, aborted TLAST at cycle %d", aborted_at,
                  entry["last_b"], entry["tlast"])
