"""Lookaside top DMA error tests"""
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from nrv_model import params as model_params
from tb.axi_mem import BEAT, DECERR, SLVERR
from tb.top_env import RING_ERR_INFO, RING_ERR_SLOT, RING_TAIL, STATE_ERROR, ring_register
from tb.top_jobs import (MAY_FAIL, OP_ENCODE, PH_HARQ_RD, PH_HARQ_WR, PH_OUT_WR, PH_SOFT_RD, PH_TB_RD, ST_OK, ST_RD_ERR,
                         ST_WR_ERR)
from top_base import TopTest

DECODE_RING, SECOND_RING, ENCODE_RING = 0, 1, 4
RESPONSES = {SLVERR: "SLVERR", DECERR: "DECERR"}

CAUSE_DESC_FETCH, CAUSE_CPL_WRITE = 1, 2

# Transfer of each client: the descriptor buffer it touches, the direction and the phase it reports
CLIENTS = {
    "soft-bit read": ("in_addr", False, PH_SOFT_RD),
    "HARQ fetch": ("harq_addr", False, PH_HARQ_RD),
    "HARQ write-back": ("harq_addr", True, PH_HARQ_WR),
    "TB read": ("in_addr", False, PH_TB_RD),
    "output write": ("out_addr", True, PH_OUT_WR),
}


