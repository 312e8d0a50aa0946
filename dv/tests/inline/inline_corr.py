"""Inline min1 correction tests"""
import random

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nrv_model import job
from tb.clock import start_watchdog
from tb.inline_env import InlineEnv
from tb.inline_stim import CHECKED_FIELDS, LANES, ST_OK, command, command_word, stream_until_decoding, transmit

REG_DEC_STATUS = 0x018
REG_DEC_CTRL = 0x01C
CTRL_RESET = 0x3
OKAY, SLVERR = 0, 2
HARQ_BASE = 0x40000
HARQ_SPACING = 0x4000

BG1_SIZES = ((1000, 1800), (480, 960), (720, 1200), (1000, 2400))
BG2_SIZES = ((560, 960), (320, 560), (200, 400), (480, 800))


def corrections(value):
    return {1: bool(value & 1), 2: bool(value >> 1 & 1)}


def setting_text(value):
    return ", ".join(f"BG{bg} {'on' if on else 'off'}" for bg, on in corrections(value).items())


def expect_with(desc, soft, value, harq=None):
    """Model output of one command decoded with the DEC_CTRL value in place."""
    result = job.decode_job(desc, np.frombuffer(bytes(soft), dtype=np.uint8), harq, lanes=LANES,
                            corrections=corrections(value))
    record = result["record"]
    assert record["status"] == ST_OK, f"tag {desc['tag']}: model status {record['status']}"
    fields = {name: record[name] for name in CHECKED_FIELDS}
    return {"tag": desc["tag"], "status": ST_OK, "payload": result["output"], "fields": fields,
            "harq": result["harq"], "tbp": result["tbp"], "desc": desc, "blocks": result["blocks"]}


def difference(want, other):
    """What a flipped bit changes at the output stream: iterations, hard decisions or CRC results."""
    kinds = []
    if any(want["fields"][name] != other["fields"][name] for name in ("iter_min", "iter_max")):
        kinds.append("iterations")
    if want["payload"] != other["payload"]:
        kinds.append("hard decisions")
    if any(want["fields"][name] != other["fields"][name] for name in ("tb_crc_ok", "fail_count")):
        kinds.append("CRC results")
    return kinds


class Correction:
    """DEC_CTRL access with BRESP, the setting in place and the commands that depend on it."""

    def __init__(self, env, seed):
        self.env = env
        self.dut = env.dut
        self.clk = env.clk
        self.log = env.log
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.setting = CTRL_RESET
        self.sensitive = {}

    async def write(self, address, data):
        """Write one register and return its BRESP."""
        dut = self.dut
        axil = self.env.axil
        assert not axil.busy, "overlapping register accesses"
        axil.busy = True
        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = address
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = data & 0xFFFFFFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        response = None
        for _ in range(2000):
            await ReadOnly()
            address_now = int(dut.s_axil_awready.value)
            data_now = int(dut.s_axil_wready.value)
            if int(dut.s_axil_bvalid.value):
                response = int(dut.s_axil_bresp.value)
            await RisingEdge(self.clk)
            if address_now:
                dut.s_axil_awvalid.value = 0
            if data_now:
                dut.s_axil_wvalid.value = 0
            if response is not None:
                break
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_bready.value = 0
        axil.busy = False
        assert response is not None, f"register write to {address:#05x} got no response"
        return response

    async def dec_idle(self):
        return await self.env.axil.read(REG_DEC_STATUS) & 1

    async def check_ctrl(self, when):
        value = await self.env.axil.read(REG_DEC_CTRL) & 0x3
        assert value == self.setting, f"{when}: DEC_CTRL reads {value:#x}, expected {self.setting:#x}"

    async def write_ctrl(self, value, resp, when):
        """Write DEC_CTRL, check the response and the value read back, and keep the model's setting in step."""
        response = await self.write(REG_DEC_CTRL, value)
        assert response == resp, f"{when}: DEC_CTRL write of {value:#x} answered {response}, expected {resp}"
        if resp == OKAY:
            self.setting = value
        await self.check_ctrl(when)
        self.log.info("%s: DEC_CTRL write of %#x answered %d, in place: %s", when, value, response,
                      setting_text(self.setting))

    async def set_while_idle(self, value, when):
        assert await self.dec_idle(), f"{when}: DEC_STATUS busy before the DEC_CTRL write"
        await self.write_ctrl(value, OKAY, when)

    def sensitive_command(self, tag, bg2, sigma=(16.0, 24.0), amplitude=24.0, attempts=40, tb=None, harq=None,
                          **fields):
        """A command and its soft bits whose output changes when the bit of its graph is flipped."""
        value = self.setting
        flipped = value ^ (2 if bg2 else 1)
        for _ in range(attempts):
            a, g = self.rng.choice(BG2_SIZES if bg2 else BG1_SIZES) if tb is None else (fields["A"], fields["G"])
            controls = dict(A=a, G=g, bg2=bg2, offset=self.rng.randint(0, 3), max_iter=self.rng.randint(4, 12),
                            shift=self.rng.choice((0, 1, 1, 2)))
            controls.update(fields)
            desc = command(tag, **controls)
            _, soft = transmit(desc, self.np_rng, amplitude, self.rng.uniform(*sigma), tb=tb)
            want = expect_with(desc, soft, value, harq)
            kinds = difference(want, expect_with(desc, soft, flipped, harq))
            if kinds:
                key = (value, 2 if bg2 else 1)
                self.sensitive[key] = self.sensitive.get(key, 0) + 1
                self.log.info("tag %d: BG%d, A %d, G %d, offset %d, %d iterations at most, the other setting "
                              "changes its %s", tag, 2 if bg2 else 1, desc["A"], desc["G"], desc["offset"],
                              desc["max_iter"], " and ".join(kinds))
                return desc, soft, want
        raise AssertionError(f"tag {tag}: no command in {attempts} tries whose result depends on the correction")

    async def run(self, commands):
        """Push and stream the commands, and compare every output and HARQ buffer with the model."""
        env = self.env
        base = len(env.sink.done)
        entries = []
        for desc, soft, want in commands:
            entries.append(env.harq.track(desc, want))
            await env.push(command_word(desc))
            env.source.send(desc["tag"], soft)
        await env.check([want for _, _, want in commands], base=base)
        for (desc, _, _), entry in zip(commands, entries):
            assert entry is None or entry["compared"], f"tag {desc['tag']}: HARQ buffers not compared"

    def check_sensitive(self, values):
        missing = [(value, bg) for value in values for bg in (1, 2) if not self.sensitive.get((value, bg))]
        assert not missing, f"no command sensitive to the correction for {missing}"


