"""Inline top tests of the core lane halves with several code blocks"""
import numpy as np

import cocotb

from nrv_model import job
from tb import inline_stim
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import command_word, derive, expect_decode, harq_stride, sized_command
from tb.top_jobs import sizes_with_blocks
from inline_halves_base import CMD_ABORT, REG_CMD_CTRL, HarqSpace, expect_aborted, log_outputs, run_commands

LANES = 384
BG1, BG2 = 0, 1

# Iterations wanted of the last block of the aborted TB, which leaves its half to the command behind
LAST_BLOCK_ITERATIONS = (2, 8)


def transmit_blocks(desc, rng, sigmas, amplitude=24.0):
    """Soft bits of a random TB with a noise level of its own for each code block."""
    tb = rng.integers(0, 256, desc["A"] // 8, dtype=np.uint8).tobytes()
    coded = np.asarray(job.encode_job(dict(desc, opcode=job.OP_ENCODE), tb, lanes=LANES)["coded"], dtype=np.int64)
    noise = np.concatenate([sigma * rng.standard_normal(length) for sigma, length in zip(sigmas, derive(desc)["e"])])
    return np.clip(np.rint(amplitude * (1 - 2 * coded) + noise), -128, 127).astype(np.int8).tobytes()


def combined_blocks(env, desc):
    """Code blocks of a command whose HARQ write-back has been answered in full."""
    tbp = derive(desc)
    done = 0
    for r in range(tbp["C"]):
        low = desc["harq_addr"] + r * harq_stride(desc)
        beats = sum(count for address, count in env.memory.writes if low <= address < low + tbp["NCB"])
        done += beats >= -(-tbp["NCB"] // 64)
    return done


@cocotb.test()
async def multi_block_both_cores(dut):
    """TBs of four and five code blocks back to back, so that the blocks of one TB decode side by side in both
    halves of both cores, across a change of graph and with the iteration pool on one TB."""
    inline_stim.LANES = LANES
    env = InlineEnv(dut, seed=81, dec_ready=0.8)
    start_watchdog(env.clk, 300_000, "multi_block_both_cores")
    rng = np.random.default_rng(81)
    await env.start(LANES)
    plans = (
        (BG1, 4, dict(et_en=0, max_iter=6, harq_en=1, new_data=1)),
        (BG2, 5, dict(et_en=0, max_iter=6, Qm=4, offset=2)),
        (BG1, 4, dict(pool_en=1, max_iter=3, iter_cap=9)),
        (BG1, 4, dict(et_en=1, max_iter=8, shift=2, harq_en=1, new_data=1)),
    )
    descs = [sized_command(0x2100 + number, bg2, sizes_with_blocks(bg2, count, LANES), 0.6, rng, **fields)
             for number, (bg2, count, fields) in enumerate(plans)]
    await run_commands(env, descs, rng, HarqSpace())
    log_outputs(env)
    dut._log.info("%d TBs with %d code blocks matched the model", len(descs),
                  sum(derive(desc)["C"] for desc in descs))


@cocotb.test()
async def abort_multi_block(dut):
    """An abort while a TB of four code blocks decodes on both halves of both cores ends it and the command
    behind it aborted, and a TB of four blocks pushed after the abort decodes as the model gives."""
    inline_stim.LANES = LANES
    env = InlineEnv(dut, seed=82, dec_ready=0.8)
    start_watchdog(env.clk, 300_000, "abort_multi_block")
    rng = np.random.default_rng(82)
    await env.start(LANES)
    space = HarqSpace()
    tag = 0x2200

    # Draw a TB whose last block converges after a few iterations and whose other blocks never do
    sizes = sizes_with_blocks(BG1, 4, LANES)
    low, high = LAST_BLOCK_ITERATIONS
    for _ in range(4):
        split = sized_command(tag, BG1, sizes, 0.6, rng, et_en=1, max_iter=31, harq_en=1, new_data=1)
        soft = transmit_blocks(split, rng, (40.0, 40.0, 40.0, 11.0))
        last = expect_decode(split, soft)["blocks"][3]
        if last["converged"] and low <= last["iterations"] <= high:
            break
    else:
        raise AssertionError(f"block 3 of the aborted TB never converged in {LAST_BLOCK_ITERATIONS} iterations")
    dut._log.info("aborted TB: A %d, Zc %d, block 3 converges after %d iterations", split["A"], derive(split)["ZC"],
                  last["iterations"])
    partner = sized_command(tag + 1, BG1, [8424], 0.66, rng, et_en=0, max_iter=8, harq_en=1, new_data=1)
    for desc, stream in ((split, soft), (partner, transmit_blocks(partner, rng, (11.0,)))):
        space.place(desc)
        env.harq.track(desc)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], stream)

    # Abort once every block of both commands has been combined and the command behind has had time to join. It
    # waits for block 3 to converge.
    for _ in range(160):
        if combined_blocks(env, split) + combined_blocks(env, partner) == 5:
            break
        await env.cycles(50)
    await env.cycles(700)
    dut._log.info("abort with %d of 4 blocks and %d partner block combined, %d commands ended",
                  combined_blocks(env, split), combined_blocks(env, partner), len(env.sink.done))
    assert not env.sink.done, "a command ended before the abort"
    assert combined_blocks(env, split) + combined_blocks(env, partner) == 5, \
        "the command behind never reached a core beside the TB"
    await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
    expected = [expect_aborted(split), expect_aborted(partner)]
    await env.check(expected, cycles=60_000)
    log_outputs(env)

    # Run a TB of four blocks after the abort
    after = sized_command(tag + 2, BG1, sizes, 0.6, rng, harq_en=1, new_data=1)
    await run_commands(env, [after], rng, space, base=len(expected))
    log_outputs(env, len(expected))
    dut._log.info("TB of four blocks aborted in the cores, the TB after the abort matched the model")
