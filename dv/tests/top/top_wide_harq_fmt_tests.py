"""Lookaside top tests of the HARQ formats at the full lane count"""
import sys
from collections import Counter
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[2]), str(Path(__file__).resolve().parents[2] / "model")]

import pyuvm

from nrv_model.harq import FMT_4, FMT_5, FMT_8, entry_bits
from tb.axi_mem import BEAT, DECERR, SLVERR
from tb.top_jobs import MAY_FAIL, PH_HARQ_RD, ST_RD_ERR, tail_pattern
from tb.top_traffic import overlaps
from top_base import TopTest

DECODE_RING = 0
BG1 = 0
RESPONSES = {SLVERR: "SLVERR", DECERR: "DECERR"}

# BG1 TB of two code blocks at Zc 384, 408 filler bits in each, on a limited buffer of 20,001 entries, so that
# the 5- and 4-bit buffers end inside a byte and rv 3 wraps onto the positions of rv 0
PROCESS_SIZE = (16008, 24000)
PROCESS_LIMIT = dict(lbrm_en=1, tbs_lbrm=26668)
PROCESS_SHAPE = {"C": 2, "ZC": 384, "F": 408, "NCB": 20001}
REDUNDANCY_VERSIONS = (0, 2, 3, 1)
PROCESS_QM = {FMT_8: 2, FMT_5: 4, FMT_4: 6}

# Single-block BG1 TB at Zc 384 on the full buffer of 25,344 entries
FETCH_SIZE = (8424, 12672)
FETCH_CASES = (("first", SLVERR), ("middle", DECERR), ("last", SLVERR))


class HarqFormatTest(TopTest):
    """Top test of one HARQ format that checks the buffers and the HARQ transfers of every job it runs."""

    harq_fmt = FMT_8

    async def start(self):
        env = self.env
        await env.configure_ring(DECODE_RING)
        self.writes = []
        env.memory.model.write_listeners.append(lambda burst, cycle: self.writes.append(burst))

    @property
    def bits(self):
        return entry_bits(self.harq_fmt)

    def mark(self):
        """Positions in the read and write logs before the next jobs start."""
        return len(self.env.memory.model.read_log), len(self.writes)

    def transfers(self, item, r, mark):
        """Beats fetched and bytes written within the stride of one buffer since the mark, with their counts."""
        low = item.harq_address(r)
        high = low + item.harq_stride
        fetched = Counter(address + BEAT * beat for _, address, beats, _ in self.env.memory.model.read_log[mark[0]:]
                          if overlaps(low, high, address, beats) for beat in range(beats))
        written = Counter()
        for burst in self.writes[mark[1]:]:
            if not overlaps(low, high, burst["addr"], burst["beats"]):
                continue
            for beat, (_, strobe) in enumerate(burst["data"]):
                base = burst["addr"] + BEAT * beat
                written.update(base + lane for lane in range(BEAT) if strobe >> lane & 1 and low <= base + lane < high)
        return fetched, written

    def check_transfers(self, item, mark, fetch):
        """Every beat of each buffer fetched once when fetch is set, and every write-back byte written once."""
        fail = self.env.scoreboard.fail
        beats = item.tbp["HARQ_BEATS"]
        for r in range(item.tbp["C"]):
            low = item.harq_address(r)
            fetched, written = self.transfers(item, r, mark)
            want = {low + BEAT * beat: 1 for beat in range(beats)} if fetch else {}
            if dict(fetched) != want:
                fail(f"{item}: buffer {r} fetched as {sum(fetched.values())} beats over {len(fetched)} addresses, "
                     f"expected {len(want)} beats once each")
            if dict(written) != {low + offset: 1 for offset in range(item.harq_bytes)}:
                fail(f"{item}: buffer {r} written as {sum(written.values())} bytes over {len(written)} addresses, "
                     f"expected bytes 0 to {item.harq_bytes - 1} once each")

    def check_buffers(self, item, expected=True):
        """Each buffer against the model, when expected, then the zero bits after its last entry and its tail."""
        fail = self.env.scoreboard.fail
        memory = self.env.memory.memory
        length, stride = item.harq_bytes, item.harq_stride
        used = item.tbp["NCB"] * self.bits % 8
        for r in range(item.tbp["C"]):
            address = item.harq_address(r)
            held = memory.read(address, stride)
            if expected:
                data = item.expected["harq"][r]
                if held[:length] != data:
                    wrong = sum(seen != want for seen, want in zip(held, data))
                    fail(f"{item}: buffer {r} differs from the model in {wrong} of {length} bytes")
                if used and held[length - 1] >> used:
                    fail(f"{item}: buffer {r} holds {held[length - 1] >> used:#x} after its last entry")
            if held[length:] != tail_pattern(address + length, stride - length):
                fail(f"{item}: bytes {length} to {stride - 1} after buffer {r} changed")
        return used and 8 - used, stride - length


