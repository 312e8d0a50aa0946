"""Inline top HARQ buffer formats"""
import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

from nrv_model import harq as model_harq
from nrv_model import job
from tb import inline_stim
from tb.axi_mem import DECERR, SLVERR
from tb.clock import start_watchdog
from tb.inline_env import REG_CAPS, REG_CMD_PUSH, REG_CMD_WORD, InlineEnv
from tb.inline_stim import (PH_HARQ_RD, ST_BAD_WITHOUT_TB, ST_PARAM_ERR, command, command_word, compare, derive,
                            either, expect_decode, expect_dma_error, expect_empty, expect_failed, harq_bytes,
                            harq_stride, transmit)

FMT_8, FMT_5, FMT_4 = model_harq.FMT_8, model_harq.FMT_5, model_harq.FMT_4
FORMATS = (FMT_8, FMT_5, FMT_4)
REG_CMD_CTRL = 0x448
CMD_ABORT = 1 << 0
ST_ABORTED = 4
NO_DECODE = {"tb_crc_ok": 0, "phase": 0, "iter_min": 0, "iter_max": 0}

# Channel and decoder settings at which a TB needs two to four transmissions
AMPLITUDE = 12.0
SIGMA = 16.0
DECODE = {"shift": 1, "offset": 2, "max_iter": 6}

# BG1 at Zc 64 with 72 filler bits and Ncb limited to 3277, so 5-bit buffers end one bit into beat 32 and
# redundancy version 3 wraps
LIMITED = {"A": 1320, "G": 2800, "bg2": 0, "Qm": 2, "lbrm_en": 1, "tbs_lbrm": 2185}
# BG2 at Zc 64 with 64 filler bits and the full Ncb of 3200
SMALL_BG2 = {"A": 560, "G": 1800, "bg2": 1, "Qm": 4}
# Two code blocks of BG1 and three of BG2, each with filler bits, for the 384-lane build
WIDE_BG1 = {"A": 8456, "G": 12000, "bg2": 0, "Qm": 4}
WIDE_BG2 = {"A": 7704, "G": 15000, "bg2": 1, "Qm": 6}

# Each process gets its own 64 KB of the memory model
PROCESS_SPACE = 0x10000
RV_ORDER = (0, 2, 3, 1)


