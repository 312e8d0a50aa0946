"""Stand-ins for rate recovery, the combiner, both decoder cores and the DMA clients."""
import random
import sys
from collections import deque
from pathlib import Path

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from nrv_model import job as model_job  # noqa: E402
from nrv_model import params, segment  # noqa: E402
from nrv_model.pool import decode_tb  # noqa: E402

TAG_CB_BITS = 6
TAG_SEQ_BITS = 7
CBR_ABORTED = 1 << 6
CBR_CONVERGED = 1 << 5
LOAD_BEATS = 3
HD_BITS = 64

ST_OK, ST_PARAM_ERR, ST_DMA_RD_ERR, ST_DMA_WR_ERR, ST_ABORTED = 0, 1, 2, 3, 4
PH_SOFT_RD, PH_HARQ_RD, PH_HARQ_WR, PH_OUT_WR = 2, 3, 4, 6
SLVERR, DECERR = 2, 3


def make_tag(ring, seq, cb):
    return (ring << (TAG_SEQ_BITS + TAG_CB_BITS)) | ((seq & 0x7F) << TAG_CB_BITS) | cb


def split_tag(tag):
    return tag >> 13, (tag >> 6) & 0x7F, tag & 0x3F


def dispatch_rule(hints, bg2, zc):
    """(core, half) for a code block: a free input buffer, then a matching or idle stream, then a free slot,
    then core 0 before core 1 and half A before half B."""
    best = None
    for core in (0, 1):
        for half in (0, 1):
            report = hints[core]
            if not report["load_free"][half]:
                continue
            match = bool(report["idle"]) or (report["bg2"] == bg2 and report["zc"] == zc)
            rank = (match, bool(report["hd_free"][half]))
            if best is None or rank > best[0]:
                best = (rank, (core, half))
    return None if best is None else best[1]


def bits_to_word(bits):
    """Pack up to 64 bits into a hard-decision word in bit-stream order."""
    padded = np.zeros(HD_BITS, dtype=np.uint8)
    padded[:len(bits)] = bits
    return int.from_bytes(np.packbits(padded).tobytes(), "little")