class HarqProcess(HarqFormatTest):
    """One HARQ process of four transmissions (rv 0, 2, 3 and 1) of a two-block BG1 TB at Zc 384."""

    watchdog_cycles = 120_000

    async def scenario(self):
        await self.start()
        a, g = PROCESS_SIZE
        tb = self.tb_bytes(a)
        place = {}
        for number, rv in enumerate(REDUNDANCY_VERSIONS):
            item = self.decode_job(DECODE_RING, BG1, a, g, tb=tb, rv=rv, qm=PROCESS_QM[self.harq_fmt], sigma=12.0,
                                   harq_en=1, new_data=int(number == 0), harq_fmt=self.harq_fmt, name=f"rv{rv}",
                                   **PROCESS_LIMIT, **place)
            shape = {name: item.tbp[name] for name in PROCESS_SHAPE}
            assert shape == PROCESS_SHAPE, f"{item}: derived {shape}, expected {PROCESS_SHAPE}"
            place = dict(harq_addr=item.desc["harq_addr"])

            # Combine this transmission and compare the stored buffers
            mark = self.mark()
            await self.run_and_wait([item])
            self.check_transfers(item, mark, fetch=number > 0)
            zeros, tail = self.check_buffers(item)
            self.logger.info("%d-bit rv %d: k0 %d, %d iterations in all, TB CRC %d, buffers of %d bytes at stride %d "
                             "equal the model, %d zero bits after the last entry, %d bytes after it untouched",
                             self.bits, rv, item.tbp["K0"], item.result["iter_sum"], item.result["tb_crc_ok"],
                             item.harq_bytes, item.harq_stride, zeros, tail)


@pyuvm.test()
class HarqProcess8Bit(HarqProcess):
    seed = 51
    harq_fmt = FMT_8


@pyuvm.test()
class HarqProcess5Bit(HarqProcess):
    seed = 52
    harq_fmt = FMT_5


@pyuvm.test()
class HarqProcess4Bit(HarqProcess):
    seed = 53
    harq_fmt = FMT_4


class HarqFetchError(HarqFormatTest):
    """An error response on the first, a middle and the last beat of a HARQ fetch at Zc 384, each followed on the
    same ring by a job on another HARQ process, which must fetch its own beats only and store the model's buffer.
    """

    watchdog_cycles = 150_000

    def connect_phase(self):
        self.env.predictor.lowest = -128

    async def scenario(self):
        await self.start()
        a, g = FETCH_SIZE
        for position, resp in FETCH_CASES:
            await self.one_case(a, g, position, resp)

    async def one_case(self, a, g, position, resp):
        env = self.env
        fail = env.scoreboard.fail
        target = self.decode_job(DECODE_RING, BG1, a, g, harq_en=1, new_data=0, harq_fmt=self.harq_fmt,
                                 name=f"{position}-beat", allowed=MAY_FAIL)
        beats = target.tbp["HARQ_BEATS"]
        beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[position]
        low = target.harq_address(0) + BEAT * beat
        error = env.memory.model.add_error(low, low + BEAT, resp, writes=False, count=1, per_beat=True, owner=target)
        following = self.decode_job(DECODE_RING, BG1, a, g, harq_en=1, new_data=0, harq_fmt=self.harq_fmt,
                                    name=f"after-{position}")
        assert target.tbp["ZC"] == 384 and target.tbp["C"] == 1, f"{target}: derived {target.tbp}"

        # Run both jobs back to back on the ring
        mark = self.mark()
        await self.run_and_wait([target, following])
        if error.hits != 1:
            fail(f"{target}: the error range on beat {beat} was met {error.hits} times")
        seen = tuple(target.result[name] for name in ("status", "phase", "resp"))
        if seen != (ST_RD_ERR, PH_HARQ_RD, resp):
            fail(f"{target}: status, phase and resp {seen}, expected {(ST_RD_ERR, PH_HARQ_RD, resp)}")

        # The failed block still takes its whole fetch and writes back its whole buffer, undefined within its bytes
        self.check_transfers(target, mark, fetch=True)
        self.check_buffers(target, expected=False)
        self.check_transfers(following, mark, fetch=True)
        self.check_buffers(following)
        if following.result["status"] != 0:
            fail(f"{following}: status {following.result['status']} after the failed fetch")
        self.logger.info("%d-bit fetch of %d beats, %s on beat %d: reported as status %d phase %d resp %d, whole "
                         "fetch and write-back, next job on the ring equal to the model", self.bits, beats,
                         RESPONSES[resp], beat, *seen)


@pyuvm.test()
class HarqFetchError5Bit(HarqFetchError):
    seed = 54
    harq_fmt = FMT_5


@pyuvm.test()
class HarqFetchError4Bit(HarqFetchError):
    seed = 55
    harq_fmt = FMT_4