class ErrorTest(TopTest):
    """Shared steps of the DMA error tests."""

    watchdog_cycles = 300_000

    def connect_phase(self):
        self.env.predictor.lowest = -128

    def inject(self, item, client, resp, per_beat=False, skip=0, last=False):
        """Make one transfer of a job's client fail, on its last burst when last is set."""
        field, is_write, _ = CLIENTS[client]
        low = item.desc[field]
        if field == "in_addr":
            high = low + len(item.data)
        elif field == "out_addr":
            high = low + item.out_length
        else:
            high = low + item.tbp["C"] * model_params.harq_stride(item.tbp["NCB"])
        if last:
            low = high - 1
        return self.env.memory.model.add_error(low, high, resp, reads=not is_write, writes=is_write, count=1,
                                               skip=skip, per_beat=per_beat, owner=item)

    def expect_failure(self, item, client, resp):
        """The job ended with the status, phase and response of the failed transfer."""
        _, is_write, phase = CLIENTS[client]
        status = ST_WR_ERR if is_write else ST_RD_ERR
        record = item.result
        seen = (record["status"], record["phase"], record["resp"])
        if seen != (status, phase, resp):
            self.env.scoreboard.fail(f"{item}: status, phase and resp {seen}, expected {(status, phase, resp)}")
        self.logger.info("%s: %s error reported as status %d phase %d resp %d", item, client, *seen)

    async def wait_state(self, ring, state, cycles=20_000):
        for _ in range(cycles // 50):
            status = await self.env.ring_status(ring)
            if status & 3 == state:
                return status
            await ClockCycles(self.clk, 50)
        raise AssertionError(f"ring {ring} never reached state {state}, STATUS {status:#x}")


class ClientErrorTest(ErrorTest):
    """One client's transfer fails with SLVERR, then with DECERR; the next job of the ring completes."""

    client = None

    async def scenario(self):
        env = self.env
        encode = self.client == "TB read"
        ring = ENCODE_RING if encode else DECODE_RING
        await env.configure_ring(ring, encode=encode)
        await env.configure_ring(SECOND_RING)
        for resp in (SLVERR, DECERR):
            if encode:
                target = self.encode_job(ring, 0, 800, 2400, name="target")
                target.allowed = MAY_FAIL
                following = self.encode_job(ring, 1, 256, 600, name="next")
            else:
                new_data = 0 if self.client == "HARQ fetch" else 1
                target = self.decode_job(ring, 0, 800, 2400, harq_en=1, new_data=new_data, name="target",
                                         allowed=MAY_FAIL)
                following = self.decode_job(ring, 1, 256, 600, harq_en=1, new_data=0, name="next")
            other = self.decode_job(SECOND_RING, 1, 400, 1200, harq_en=1, new_data=0, name="other-ring")
            error = self.inject(target, self.client, resp)
            self.logger.info("%s: %s on %s", target, RESPONSES[resp], self.client)
            await env.run_jobs([target, following, other])
            await env.settle([target, following, other])
            assert error.hits, f"the {self.client} of {target} never reached the failing address"
            self.expect_failure(target, self.client, resp)
            if following.result["status"] != ST_OK:
                env.scoreboard.fail(f"{following}: status {following.result['status']} after the failed job")
        await env.scoreboard.check_counters()


@pyuvm.test()
class SoftReadError(ClientErrorTest):
    """A soft-bit read fails."""

    client = "soft-bit read"


@pyuvm.test()
class HarqFetchErrorResponse(ClientErrorTest):
    """A HARQ fetch fails."""

    client = "HARQ fetch"


@pyuvm.test()
class HarqWriteBackError(ClientErrorTest):
    """A HARQ write-back fails."""

    client = "HARQ write-back"


@pyuvm.test()
class TbReadError(ClientErrorTest):
    """The TB read of an encode job fails."""

    client = "TB read"


@pyuvm.test()
class OutputWriteError(ClientErrorTest):
    """The decoded-TB write of a decode job fails, then the coded-bit write of an encode job."""

    client = "output write"

    async def scenario(self):
        await super().scenario()
        env = self.env
        await env.configure_ring(ENCODE_RING, encode=True)
        for resp in (SLVERR, DECERR):
            target = self.encode_job(ENCODE_RING, 0, 800, 2400, name="encode-target")
            target.allowed = MAY_FAIL
            following = self.encode_job(ENCODE_RING, 1, 256, 600, name="encode-next")
            error = self.inject(target, self.client, resp, last=True)
            await env.run_jobs([target, following])
            await env.settle([target, following])
            assert error.hits, f"the output write of {target} never reached its last byte"
            self.expect_failure(target, self.client, resp)


@pyuvm.test()
class DescriptorFetchError(ErrorTest):
    """A descriptor fetch fails: error state, ERR_SLOT and ERR_INFO, then the ring restarts at that descriptor."""

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(DECODE_RING)
        for resp in (SLVERR, DECERR):
            first = self.decode_job(DECODE_RING, 1, 256, 600, name="first")
            target = self.decode_job(DECODE_RING, 1, 256, 600, harq_en=1, new_data=0, name="target")
            following = self.decode_job(DECODE_RING, 0, 400, 1200, name="next")
            await env.run_jobs([first])
            await env.settle([first])
            slot = ring.desc_address(ring.head)
            error = env.memory.model.add_error(slot, slot + 64, resp, writes=False, count=1)
            await env.run_jobs([target, following])
            status = await self.wait_state(DECODE_RING, STATE_ERROR)
            await self.check_error_registers(status, CAUSE_DESC_FETCH, target.index, resp)
            tail = await env.registers.read(ring_register(DECODE_RING, RING_TAIL)) & 0xFFFF
            if tail != target.index:
                env.scoreboard.fail(f"TAIL {tail} after the fetch of index {target.index} failed")
            assert error.hits == 1 and not target.completed, "descriptor fetch error not seen"

            # Enable again and fetch from the failed descriptor on
            await env.enable_ring(DECODE_RING)
            await env.settle([target, following])
            for item in (target, following):
                if item.result["status"] != ST_OK:
                    env.scoreboard.fail(f"{item}: status {item.result['status']} after the restart")
            self.logger.info("descriptor fetch %s: ring restarted at index %d", RESPONSES[resp], target.index)
        await env.scoreboard.check_counters()

    async def check_error_registers(self, status, cause, index, resp):
        env = self.env
        err_slot = await env.registers.read(ring_register(DECODE_RING, RING_ERR_SLOT))
        err_info = await env.registers.read(ring_register(DECODE_RING, RING_ERR_INFO))
        seen = (status >> 8 & 0xF, err_slot & 0xFFFF, err_info & 3)
        if seen != (cause, index, resp):
            env.scoreboard.fail(f"STATUS cause, ERR_SLOT and ERR_INFO read {seen}, expected {(cause, index, resp)}")
        if DECODE_RING not in env.driver.error_irqs:
            await ClockCycles(self.clk, 200)
        if DECODE_RING not in env.driver.error_irqs:
            env.scoreboard.fail("no error interrupt for the ring")
        env.driver.error_irqs.discard(DECODE_RING)
        self.logger.info("error state: cause %d, ERR_SLOT %d, ERR_INFO %d", *seen)


@pyuvm.test()
class CompletionWriteErrorResponse(DescriptorFetchError):
    """A record write fails with the next job in flight; the held records land in order after re-enable."""

    async def scenario(self):
        env = self.env
        ring = await env.configure_ring(DECODE_RING)
        for resp in (SLVERR, DECERR):
            target = self.decode_job(DECODE_RING, 1, 256, 600, harq_en=1, new_data=0, name="target")
            following = self.decode_job(DECODE_RING, 0, 800, 2400, harq_en=1, new_data=0, name="next")
            slot = ring.cpl_address(ring.head)
            error = env.memory.model.add_error(slot, slot + 64, resp, reads=False, count=1)
            await env.run_jobs([target, following])
            status = await self.wait_state(DECODE_RING, STATE_ERROR, 60_000)
            assert error.hits == 1, "record write error not seen"
            await self.check_error_registers(status, CAUSE_CPL_WRITE, target.index, resp)
            await env.enable_ring(DECODE_RING)
            await env.settle([target, following])
            self.logger.info("completion write %s: records of index %d and %d written after re-enable",
                             RESPONSES[resp], target.index, following.index)
        await env.scoreboard.check_counters()


@pyuvm.test()
class HarqFetchErrorLastBurst(ErrorTest):
    """The last burst of a HARQ fetch fails while the next jobs of the ring share and adjoin its buffers.

    Every HARQ buffer of every job that did not fail is compared with the model at every position, and so are
    the buffers around the failed one that it must not touch.
    """

    watchdog_cycles = 400_000

    async def scenario(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        await env.configure_ring(SECOND_RING)
        cases = [(0, 1000, 3000, SLVERR), (1, 560, 1800, DECERR), (0, 1200, 4000, DECERR)]
        for bg2, a, g, resp in cases:
            await self.one_case(bg2, a, g, resp)
        await env.scoreboard.check_counters()

    async def one_case(self, bg2, a, g, resp):
        env = self.env
        probe = self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=1, name="probe")
        stride = model_params.harq_stride(probe.tbp["NCB"])
        count = probe.tbp["C"]

        # Lay out three buffer sets back to back: before, failing, after
        base = env.memory.allocate(3 * count * stride, align=4096)
        before, failing, after = (base + index * count * stride for index in range(3))
        await self.run_and_wait([self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=1, harq_addr=address,
                                                 name="seed") for address in (before, failing, after)])

        # Fail the last fetch burst, and start the next jobs on both sides and on the same buffer at once
        target = self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=0, harq_addr=failing, name="target",
                                 allowed=MAY_FAIL)
        error = self.inject(target, "HARQ fetch", resp, last=True)
        items = [target,
                 self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=0, harq_addr=after, name="after"),
                 self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=1, harq_addr=failing, name="same"),
                 self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=0, harq_addr=before, name="before"),
                 self.decode_job(SECOND_RING, bg2, a, g, harq_en=1, new_data=0, harq_addr=after + count * stride,
                                 name="other-ring")]
        await self.run_and_wait(items)
        assert error.hits, f"{target}: the last HARQ fetch burst was never read"
        self.expect_failure(target, "HARQ fetch", resp)
        last_burst = [entry for entry in env.memory.model.read_log if entry[3]]
        self.logger.info("BG%d A %d: Ncb %d, failing burst at %#x of %d beats, neighbours checked",
                         2 if bg2 else 1, a, probe.tbp["NCB"], last_burst[-1][1], last_burst[-1][2])

        # Combine once more on every good buffer, which reads back what the jobs above wrote
        await self.run_and_wait([self.decode_job(DECODE_RING, bg2, a, g, harq_en=1, new_data=0, harq_addr=address,
                                                 name="again") for address in (before, failing, after)])


