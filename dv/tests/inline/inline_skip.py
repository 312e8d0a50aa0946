"""Inline layer-skipping tests"""
import numpy as np

import cocotb

from nrv_model import job
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import LANES, command, command_word, expect_decode, transmit
from tb.top_jobs import coded_length, sizes_at

REG_STAT_CBS = 0x024
REG_STAT_SKIPPED = 0x034
REG_STAT_LEFT_OUT = 0x038


def model_block(desc, soft, skip_thr):
    result = job.decode_job(dict(desc, skip_thr=skip_thr), np.frombuffer(bytes(soft), dtype=np.uint8), lanes=LANES)
    return result["blocks"][0]


def skip_command(rng, tag, bg2, zc, skip_thr, other, attempts=60, **fields):
    """A single-block command whose model result at skip_thr differs from the one at the other threshold.

    The skip count must differ, and with early termination on the iterations as well.
    """
    sizes = sizes_at(bg2, zc, LANES)
    for _ in range(attempts):
        a = int(sizes[int(rng.integers(len(sizes)))])
        desc = command(tag, a, coded_length(a, float(rng.uniform(0.35, 0.75))), bg2=bg2, skip_thr=skip_thr, **fields)
        _, soft = transmit(desc, rng, 24.0, float(rng.uniform(6.0, 16.0)))
        mine, theirs = model_block(desc, soft, skip_thr), model_block(desc, soft, other)
        if mine["skipped_layers"] and mine["skipped_layers"] != theirs["skipped_layers"] and \
                (not desc["et_en"] or mine["iterations"] != theirs["iterations"]):
            return desc, soft
    raise AssertionError(f"tag {tag}: no command in {attempts} tries whose skip count depends on skip_thr")


@cocotb.test()
async def skip_counts(dut):
    """skip_thr in CMD_WORD5: two commands decode as the model gives, and STAT_SKIPPED sums their skipped layers."""
    env = InlineEnv(dut, seed=51)
    start_watchdog(env.clk, 60000, "skip_counts")
    rng = np.random.default_rng(51)
    await env.start(LANES)

    # Take threshold 31 against the 15 that a four-bit field would hold, and 1 with early termination against 0
    plans = ((1, 64, 31, 15, dict(et_en=0, max_iter=8)), (0, 64, 1, 0, dict(et_en=1, max_iter=8)))
    expected, streams = [], []
    for number, (bg2, zc, skip_thr, other, fields) in enumerate(plans):
        desc, soft = skip_command(rng, 0x0500 + number, bg2, zc, skip_thr, other, **fields)
        want = expect_decode(desc, soft)
        expected.append(want)
        streams.append((desc, soft))
        block = want["blocks"][0]
        dut._log.info("tag %d: BG%d Zc %d skip_thr %d et_en %d, model %d iterations and %d skipped layers",
                      desc["tag"], bg2 + 1, want["tbp"]["ZC"], skip_thr, desc["et_en"], block["iterations"],
                      block["skipped_layers"])

    # Push both commands and stream their TBs
    for desc, soft in streams:
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
    problems = []
    try:
        await env.check(expected)
    except AssertionError as error:
        problems.append(str(error))

    # Compare the counters with the model, also after a wrong output
    blocks = await env.axil.read(REG_STAT_CBS)
    skipped = await env.axil.read(REG_STAT_SKIPPED)
    left_out = await env.axil.read(REG_STAT_LEFT_OUT)
    want = sum(entry["blocks"][0]["skipped_layers"] for entry in expected)
    dut._log.info("STAT_CBS %d, STAT_SKIPPED %d (model %d), STAT_LEFT_OUT %d", blocks, skipped, want, left_out)
    if blocks != len(plans):
        problems.append(f"STAT_CBS reads {blocks} after {len(plans)} code blocks")
    if skipped != want:
        problems.append(f"STAT_SKIPPED reads {skipped}, the model skips {want} layer processings")
    assert not problems, "; ".join(problems)