class Job:
    """One decode job with the test's choices and the expected outcome."""

    def __init__(self, rng, seq, ring, index, a=None, bg2=1, max_iter=4, iter_cap=8, pool_en=0, broken=False,
                 harq_en=0, new_data=1, harq_fmt=0, tbs_lbrm=None):
        self.seq = seq
        self.ring = ring
        self.index = index
        self.a = a
        qm, nl = 2, 1
        tag = rng.randrange(1 << 16)
        self.desc = model_job.descriptor(
            tag=tag, skip_thr=tag % 32, opcode=1, bg2=bg2, A=a or 24, G=0 if broken else 2400 * 8, Qm=qm, NL=nl,
            max_iter=max_iter, iter_cap=iter_cap, pool_en=pool_en, et_en=1, harq_en=harq_en, new_data=new_data,
            shift=rng.randrange(8), offset=rng.randrange(16), in_addr=0x1000_0000 + 0x10_0000 * seq,
            out_addr=0x2000_0000 + 0x10_0000 * seq, harq_addr=0x3000_0000 + 0x10_0000 * seq,
            cookie=rng.randrange(1 << 64), harq_fmt=harq_fmt, lbrm_en=int(tbs_lbrm is not None),
            tbs_lbrm=tbs_lbrm or 0)
        self.tbp = params.derive(self.desc, ring_type=1)
        # Injected errors: AXI response codes, zero for none, and {code block: (phase, code)}
        self.read_err = 0
        self.harq_err = {}
        self.out_err = 0
        self.aborted = False
        self.hard = []
        self.need = []
        if self.tbp["ERR"]:
            return
        c, kprime = self.tbp["C"], self.tbp["KPRIME"]
        self.payload_bits = np.array([rng.randrange(2) for _ in range(a)], dtype=np.uint8)
        blocks, _ = segment.segment(self.payload_bits, self.tbp)
        for r in range(c):
            hard = blocks[r][:kprime].copy()
            if rng.random() < 0.15:
                hard[rng.randrange(kprime)] ^= 1
            self.hard.append(hard)
            roll = rng.random()
            if roll < 0.2:
                self.need.append(None)
            elif roll < 0.5:
                self.need.append(rng.randrange(max_iter + 1, iter_cap + 3))
            else:
                self.need.append(rng.randrange(1, max_iter + 1))

    def word(self):
        return model_job.pack_descriptor(self.desc)

    def block_run(self, r, extra):
        """Iterations and convergence of code block r when the pool allows extra iterations."""
        limit = self.desc["max_iter"] + extra
        need = self.need[r]
        if need is not None and need <= limit:
            return {"iterations": need, "converged": True}
        return {"iterations": limit, "converged": False}

    def expected_runs(self):
        d = self.desc
        return decode_tb(range(self.tbp["C"]), d["max_iter"], d["iter_cap"], d["pool_en"], self.block_run)

    def expected_output(self):
        payload, _, _ = segment.desegment(self.hard, self.tbp)
        return model_job.bits_to_bytes(payload)

    def expected_record(self):
        d = self.desc
        if self.tbp["ERR"]:
            return model_job._record(d, self.ring, self.index, ST_PARAM_ERR)
        runs = self.expected_runs()
        _, tb_ok, block_ok = segment.desegment(self.hard, self.tbp)
        good = [run["converged"] and ok for run, ok in zip(runs, block_ok)]
        iterations = [run["iterations"] for run in runs]
        return model_job._record(
            d, self.ring, self.index, ST_OK, tb_crc_ok=int(tb_ok), C=self.tbp["C"], fail_count=good.count(False),
            fail_map=sum(1 << r for r, g in enumerate(good) if not g), iter_sum=sum(iterations),
            iter_min=min(iterations), iter_max=max(iterations))

    def expected_status(self):
        """Status, phase and response code the spec requires when an error or abort was injected."""
        if self.aborted:
            return ST_ABORTED, 0, 0
        if self.tbp["ERR"]:
            return ST_PARAM_ERR, 0, 0
        if self.read_err:
            return ST_DMA_RD_ERR, PH_SOFT_RD, self.read_err
        if self.harq_err:
            phase, code = self.harq_err[min(self.harq_err)]
            return (ST_DMA_RD_ERR if phase == PH_HARQ_RD else ST_DMA_WR_ERR), phase, code
        if self.out_err:
            return ST_DMA_WR_ERR, PH_OUT_WR, self.out_err
        return ST_OK, 0, 0