def process_sizes(lanes, count):
    """Sizes of count processes whose formats repeat every three, so that each format meets two sizes."""
    if lanes < 384:
        return [[LIMITED, SMALL_BG2][number % 2] for number in range(count)]
    return [[WIDE_BG1, WIDE_BG2, LIMITED][(number + number // 3) % 3] for number in range(count)]


class Process:
    """One HARQ process: format, size, TB and the model's stored buffers (None before the first transmission)."""

    def __init__(self, number, fmt, size):
        self.address = PROCESS_SPACE * (number + 1)
        self.fmt = fmt
        self.size = size
        self.tb = None
        self.stored = None
        self.sent = 0

    def command(self, tag, **fields):
        size = dict(self.size)
        a, g = size.pop("A"), size.pop("G")
        settings = dict(DECODE, harq_en=1, harq_fmt=self.fmt, harq_addr=self.address,
                        new_data=int(self.stored is None), rv=RV_ORDER[self.sent % 4])
        settings.update(size)
        settings.update(fields)
        return command(tag, a, g, **settings)

    def name(self):
        return f"process at {self.address:#x} ({model_harq.entry_bits(self.fmt)} bits)"


class Traffic:
    """Commands of one test with their expected outputs, pushed with their TBs and checked in order."""

    def __init__(self, env, rng, tag):
        self.env = env
        self.rng = rng
        self.tag = tag
        self.base = len(env.sink.done)
        self.expected = []
        self.checked = []
        self.pending = []

    def take_tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) & 0xFFFF
        return tag

    def transmission(self, process, **fields):
        """Plan the next transmission of a process, which must end ok and leave the model's buffers."""
        desc = process.command(self.take_tag(), **fields)
        process.tb, soft = transmit(desc, self.rng, AMPLITUDE, SIGMA, tb=process.tb)
        held = None if desc["new_data"] else process.stored
        want = expect_decode(desc, soft, held)
        process.stored = want["harq"]
        process.sent += 1
        self.add(desc, soft, want, self.env.harq.track(desc, want))
        tbp = want["tbp"]
        self.env.log.info("tag %d: %s, rv %d, new_data %d, C %d, Zc %d, F %d, Ncb %d, %d bytes a buffer, model "
                          "TB %s", desc["tag"], process.name(), desc["rv"], desc["new_data"], tbp["C"], tbp["ZC"],
                          tbp["F"], tbp["NCB"], harq_bytes(desc), "recovered" if want["payload"] == process.tb
                          else "not recovered")
        return desc

    def plain(self, size, **fields):
        """Plan a command without HARQ."""
        size = dict(size)
        a, g = size.pop("A"), size.pop("G")
        desc = command(self.take_tag(), a, g, **dict(DECODE, **size, **fields))
        _, soft = transmit(desc, self.rng, AMPLITUDE, SIGMA)
        self.add(desc, soft, expect_decode(desc, soft), self.env.harq.track(desc))
        return desc

    def add(self, desc, soft, want, entry=None):
        self.expected.append(want)
        if entry is not None and want.get("harq"):
            self.checked.append(entry)
        self.pending.append((desc, soft))

    async def push(self):
        """Push every planned command and queue its TB right behind the one before."""
        for desc, soft in self.pending:
            await self.env.push(command_word(desc))
            if soft is not None:
                self.env.source.send(desc["tag"], soft)
        self.pending = []

    async def finish(self, cycles=200_000):
        """Wait for every command and compare outputs, sidebands and HARQ buffers with the model."""
        await self.push()
        env = self.env
        try:
            await env.sink.wait_for(self.base + len(self.expected), cycles)
        except AssertionError:
            await env.report_stall()
            raise
        await env.quiesce()
        seen = env.sink.done[self.base:]
        problems = compare(self.expected, seen, env.log) + env.memory.errors + env.sink.errors + env.harq.problems
        problems += env.harq.unseen({entry["tag"] for entry in seen})
        problems += [f"tag {entry['tag']}: HARQ buffers not compared at its TLAST beat" for entry in self.checked
                     if not entry["compared"]]
        env.log.info("%d commands ended; so far %d HARQ buffer sets equal the model at their TLAST beat and the "
                     "strobes of %d write bursts stay inside the write-back bytes", len(seen), env.harq.compared,
                     env.harq.strobed)
        if self.checked and not env.harq.strobed:
            problems.append("HARQ buffers were compared, but no write burst had its strobes checked")
        for problem in problems:
            env.log.error(problem)
        assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"
        self.base = len(env.sink.done)
        self.expected = []
        self.checked = []


async def setup(dut, seed, cycles, name, **options):
    """Start the bench on the lane count that CAPS reports."""
    env = InlineEnv(dut, seed=seed, **options)
    start_watchdog(env.clk, cycles, name)
    await env.reset()
    inline_stim.LANES = await env.axil.read(REG_CAPS) & 0x1FF
    await env.start(inline_stim.LANES)
    return env, np.random.default_rng(seed)


def expect_aborted(desc):
    """An aborted command ends with one empty beat, or with its A/8 undefined bytes once its output started."""
    return either(expect_empty(desc["tag"], ST_ABORTED), expect_failed(desc["tag"], ST_ABORTED, desc["A"] // 8))


def buffer_range(desc):
    return desc["harq_addr"], desc["harq_addr"] + derive(desc)["C"] * harq_stride(desc)


async def pause_fetch(env, desc, beats, cycles=100_000):
    """Hold the read data once the given number of beats of a command's HARQ fetch have passed."""
    low, high = buffer_range(desc)
    memory = env.memory
    for _ in range(cycles):
        if memory.beats_read(low, high) >= beats:
            memory.read_paused = True
            return memory.beats_read(low, high)
        await RisingEdge(env.clk)
    raise AssertionError(f"tag {desc['tag']}: {memory.beats_read(low, high)} of {beats} fetch beats within "
                         f"{cycles} cycles")


async def pause_write_back(env, entry, beats, cycles=100_000):
    """Hold the write address and data channels once a command's write-back has passed some beats."""
    for _ in range(cycles):
        passed = sum(len(burst["data"]) for burst in entry["bursts"])
        if passed >= beats:
            env.memory.write_paused = True
            return passed
        await RisingEdge(env.clk)
    raise AssertionError(f"tag {entry['tag']}: write-back did not reach {beats} beats within {cycles} cycles")


@cocotb.test()
async def four_transmissions(dut):
    """One HARQ process in each format over redundancy versions 0, 2, 3 and 1, pushed back to back."""
    env, rng = await setup(dut, 81, 400_000, "four_transmissions")
    sizes = [WIDE_BG1, WIDE_BG2] if inline_stim.LANES >= 384 else [LIMITED]
    traffic = Traffic(env, rng, 0x2000)
    for fmt in FORMATS:
        process = Process(fmt, fmt, sizes[fmt % len(sizes)])
        for _ in RV_ORDER:
            desc = traffic.transmission(process)
            tbp = derive(desc)
            assert tbp["F"] > 0, f"tag {desc['tag']}: no filler bits in the last code block"
        await traffic.finish()
        env.log.info("%s: four transmissions equal the model", process.name())


@cocotb.test()
async def mixed_formats(dut):
    """Formats mixed across back-to-back commands, new data in each format, and harq_fmt ignored without harq_en."""
    env, rng = await setup(dut, 82, 400_000, "mixed_formats")
    sizes = process_sizes(inline_stim.LANES, 6)
    processes = [Process(number, FORMATS[number % 3], size) for number, size in enumerate(sizes)]
    traffic = Traffic(env, rng, 0x2100)

    # New data in each format, a retransmission right behind its own write-back, and commands without HARQ
    order = [1, "plain 3", 2, 0, 1, 3, 2, "plain 2", 0, 4, 5, 3, 4, 5, 1]
    for step in order:
        if isinstance(step, str):
            desc = traffic.plain(LIMITED, harq_fmt=int(step.split()[1]))
            env.log.info("tag %d: no HARQ, harq_fmt %d", desc["tag"], desc["harq_fmt"])
        else:
            traffic.transmission(processes[step])
    await traffic.finish()

    # No HARQ traffic came from the commands without harq_en, so every burst belongs to a process
    spans = [(process.address, process.address + PROCESS_SPACE) for process in processes]
    stray = [address for address, _ in env.memory.reads + env.memory.writes
             if not any(low <= address < high for low, high in spans)]
    assert not stray, f"HARQ bursts outside every process: {[hex(address) for address in stray[:4]]}"


@cocotb.test()
async def format_3(dut):
    """harq_fmt 3 with harq_en ends with a parameter error in one empty beat, moves no data and takes no soft
    bits."""
    env, rng = await setup(dut, 83, 200_000, "format_3")
    traffic = Traffic(env, rng, 0x2200)
    good = [Process(0, FMT_5, LIMITED), Process(1, FMT_4, SMALL_BG2)]
    region = (0x80000, 0x90000)
    before = bytes(env.memory.memory[region[0]:region[1]])
    reads, writes = len(env.memory.reads), len(env.memory.writes)

    # A fetch in format 3 with its TB sent, then good commands in formats 5 and 4
    for new_data in (0, 1):
        bad = good[0].command(traffic.take_tag(), harq_fmt=3, harq_addr=region[0], new_data=new_data)
        result = job.decode_job(bad, np.zeros(bad["G"], dtype=np.uint8), lanes=inline_stim.LANES)
        assert result["record"]["status"] == ST_PARAM_ERR, "the model accepts harq_fmt 3"
        traffic.add(bad, rng.integers(0, 256, bad["G"], dtype=np.uint8).tobytes(),
                    expect_empty(bad["tag"], ST_PARAM_ERR, C=0, **NO_DECODE))
        for process in good:
            traffic.transmission(process)
    await traffic.finish()
    env.log.info("harq_fmt 3 with its TB: parameter error, the TB dropped, the next commands equal the model")

    # Without a TB the bad command must leave the next TB to the command it belongs to
    for process in good:
        bad = process.command(traffic.take_tag(), harq_fmt=3, harq_addr=region[0] + 0x8000)
        traffic.add(bad, None, expect_empty(bad["tag"], ST_BAD_WITHOUT_TB, C=0, **NO_DECODE))
        traffic.transmission(process)
    await traffic.finish()
    env.log.info("harq_fmt 3 without a TB: the next TB went to its own command")

    # Nothing was read or written in the region of the bad commands
    touched = [address for address, _ in env.memory.reads[reads:] + env.memory.writes[writes:]
               if region[0] <= address < region[1]]
    assert not touched, f"HARQ bursts at {[hex(address) for address in touched[:4]]} for harq_fmt 3"
    assert bytes(env.memory.memory[region[0]:region[1]]) == before, "memory of the harq_fmt 3 commands changed"


@cocotb.test()
async def fetch_errors(dut):
    """An error on the first, a middle and the last beat of a 5-bit and a 4-bit fetch, with the last 5-bit entry
    straddling two beats; the next command on another process completes as the model says."""
    env, rng = await setup(dut, 84, 400_000, "fetch_errors")
    traffic = Traffic(env, rng, 0x2300)
    failing_number = 8
    for fmt in (FMT_5, FMT_4):
        process = Process(fmt, fmt, LIMITED)
        traffic.transmission(process)
        await traffic.finish()
        beats = model_harq.buffer_beats(derive(process.command(0))["NCB"], fmt)
        for position, beat, resp in (("first", 0, SLVERR), ("middle", beats // 2, DECERR),
                                     ("last", beats - 1, SLVERR)):
            # Fail one beat of a fetch of random bytes
            failing = Process(failing_number, fmt, LIMITED)
            failing_number += 1
            failing.stored = {}
            bad = failing.command(traffic.take_tag(), rv=2)
            length = harq_bytes(bad)
            held = {0: env.harq_buffer(bad["harq_addr"], length)}
            _, soft = transmit(bad, rng, AMPLITUDE, SIGMA)
            address = bad["harq_addr"] + 64 * beat
            env.memory.add_error(address, address + 1, resp, writes=False, count=1, per_beat=True)
            traffic.add(bad, soft, expect_dma_error(bad, soft, PH_HARQ_RD, resp, held))
            env.harq.track(bad)

            # Follow it at once with a retransmission on the good process
            desc = traffic.transmission(process)
            env.log.info("tag %d: %s on the %s of %d fetch beats, tag %d follows", bad["tag"],
                         "SLVERR" if resp == SLVERR else "DECERR", position, beats, desc["tag"])
            await traffic.finish()
    spent = [rule for rule in env.memory.error_rules if rule.hits != 1]
    assert not spent, f"{len(spent)} armed fetch errors were not answered exactly once"


@cocotb.test()
async def abort_in_transfer(dut):
    """CMD_CTRL abort during a 5-bit fetch and during a 4-bit write-back, each followed at once by a command on
    another process that must equal the model."""
    env, rng = await setup(dut, 85, 400_000, "abort_in_transfer")
    env.memory.latency = (10, 40)
    traffic = Traffic(env, rng, 0x2400)
    first, second, third = Process(0, FMT_5, LIMITED), Process(1, FMT_4, LIMITED), Process(2, FMT_5, SMALL_BG2)
    for process in (first, second, third):
        traffic.transmission(process)
    await traffic.finish()

    for phase, target, after in (("fetch", first, second), ("write-back", second, third)):
        # Start the target's retransmission and stop its transfer halfway
        desc = target.command(traffic.take_tag())
        _, soft = transmit(desc, rng, AMPLITUDE, SIGMA, tb=target.tb)
        entry = env.harq.track(desc)
        traffic.add(desc, soft, expect_aborted(desc))
        await traffic.push()
        beats = model_harq.buffer_beats(derive(desc)["NCB"], target.fmt)
        if phase == "fetch":
            passed = await pause_fetch(env, desc, beats // 2)
        else:
            passed = await pause_write_back(env, entry, beats // 2)
        target.stored = None

        # Abort, release the transfer and push the next command at once
        await env.axil.write(REG_CMD_CTRL, CMD_ABORT)
        env.memory.read_paused = False
        env.memory.write_paused = False
        following = traffic.transmission(after)
        await traffic.push()
        env.log.info("tag %d: aborted with %d of %d %s beats passed, tag %d on %s follows", desc["tag"], passed,
                     beats, phase, following["tag"], after.name())
        await traffic.finish()
        assert entry["tlast"] is not None, f"tag {desc['tag']}: TLAST of the aborted command not seen"


@cocotb.test()
async def planted_entries(dut):
    """A 5-bit or 4-bit entry with the sign set and index 0 reads as 0, and an 8-bit -128 reads as -127."""
    env, rng = await setup(dut, 86, 300_000, "planted_entries")
    traffic = Traffic(env, rng, 0x2500)
    for fmt in FORMATS:
        process = Process(fmt, fmt, LIMITED)
        traffic.transmission(process)
        await traffic.finish()

        # Plant entries all over the stored buffer, the first and the straddling last among them
        ncb = derive(process.command(0))["NCB"]
        entries = model_harq.unpack(process.stored[0], ncb, fmt)
        positions = np.concatenate([[0, ncb - 1], rng.choice(np.arange(1, ncb - 1), 62, replace=False)])
        planted = 0x80 if fmt == FMT_8 else 1 << (model_harq.entry_bits(fmt) - 1)
        entries[positions] = planted
        packed = model_harq.pack(entries, fmt)
        env.memory.memory[process.address:process.address + len(packed)] = packed
        process.stored = {0: packed}
        reads = model_harq.load(packed, ncb, fmt)[positions]
        assert set(reads.tolist()) == {-127 if fmt == FMT_8 else 0}, "the model reads the planted entries wrong"

        # Fetch them in a retransmission whose rv 3 wraps over part of them
        desc = traffic.transmission(process, rv=3)
        env.log.info("tag %d: %d entries of %#x planted in %s", desc["tag"], len(positions), planted, process.name())
        await traffic.finish()


async def first_cycle_push(env, desc):
    """Write command word 0 in the first cycle after reset, then the rest, then push."""
    word = command_word(desc)
    await env.axil.write(REG_CMD_WORD, word & 0xFFFFFFFF)
    waited = env.axil.address_wait
    for index in range(1, 16):
        await env.axil.write(REG_CMD_WORD + 4 * index, (word >> (32 * index)) & 0xFFFFFFFF)
    await env.axil.write(REG_CMD_PUSH, 1)
    return waited


@cocotb.test()
async def reset_in_transfer(dut):
    """Reset during a 5-bit fetch and during a 4-bit write-back, then a command written from the first cycle after
    reset, which completes as the model says."""
    env, rng = await setup(dut, 87, 400_000, "reset_in_transfer")
    env.memory.latency = (10, 40)
    traffic = Traffic(env, rng, 0x2600)
    processes = [Process(0, FMT_5, LIMITED), Process(1, FMT_4, LIMITED), Process(2, FMT_5, SMALL_BG2)]
    for process in processes:
        traffic.transmission(process)
    await traffic.finish()

    for phase, target, after in (("fetch", processes[0], processes[1]), ("write-back", processes[1], processes[2])):
        # Cut the target's transfer halfway by a reset
        desc = target.command(traffic.take_tag())
        _, soft = transmit(desc, rng, AMPLITUDE, SIGMA, tb=target.tb)
        entry = env.harq.track(desc)
        await env.push(command_word(desc))
        env.source.send(desc["tag"], soft)
        beats = model_harq.buffer_beats(derive(desc)["NCB"], target.fmt)
        if phase == "fetch":
            passed = await pause_fetch(env, desc, beats // 2)
        else:
            passed = await pause_write_back(env, entry, beats // 2)
        target.stored = None
        ended = len(env.sink.done)
        await env.reset()
        assert not env.memory.read_paused and not env.memory.write_paused, "memory pause survived the reset"

        # Start the next command with an access in the first cycle after reset
        traffic.base = len(env.sink.done)
        assert traffic.base == ended, f"tag {desc['tag']}: ended although reset cut its {phase}"
        following = traffic.transmission(after)
        _, following_soft = traffic.pending.pop()
        waited = await first_cycle_push(env, following)
        env.source.send(following["tag"], following_soft)
        env.log.info("tag %d: reset with %d of %d %s beats passed; tag %d word 0 presented in the first cycle "
                     "after reset, address taken after %d cycles", desc["tag"], passed, beats, phase,
                     following["tag"], waited)
        await traffic.finish()

    for problem in env.reset_errors:
        env.log.error(problem)
    assert not env.reset_errors, f"{len(env.reset_errors)} handshake outputs high in reset, first: " \
                                 f"{env.reset_errors[0]}"