@pyuvm.test()
class RandomDmaErrors(ErrorTest):
    """SLVERR and DECERR on random beats of every client, with jobs of the same and other rings in flight."""

    seed = 11
    watchdog_cycles = 600_000
    memory_latency = ((1, 60), (1, 60))
    memory_ready = 0.7
    jobs_per_ring = 12
    error_rate = 0.45

    async def scenario(self):
        env = self.env
        rings = (DECODE_RING, SECOND_RING, ENCODE_RING)
        for ring in rings:
            await env.configure_ring(ring, encode=ring == ENCODE_RING, priority=1)

        # Give each decode ring its own HARQ processes, each big enough for every size used
        self.processes = {ring: [env.memory.allocate(4 * 4224, align=64) for _ in range(3)]
                          for ring in rings if ring != ENCODE_RING}
        self.last_on_process = {}
        self.items = []
        self.injected = 0
        tasks = [cocotb.start_soon(self.ring_traffic(ring)) for ring in rings]
        for task in tasks:
            await task
        await env.settle(self.items)
        failed = [item for item in self.items if item.result["status"] != ST_OK]
        hit = sum(bool(error.hits) for error in env.memory.model.errors)
        self.logger.info("random errors: %d jobs, %d errors armed, %d hit, %d jobs failed", len(self.items),
                         self.injected, hit, len(failed))
        assert len(failed) >= 4, "too few jobs failed for the test to mean anything"
        await env.scoreboard.check_counters()

    async def ring_traffic(self, ring):
        for number in range(self.jobs_per_ring):
            item = await self.next_job(ring, number)
            self.items.append(item)
            if self.rng.random() < self.error_rate:
                self.arm(item)
            await self.env.driver.post(item)
            await ClockCycles(self.clk, self.rng.randrange(1, 300))

    async def next_job(self, ring, number):
        rng = self.rng
        bg2 = rng.random() < 0.5
        qm = rng.choice((2, 4, 6))
        a, g = self.valid_size(bg2, 200, 1200, rng.uniform(1.3, 3.0), qm)
        name = f"r{ring}-{number}"
        if ring == ENCODE_RING:
            item = self.encode_job(ring, bg2, a, g, qm=qm, rv=rng.randrange(4), name=name)
            item.allowed = MAY_FAIL
            return item
        fields = dict(qm=qm, rv=rng.randrange(4), sigma=rng.uniform(6.0, 14.0), max_iter=rng.randint(3, 8),
                      shift=rng.randrange(3), name=name, allowed=MAY_FAIL)
        if rng.random() < 0.3:
            return self.decode_job(ring, bg2, a, g, **fields)

        # Wait until the process is free, and start it over when its buffer is undefined
        process = rng.choice(self.processes[ring])
        previous = self.last_on_process.get(process)
        if previous is not None:
            await self.env.settle([previous])
        held = self.env.predictor.buffers.get(process)
        new_data = 1 if held is False or (previous is not None and previous.desc["bg2"] != bg2) else \
            int(rng.random() < 0.3)
        if previous is not None and (previous.desc["bg2"], previous.desc["A"]) != (bg2, a):
            new_data = 1
        item = self.decode_job(ring, bg2, a, g, harq_en=1, new_data=new_data, harq_addr=process, **fields)
        self.last_on_process[process] = item
        return item

    def arm(self, item):
        """Fail one random beat of one random transfer of the job."""
        rng = self.rng
        desc = item.desc
        if item.tbp["ERR"]:
            return
        if item.opcode == OP_ENCODE:
            choices = ["TB read", "output write"]
        else:
            choices = ["soft-bit read", "output write"]
            if desc["harq_en"]:
                choices += ["HARQ write-back"] + ([] if desc["new_data"] else ["HARQ fetch"])
        client = rng.choice(choices)
        field, is_write, _ = CLIENTS[client]
        if field == "in_addr":
            length = len(item.data)
        elif field == "out_addr":
            length = item.out_length
        else:
            length = item.tbp["NCB"]
        address = desc[field] + rng.randrange(length)
        resp = rng.choice((SLVERR, DECERR))
        self.env.memory.model.add_error(address, address + 1, resp, reads=not is_write, writes=is_write, count=1,
                                        per_beat=True, owner=item)
        self.injected += 1
        self.logger.info("%s: %s on the %s beat at %#x", item, RESPONSES[resp], client, address // BEAT * BEAT)