class Env:
    """Drives every port of the dispatcher testbench around the design under test."""

    def __init__(self, dut, clk, rng, log, busy=0.3, decode_cycles=(3, 12), core_cycles=None, random_hints=False,
                 done_align=1):
        self.dut = dut
        self.clk = clk
        self.rng = rng
        self.log = log
        self.busy = busy
        self.core_cycles = core_cycles or [decode_cycles, decode_cycles]
        self.current_job = None
        self.pool_wait = 0
        self.hd_beats = 0
        self.hd_first = None
        self.hd_last = None
        self.cycle = 0
        self.jobs = {}
        self.pending_jobs = deque()
        self.commands = []
        self.cmd_queue = deque()
        self.status_queue = deque()
        self.read_requests = deque()
        self.records = []
        self.writes = []
        self.write_queue = deque()
        self.write_beats = []
        self.resp_queue = deque()
        self.abort_events = []
        self.abort_now = None
        self.core_blocks = [[], []]
        self.half_blocks = [0, 0, 0, 0]
        self.core_held = [set(), set()]
        self.core_decoding = [[], []]
        self.core_state = None
        self.routes = []
        self.random_hints = random_hints
        self.hint_streams = []
        self.done_align = done_align
        self.done_together = [0] * 5
        self.grants = []
        self.errors = []
        self.taken = set()
        self.aborted_blocks = 0
        self.abort_cycles = []
        self.order_peak = 0
        self.table_peak = 0

    def ready(self):
        return int(self.rng.random() >= self.busy)

    def clear_inputs(self):
        dut = self.dut
        for name in ("s_job_valid", "abort_valid", "m_soft_rd_req_ready", "soft_rd_err_valid", "soft_rd_resp",
                     "m_cmd_ready", "s_status_valid", "s_status_tag", "s_status_resp", "s_status_phase",
                     "s_load_valid", "s_load_params", "s_load_llr", "s_load_filler", "s_load_last",
                     "m_load0_ready", "m_load1_ready", "load0_free", "load1_free", "hd0_free", "hd1_free",
                     "core0_idle", "core1_idle", "stream0_bg2", "stream1_bg2", "stream0_zc", "stream1_zc",
                     "s_hd0_valid", "s_hd0_data", "s_hd0_last", "s_hd0_result", "s_hd0_half", "s_hd1_valid",
                     "s_hd1_data", "s_hd1_last", "s_hd1_result", "s_hd1_half", "pool_req_valid", "pool_req_tag",
                     "pool_req_iters", "done_valid", "done_tag", "done_iters", "m_out_wr_req_ready",
                     "m_out_wr_ready", "s_out_wr_resp_valid",
                     "s_out_wr_resp_code", "m_cpl_ready", "s_job_desc", "s_job_ring", "s_job_index", "abort_ring"):
            getattr(dut, name).value = 0

    # ------------------------------------------------------------------
    # Job queue and abort
    # ------------------------------------------------------------------
    def submit(self, job):
        self.jobs[job.seq] = job
        self.pending_jobs.append(job)

    async def job_driver(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(self.clk)
            if current is None and self.pending_jobs and self.rng.random() < 0.5:
                current = self.pending_jobs.popleft()
            self.current_job = current
            dut.s_job_valid.value = int(current is not None)
            if current is not None:
                dut.s_job_desc.value = current.word()
                dut.s_job_ring.value = current.ring
                dut.s_job_index.value = current.index
            await ReadOnly()
            if current is not None and dut.s_job_ready.value:
                self.taken.add(current.seq)
                self.log.info("job %d taken (ring %d, C %s)", current.seq, current.ring, current.tbp.get("C"))
                current = None

    async def abort(self, ring):
        """Pulse abort for one ring and mark every job of that ring taken and not yet raised."""
        dut = self.dut
        await RisingEdge(self.clk)
        dut.abort_valid.value = 1
        dut.abort_ring.value = ring
        self.abort_now = ring
        self.abort_cycles.append((ring, self.cycle))
        await ReadOnly()
        done = {rec["desc_index"] for rec in self.records if rec["ring"] == ring}

        # A record raised in this cycle or before keeps its status
        stage = dut.u_reassembly
        if dut.m_cpl_valid.value or stage.raise_record.value:
            done.add(int(stage.cs_index_reg.value))
        taken = set(self.taken)
        current = self.current_job
        if current is not None and dut.s_job_valid.value and dut.s_job_ready.value:
            taken.add(current.seq)
        marked = []
        for job in self.jobs.values():
            if job.ring == ring and job.index not in done and job.seq in taken:
                job.aborted = True
                job.abort_cycle = self.abort_cycles[-1][1]
                marked.append(job.seq)
        await RisingEdge(self.clk)
        dut.abort_valid.value = 0
        self.abort_now = None
        self.log.info("abort of ring %d hits jobs %s", ring, marked)
        return marked

    # ------------------------------------------------------------------
    # Soft-bit read, rate recovery and combiner
    # ------------------------------------------------------------------
    async def soft_read(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.m_soft_rd_req_ready.value = self.ready()
            await ReadOnly()
            if dut.m_soft_rd_req_valid.value and dut.m_soft_rd_req_ready.value:
                self.read_requests.append((int(dut.m_soft_rd_req_addr.value), int(dut.m_soft_rd_req_len.value)))

    async def command_sink(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.m_cmd_ready.value = self.ready()
            await ReadOnly()
            if self.abort_now is not None:
                for cmd in self.cmd_queue:
                    if cmd["ring"] == self.abort_now:
                        cmd["drop"] = 1
            if dut.m_cmd_valid.value and dut.m_cmd_ready.value:
                cbp = params.unpack_cbp(int(dut.m_cmd_cbp.value))
                ring, seq, cb = split_tag(cbp["TAG"])
                cmd = {"cbp": int(dut.m_cmd_cbp.value), "tag": cbp["TAG"], "ring": ring, "seq": seq, "cb": cb,
                       "e": int(dut.m_cmd_e.value), "last": int(dut.m_cmd_last_cb.value),
                       "harq_addr": int(dut.m_cmd_harq_addr.value), "new_data": int(dut.m_cmd_new_data.value),
                       "harq_en": int(dut.m_cmd_harq_en.value), "drop": int(dut.m_cmd_drop.value) | int(dut.m_cmd_aborted.value),
                       "tbp": int(dut.m_cmd_tbp.value), "cycle": self.cycle}
                self.commands.append(dict(cmd))
                self.cmd_queue.append(cmd)

    async def combiner(self):
        """Stream each command's code block and return its status after the first beat or after the last."""
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.soft_rd_err_valid.value = 0
            if not self.cmd_queue:
                continue
            cmd = self.cmd_queue.popleft()
            job = self.jobs[self._seq_job(cmd["seq"])]
            if cmd["last"]:
                dut.soft_rd_err_valid.value = 1
                dut.soft_rd_resp.value = job.read_err
            phase = job.harq_err.get(cmd["cb"])
            early = self.rng.random() < 0.4
            if not cmd["drop"]:
                beat = 0
                first = True
                while beat < LOAD_BEATS:
                    if not first:
                        await RisingEdge(self.clk)
                        dut.soft_rd_err_valid.value = 0
                    first = False
                    dut.s_load_valid.value = 1
                    dut.s_load_params.value = cmd["cbp"]
                    dut.s_load_llr.value = (cmd["tag"] << 16) | beat
                    dut.s_load_last.value = int(beat == LOAD_BEATS - 1)
                    await ReadOnly()
                    if dut.s_load_ready.value:
                        beat += 1
                        # Like the combiner, the status can pass the last beat once the first has gone
                        if beat == 1 and early:
                            self.status_queue.append((self.rng.randrange(0, 4), cmd["tag"], phase))
                await RisingEdge(self.clk)
                dut.s_load_valid.value = 0
                dut.soft_rd_err_valid.value = 0
            if cmd["drop"] or not early:
                self.status_queue.append((self.rng.randrange(0, 12), cmd["tag"], phase))

    def _seq_job(self, seq):
        for key in sorted(self.jobs, reverse=True):
            if key % 128 == seq:
                return key
        raise KeyError(seq)

    async def status_driver(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.s_status_valid.value = 0
            if not self.status_queue:
                continue
            delay, tag, phase = self.status_queue.popleft()
            for _ in range(delay):
                await RisingEdge(self.clk)
            dut.s_status_valid.value = 1
            dut.s_status_tag.value = tag
            dut.s_status_resp.value = phase[1] if phase else 0
            dut.s_status_phase.value = phase[0] if phase else 0
            await ReadOnly()
            assert dut.s_status_ready.value, "status port must always accept"

    # ------------------------------------------------------------------
    # Decoder cores, two halves each
    # ------------------------------------------------------------------
    def _new_core(self):
        return {"halves": [{"loading": None, "buffered": None, "decoding": None, "finished": 0, "late": []}
                           for _ in range(2)],
                "order": deque(), "out_beat": 0, "port_half": 0, "routed": False, "presented": False,
                "stream": (0, 0)}

    def _hints(self, core):
        """What a core reports to the dispatcher: per half a free input buffer and a free slot, idle, stream."""
        load_free = [int(half["loading"] is None and half["buffered"] is None) for half in core["halves"]]
        hd_free = [int(half["finished"] + (half["decoding"] is not None) < 2) for half in core["halves"]]
        idle = int(not core["order"] and all(half["loading"] is None for half in core["halves"]))
        bg2, zc = core["stream"]
        if self.random_hints:
            hd_free = [self.rng.randrange(2) for _ in range(2)]
            idle = int(self.rng.random() < 0.2)
            bg2, zc = self.rng.choice(self.hint_streams) if self.hint_streams else (bg2, zc)
        return {"load_free": load_free, "hd_free": hd_free, "idle": idle, "bg2": bg2, "zc": zc}

    def _iterate(self, core_index, core, half_index):
        """Advance the half's code block by one cycle of decoding."""
        half = core["halves"][half_index]
        if half["decoding"] is None and half["buffered"] is not None and half["finished"] < 2:
            half["decoding"] = half["buffered"]
            half["buffered"] = None
            half["decoding"].update(iters=0, timer=self.rng.randrange(*self.core_cycles[core_index]), wait=False,
                                    asked=False)
        block = half["decoding"]
        if block is None or block["asked"]:
            return
        if block.get("abort"):
            block["timer"] = 0
        block["timer"] -= 1
        if block["timer"] > 0:
            return
        if not block.get("abort"):
            block["iters"] += 1
        need = block["need"]
        if block.get("abort"):
            self._finish(half, aborted=True)
        elif need is not None and block["iters"] >= need:
            self._finish(half, converged=True)
        elif block["iters"] >= block["max_iter"] and not block["pool_en"]:
            self._finish(half)
        elif block["iters"] >= block["max_iter"]:
            block["asked"] = True
        else:
            block["timer"] = self.rng.randrange(*self.core_cycles[core_index])

    async def cores(self):
        """Both stand-in cores: loads into the named half, decoding per half, output in load order."""
        dut = self.dut
        cores = [self._new_core(), self._new_core()]
        self.core_state = cores
        cycle = 0
        hint_log = {}
        while True:
            await RisingEdge(self.clk)
            cycle += 1
            req_valid = req_tag = req_iters = done_valid = done_tag = done_iters = 0
            for c, core in enumerate(cores):
                for h, half in enumerate(core["halves"]):
                    requester = 2 * c + h
                    if half["late"] and cycle % self.done_align == 0:
                        tag, iters = half["late"].pop(0)
                        done_valid |= 1 << requester
                        done_tag |= tag << (16 * requester)
                        done_iters |= iters << (5 * requester)
                    self._iterate(c, core, h)
                    block = half["decoding"]
                    if block is not None and block["asked"]:
                        req_tag |= block["tag"] << (16 * requester)
                        req_iters |= block["iters"] << (5 * requester)
                        if not block["wait"]:
                            req_valid |= 1 << requester
                self.core_decoding[c] = [(half["decoding"]["ring"], half["decoding"]["seq"], half["decoding"]["cb"])
                                         for half in core["halves"] if half["decoding"] is not None]

                # Hard decisions of the oldest loaded block, once it has finished
                head = core["order"][0] if core["order"] else None
                hd_valid = getattr(dut, f"s_hd{c}_valid")
                core["presented"] = head is not None and "beats" in head
                if core["presented"]:
                    hd_valid.value = 1
                    getattr(dut, f"s_hd{c}_data").value = head["beats"][core["out_beat"]]
                    getattr(dut, f"s_hd{c}_last").value = int(core["out_beat"] == len(head["beats"]) - 1)
                    getattr(dut, f"s_hd{c}_result").value = head["result"]
                    getattr(dut, f"s_hd{c}_half").value = head["half"]
                else:
                    hd_valid.value = 0

                # Load port: ready follows the half the port named last
                hints = self._hints(core)
                hint_log[(c, cycle)] = hints
                target = core["halves"][core["port_half"]]
                accept = target["loading"] is not None or target["buffered"] is None
                getattr(dut, f"m_load{c}_ready").value = int(accept) * self.ready()
                getattr(dut, f"load{c}_free").value = hints["load_free"][0] | hints["load_free"][1] << 1
                getattr(dut, f"hd{c}_free").value = hints["hd_free"][0] | hints["hd_free"][1] << 1
                getattr(dut, f"core{c}_idle").value = hints["idle"]
                getattr(dut, f"stream{c}_bg2").value = hints["bg2"]
                getattr(dut, f"stream{c}_zc").value = hints["zc"]
            self.done_together[bin(done_valid).count("1")] += 1
            hint_log.pop((0, cycle - 4), None)
            hint_log.pop((1, cycle - 4), None)
            dut.pool_req_valid.value = req_valid
            dut.pool_req_tag.value = req_tag
            dut.pool_req_iters.value = req_iters
            dut.done_valid.value = done_valid
            dut.done_tag.value = done_tag
            dut.done_iters.value = done_iters

            await ReadOnly()

            # Abort blocks of the ring
            if self.abort_now is not None:
                for core in cores:
                    for half in core["halves"]:
                        for block in (half["loading"], half["buffered"], half["decoding"]):
                            if block is not None and block["ring"] == self.abort_now:
                                block["abort"] = True

            ready_bits = int(dut.pool_req_ready.value)
            grant_valid_bits = int(dut.pool_grant_valid.value)
            grant_bits = int(dut.pool_grant.value)
            for c, core in enumerate(cores):
                self._load_port(c, core, cycle, hint_log)
                for h, half in enumerate(core["halves"]):
                    requester = 2 * c + h
                    block = half["decoding"]
                    if req_valid >> requester & 1:
                        if ready_bits >> requester & 1:
                            block["wait"] = True
                        else:
                            self.pool_wait += 1
                    if grant_valid_bits >> requester & 1:
                        assert block is not None and block["wait"], f"core {c} half {h}: grant without a request"
                        self.grants.append((block["seq"], block["cb"], block["iters"], grant_bits >> requester & 1))
                        block["wait"] = False
                        block["asked"] = False
                        if grant_bits >> requester & 1:
                            block["timer"] = self.rng.randrange(*self.core_cycles[c])
                        else:
                            self._finish(half)

                # Output beat
                head = core["order"][0] if core["order"] else None
                if core["presented"] and getattr(dut, f"s_hd{c}_ready").value:
                    self.hd_beats += 1
                    self.hd_first = self.cycle if self.hd_first is None else self.hd_first
                    self.hd_last = self.cycle
                    core["out_beat"] += 1
                    if core["out_beat"] == len(head["beats"]):
                        self.core_held[c].discard(head["key"])
                        core["halves"][head["half"]]["finished"] -= 1
                        core["order"].popleft()
                        core["out_beat"] = 0

    def _load_port(self, c, core, cycle, hint_log):
        """Take a load beat into the named half and check the half against the dispatch rule."""
        dut = self.dut
        valid = getattr(dut, f"m_load{c}_valid").value
        half_index = int(getattr(dut, f"m_load{c}_half").value)
        core["port_half"] = half_index
        if not valid:
            return
        params_word = int(getattr(dut, f"m_load{c}_params").value)
        cbp = params.unpack_cbp(params_word)
        half = core["halves"][half_index]
        if not core["routed"]:
            # The dispatcher decided in the previous cycle on what both cores reported then
            core["routed"] = True
            hints = [hint_log[(index, cycle - 1)] for index in (0, 1)]
            expected = dispatch_rule(hints, cbp["BG2"], cbp["ZC"])
            self.routes.append({"core": c, "half": half_index, "hints": hints, "bg2": cbp["BG2"], "zc": cbp["ZC"]})
            if expected != (c, half_index):
                self.errors.append(f"cycle {cycle}: block {split_tag(cbp['TAG'])} went to core {c} half {half_index}, "
                                   f"the rule picks {expected} from {hints}")
            if half["loading"] is not None or half["buffered"] is not None:
                self.errors.append(f"core {c} half {half_index}: load into a busy input buffer")
        if not getattr(dut, f"m_load{c}_ready").value:
            return
        if half["loading"] is None:
            ring, seq, cb = split_tag(cbp["TAG"])
            job = self.jobs[self._seq_job(seq)]
            self.core_blocks[c].append((job.seq, cb))
            self.half_blocks[2 * c + half_index] += 1
            self.core_held[c].add((ring, job.seq, cb))
            block = {"tag": cbp["TAG"], "ring": ring, "seq": job.seq, "cb": cb, "need": job.need[cb],
                     "max_iter": cbp["MAX_ITER"], "pool_en": cbp["POOL_EN"], "hard": job.hard[cb], "abort": False,
                     "half": half_index, "key": (ring, job.seq, cb)}
            half["loading"] = block
            core["order"].append(block)
            core["stream"] = (cbp["BG2"], cbp["ZC"])
            if self.abort_now is not None and ring == self.abort_now:
                block["abort"] = True
            if cbp["KPRIME"] != job.tbp["KPRIME"]:
                self.errors.append(f"core {c}: K' {cbp['KPRIME']} for job {job.seq}")
        if getattr(dut, f"m_load{c}_last").value:
            half["buffered"] = half["loading"]
            half["loading"] = None
            core["routed"] = False

    def _finish(self, half, converged=False, aborted=False):
        blk = half["decoding"]
        half["decoding"] = None
        half["finished"] += 1
        iters = blk["iters"]
        flags = (CBR_ABORTED if aborted else 0) | (CBR_CONVERGED if converged else 0)
        blk["result"] = (blk["tag"] << 7) | flags | iters
        if aborted:
            self.aborted_blocks += 1
            blk["beats"] = [0]
        else:
            hard = blk["hard"]
            blk["beats"] = [bits_to_word(hard[i:i + HD_BITS]) for i in range(0, len(hard), HD_BITS)]
        half["late"].append((blk["tag"], iters))

    # ------------------------------------------------------------------
    # Output writes and completion records
    # ------------------------------------------------------------------
    async def out_writer(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(self.clk)
            dut.m_out_wr_req_ready.value = self.ready()
            dut.m_out_wr_ready.value = self.ready()
            await ReadOnly()
            if dut.m_out_wr_req_valid.value and dut.m_out_wr_req_ready.value:
                self.write_queue.append({"addr": int(dut.m_out_wr_req_addr.value),
                                         "len": int(dut.m_out_wr_req_len.value), "data": b""})
            if dut.m_out_wr_valid.value and dut.m_out_wr_ready.value:
                if current is None:
                    assert self.write_queue, "write data before its request"
                    current = self.write_queue.popleft()
                current["data"] += int(dut.m_out_wr_data.value).to_bytes(64, "little")
                beats = len(current["data"]) // 64
                expected_beats = -(-current["len"] // 64)
                if dut.m_out_wr_last.value:
                    assert beats == expected_beats, f"last after {beats} beats, expected {expected_beats}"
                    current["data"] = current["data"][:current["len"]]
                    self.writes.append(current)
                    self.resp_queue.append(current)
                    current = None
                else:
                    assert beats < expected_beats, "missing last"

    async def out_response(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.s_out_wr_resp_valid.value = 0
            if not self.resp_queue:
                continue
            write = self.resp_queue.popleft()
            for _ in range(self.rng.randrange(1, 20)):
                await RisingEdge(self.clk)
            seq = (write["addr"] - 0x2000_0000) // 0x10_0000
            dut.s_out_wr_resp_valid.value = 1
            dut.s_out_wr_resp_code.value = self.jobs[seq].out_err
            await ReadOnly()
            while not dut.s_out_wr_resp_ready.value:
                await RisingEdge(self.clk)
                await ReadOnly()

    async def cpl_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clk)
            dut.m_cpl_ready.value = self.ready()
            await ReadOnly()
            if dut.m_cpl_valid.value and dut.m_cpl_ready.value:
                rec = model_job.unpack_record(int(dut.m_cpl_record.value))
                self.records.append(rec)
                self.log.info("record %d: ring %d index %d status %d C %d fail %d iters %d..%d",
                              len(self.records), rec["ring"], rec["desc_index"], rec["status"], rec["C"],
                              rec["fail_count"], rec["iter_min"], rec["iter_max"])

    async def count_cycles(self):
        """Count cycles and keep the highest order-FIFO and job-table levels seen."""
        dispatch = self.dut.u_dispatch
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            await ReadOnly()
            self.order_peak = max(self.order_peak, int(dispatch.order_level.value))
            self.table_peak = max(self.table_peak, int(dispatch.tab_count.value))

    def start(self, cocotb):
        self.tasks = []
        for coro in (self.job_driver(), self.soft_read(), self.command_sink(), self.combiner(),
                     self.status_driver(), self.cores(), self.out_writer(), self.out_response(),
                     self.cpl_monitor(), self.count_cycles()):
            self.tasks.append(cocotb.start_soon(coro))