async def setup(dut, seed, name, cycles=400000):
    env = InlineEnv(dut, seed=seed)
    start_watchdog(env.clk, cycles, name)
    await env.start(LANES)
    return env, Correction(env, seed)


@cocotb.test()
async def correction_settings(dut):
    """Commands of both graphs under every DEC_CTRL setting, each written while the decode path is idle."""
    env, corr = await setup(dut, 91, "correction_settings")
    log = dut._log
    assert await corr.dec_idle(), "DEC_STATUS busy after reset"
    await corr.check_ctrl("after reset")

    tag = 0x0900
    for value in (0x3, 0x0, 0x1, 0x2):
        if value != corr.setting:
            await corr.set_while_idle(value, "idle")
        harq_addr = HARQ_BASE + value * HARQ_SPACING

        # Decode commands of both graphs, one writing a HARQ buffer
        commands = []
        for number, bg2 in enumerate((0, 1, 1, 0)):
            fields = dict(et_en=int(number != 2))
            if number == 2:
                # Run to the maximum, where only the hard decisions can show the setting, so it needs more noise
                fields.update(sigma=(20.0, 28.0))
            if number == 1:
                fields.update(harq_en=1, new_data=1, harq_addr=harq_addr, A=560, G=1800)
                tb = corr.np_rng.integers(0, 256, 560 // 8, dtype=np.uint8).tobytes()
                commands.append(corr.sensitive_command(tag, bg2, amplitude=10.0, sigma=(10.0, 16.0), tb=tb,
                                                       **fields))
                first = commands[-1][0]
            else:
                commands.append(corr.sensitive_command(tag, bg2, **fields))
            tag += 1
        await corr.run(commands)

        # Combine a second redundancy version into the buffer
        held = {0: env.harq_buffer(harq_addr, commands[1][2]["tbp"]["NCB"])}
        again = dict(A=first["A"], G=first["G"], harq_en=1, new_data=0, rv=2, harq_addr=harq_addr)
        await corr.run([corr.sensitive_command(tag, 1, amplitude=10.0, sigma=(10.0, 16.0), tb=tb, harq=held,
                                               **again)])
        tag += 1
        log.info("%s: 5 commands bit-exact, HARQ buffers equal to the model", setting_text(value))

    # Check that a reset turns the correction back on
    await env.reset()
    corr.setting = CTRL_RESET
    assert await corr.dec_idle(), "DEC_STATUS busy after a reset"
    await corr.check_ctrl("after a second reset")
    await corr.run([corr.sensitive_command(tag + n, bg2) for n, bg2 in enumerate((1, 0))])
    corr.check_sensitive((0x0, 0x1, 0x2, 0x3))
    log.info("commands sensitive to the correction, by setting and graph: %s",
             ", ".join(f"{value:#x} BG{bg} {count}" for (value, bg), count in sorted(corr.sensitive.items())))


@cocotb.test()
async def correction_write_refused(dut):
    """A DEC_CTRL write with commands queued or decoding is refused and changes no result."""
    env, corr = await setup(dut, 92, "correction_write_refused")
    log = dut._log
    await corr.set_while_idle(0x2, "before the commands")

    # Queue a command with no soft bits yet
    tag = 0x0A00
    commands = [corr.sensitive_command(tag + n, bg2, sigma=(18.0, 26.0), et_en=1, max_iter=corr.rng.randint(18, 31))
                for n, bg2 in enumerate((0, 1, 0, 1))]
    await env.push(command_word(commands[0][0]))
    assert not await corr.dec_idle(), "DEC_STATUS idle with a command queued"
    await corr.write_ctrl(0x1, SLVERR, "command queued")

    # Stream every TB and write while both cores decode
    await stream_until_decoding(env, commands)
    ended = len(env.sink.done)
    assert ended < 2, "the first commands ended before the DEC_CTRL write"
    assert not await corr.dec_idle(), "DEC_STATUS idle while commands decode"
    await corr.write_ctrl(0x1, SLVERR, "cores decoding")
    await corr.write_ctrl(0x0, SLVERR, "cores decoding")
    await env.check([want for _, _, want in commands])
    log.info("%d commands bit-exact with DEC_CTRL %#x, %d had ended at the refused writes", len(commands),
             corr.setting, ended)

    # Write once the last TLAST beat is out and decode with the new setting
    await corr.set_while_idle(0x1, "after the commands")
    await corr.run([corr.sensitive_command(tag + 4 + n, bg2) for n, bg2 in enumerate((1, 0))])
    corr.check_sensitive((0x1, 0x2))
    log.info("%s: 2 commands bit-exact", setting_text(corr.setting))
