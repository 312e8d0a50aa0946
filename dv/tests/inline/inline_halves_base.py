"""Inline lane-half test helpers"""
from tb.inline_stim import (PH_HARQ_RD, command_word, derive, either, expect_decode, expect_dma_error, expect_empty,
                            expect_failed, harq_stride, transmit)

HARQ_BASE = 0x40000
REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
ST_ABORTED = 4


class HarqSpace:
    """Consecutive HARQ buffers of the memory model, one set per command."""

    def __init__(self, base=HARQ_BASE):
        self.next = base

    def place(self, desc):
        desc["harq_addr"] = self.next
        self.next += derive(desc)["C"] * harq_stride(desc)

    @staticmethod
    def held(env, desc):
        """The buffers a retransmission fetches, as the memory holds them now."""
        tbp = derive(desc)
        return {r: env.harq_buffer(desc["harq_addr"] + r * harq_stride(desc), tbp["NCB"]) for r in range(tbp["C"])}


def expect_aborted(desc):
    """An aborted command ends with one empty beat, or with its A/8 undefined bytes once its output started."""
    return either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8))


async def run_commands(env, descs, rng, space, fetch_errors=None, base=0):
    """Push every command and send its TB, then compare outputs, sidebands and HARQ buffers with the model.

    fetch_errors maps the index of a command to the response its first HARQ fetch burst gets.
    """
    fetch_errors = fetch_errors or {}
    expected, checked = [], []
    for index, desc in enumerate(descs):
        harq = None
        if desc["harq_en"]:
            space.place(desc)
            harq = None if desc["new_data"] else HarqSpace.held(env, desc)
        _, soft = transmit(desc, rng, sigma=float(rng.uniform(6.0, 12.0)))
        tbp = derive(desc)
        if index in fetch_errors:
            low = desc["harq_addr"]
            env.memory.add_error(low, low + tbp["NCB"], fetch_errors[index], writes=False, count=1)
            want = expect_dma_error(desc, soft, PH_HARQ_RD, fetch_errors[index], harq)
            env.harq.track(desc)
        else:
            want = expect_decode(desc, soft, harq)
            entry = env.harq.track(desc, want)
            if entry is not None:
                checked.append(entry)
        expected.append(want)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        env.log.info("tag %d: BG%d Zc %d K' %d, max_iter %d, et_en %d, shift %d, offset %d, HARQ %s%s", desc["tag"],
                     2 if desc["bg2"] else 1, tbp["ZC"], tbp["KPRIME"], desc["max_iter"], desc["et_en"],
                     desc["shift"], desc["offset"],
                     f"new_data {desc['new_data']}" if desc["harq_en"] else "off",
                     f", fetch answered {fetch_errors[index]}" if index in fetch_errors else "")
    await env.check(expected, base, cycles=150_000)
    missing = [entry["tag"] for entry in checked if not entry["compared"]]
    assert not missing, f"HARQ buffers of tags {missing} not compared at their TLAST beat"
    return expected


def log_outputs(env, base=0):
    for entry in env.sink.done[base:]:
        env.log.info("tag %d: status %d, C %d, iterations %d to %d, TB CRC %d", entry["tag"], entry["status"],
                     entry["C"], entry["iter_min"], entry["iter_max"], entry["tb_crc_ok"])
