"""Decoder core testbench"""
import random
import sys
from collections import deque
from functools import lru_cache
from pathlib import Path

import numpy as np
from scipy import sparse
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
for folder in (ROOT / "dv", ROOT / "dv" / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from nrv_model import decoder, encode, graph, params, raterecover  # noqa: E402
from tb.clock import reset, start_clock, start_watchdog  # noqa: E402

CBR_ITERS = (4, 0)
CBR_CONVERGED = 5
CBR_ABORTED = 6
CBR_TAG = (22, 7)
POST_W = 9


@lru_cache(maxsize=None)
def parity_matrix(bg, zc):
    """Parity-check matrix H of a base graph lifted by Zc, from the model's base-graph tables."""
    ils = graph.set_index(zc)
    rows, cols = [], []
    lanes = np.arange(zc)
    for row, col, values in graph.edges(bg):
        shift = values[ils] % zc
        rows.append(row * zc + lanes)
        cols.append(col * zc + (lanes + shift) % zc)
    data = np.ones(sum(len(r) for r in rows), dtype=np.uint8)
    shape = (graph.ROWS[bg] * zc, graph.COLUMNS[bg] * zc)
    return sparse.csr_matrix((data, (np.concatenate(rows), np.concatenate(cols))), shape=shape)


def field(word, span):
    msb, lsb = span
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def word_bits(word, count):
    return np.unpackbits(np.frombuffer(word.to_bytes(8, "little"), dtype=np.uint8))[:count]


def rounding_cases(rng, llr, shift, fraction):
    """Move a fraction of the LLRs onto values that round both ways at this shift and onto the 8-bit edges.

    A moved LLR keeps its sign and lands on a tie or one step inside it, 2^(shift-1) - 1 or 2^(shift-1)
    above a multiple of 2^shift. About one in eight goes to +127, -127 or -128 instead.
    """
    llr = llr.copy()
    chosen = rng.random(len(llr)) < fraction
    magnitude = np.abs(llr[chosen])
    if shift:
        magnitude = (magnitude >> shift << shift) + (1 << (shift - 1)) - rng.integers(0, 2, len(magnitude))
    llr[chosen] = np.clip(np.where(llr[chosen] < 0, -magnitude, magnitude), -127, 127)
    edges = chosen & (rng.random(len(llr)) < 0.125)
    llr[edges] = rng.choice(np.array([127, -127, -128]), np.count_nonzero(edges))
    return llr


class Block:
    """One code block: its load beats and the model's result."""

    def __init__(self, rng, bg, zc, tag, shift=2, offset=1, max_iter=8, et_en=True, noise=0.5, fillers=0,
                 ncb=None, pool_en=False, iter_cap=0, credits=0, adjust=None, channel_limit=None, ties=0.0,
                 correction=True, amplitude=6):
        self.bg, self.zc, self.tag = bg, zc, tag
        self.adjust = adjust
        self.correction = correction
        self.max_iter, self.et_en, self.shift, self.offset = max_iter, et_en, shift, offset
        self.pool_en, self.iter_cap, self.credits = pool_en, iter_cap, credits
        systematic = graph.SYSTEMATIC[bg] * zc
        self.kprime = systematic - fillers
        length = graph.COLUMNS[bg] * zc
        ncb = length - 2 * zc if ncb is None else ncb

        # Make a codeword with zero fillers
        bits = np.zeros(systematic, dtype=np.uint8)
        bits[:self.kprime] = rng.integers(0, 2, self.kprime)
        self.codeword = encode.encode(bits, bg, zc)

        # Form 8-bit combined LLRs as rate recovery would load them
        # The amplitude is in channel units after the shift (six by default), so large shifts saturate at 127.
        amplitude <<= shift
        soft = (1 - 2 * self.codeword.astype(float)) * amplitude + rng.normal(0, noise * amplitude, length)
        self.llr = np.clip(np.round(soft), -127, 127).astype(np.int64)
        if channel_limit is not None:
            # Keep every channel LLR within the limit after the shift, which rounds half away from zero
            bound = ((channel_limit + 1) << shift) - ((1 << shift) >> 1) - 1
            self.llr = np.clip(self.llr, -bound, bound)
        if ties:
            self.llr = rounding_cases(rng, self.llr, shift, ties)
        self.llr[:2 * zc] = 0
        self.llr[2 * zc + ncb:] = 0
        self.filler = np.zeros(length, dtype=bool)
        self.filler[self.kprime:systematic] = True
        self.llr[self.filler] = 127

        self.cbp = params.pack_cbp({"BG2": int(bg == 2), "ZC": zc, "ILS": graph.set_index(zc),
                                    "KPRIME": self.kprime, "MAX_ITER": max_iter, "ITER_CAP": iter_cap,
                                    "ET_EN": int(et_en), "POOL_EN": int(pool_en), "SHIFT": shift,
                                    "OFFSET": offset, "TAG": tag})
        self.beats = raterecover.load_beats(self.llr, self.filler)

        # Decode with the model
        extra = min(credits, iter_cap - max_iter) if pool_en else 0
        self.expected = decoder.decode(self.llr, self.filler, bg, zc, self.kprime, max_iter, shift, offset,
                                       et_en, extra, adjust=adjust, correction=correction)
        self.aborted = False

    def describe(self):
        table = "" if not any(self.adjust or ()) else f" table {self.adjust_text()}"
        return (f"tag {self.tag:#06x} BG{self.bg} Zc={self.zc} K'={self.kprime} shift={self.shift} "
                f"offset={self.offset} max_iter={self.max_iter} ET={int(self.et_en)}{table}"
                f"{'' if self.correction else ' no correction'}")

    def adjust_text(self):
        return "".join(f"{entry & 0xF:x}" for entry in self.adjust)


# Layer-lane events of the min1 correction, by the branch of the rule that a layer's minima take
CORRECTION_EVENTS = ("equal", "equal at 15", "gap 1 to 3", "gap 4 to 11", "gap 4 to 11 at 0", "gap 12 up",
                     "gap 3", "gap 4", "gap 11", "gap 12", "min2 at 31", "min2 at 31 with a correcting gap",
                     "off with a correcting gap")


def correction_events(block, counts=None):
    """Count, in the model's decode of a block, the layer-lane events of every branch of the min1 correction.

    The block is decoded again with a statistics hook, and the result must equal the block's expected one.
    """
    counts = dict.fromkeys(CORRECTION_EVENTS, 0) if counts is None else counts

    def observe(layer, min1, min2, offset):
        gap = min2 - min1
        below = min2 < decoder.MAG_MAX
        correcting = (gap == 0) | ((gap >= 4) & (gap <= 11))
        if not block.correction:
            counts["off with a correcting gap"] += int(np.count_nonzero(below & correcting))
            return
        equal = int(np.count_nonzero(below & (gap == 0)))
        lower = int(np.count_nonzero(below & (gap >= 4) & (gap <= 11)))
        counts["equal at 15" if offset == decoder.OFFSET_MAX else "equal"] += equal
        counts["gap 4 to 11 at 0" if offset == 0 else "gap 4 to 11"] += lower
        counts["gap 1 to 3"] += int(np.count_nonzero(below & (gap >= 1) & (gap <= 3)))
        counts["gap 12 up"] += int(np.count_nonzero(below & (gap >= 12)))
        for bound in (3, 4, 11, 12):
            counts[f"gap {bound}"] += int(np.count_nonzero(below & (gap == bound)))
        counts["min2 at 31"] += int(np.count_nonzero(~below))
        counts["min2 at 31 with a correcting gap"] += int(np.count_nonzero(~below & correcting))

    channel = decoder.quantize(block.llr, block.filler, block.shift)
    extra = min(block.credits, block.iter_cap - block.max_iter) if block.pool_en else 0
    posterior, iterations, converged = decoder.decode_batch(
        channel[None, :], block.bg, block.zc, block.max_iter, block.offset, block.et_en, extra,
        adjust=block.adjust, correction=block.correction, observe=observe)
    hard = (posterior[0] < 0).astype(np.uint8)[:block.kprime]
    assert np.array_equal(hard, block.expected["hard"]) and iterations[0] == block.expected["iterations"], \
        f"{block.describe()}: decode with the statistics hook differs from the plain decode"
    return counts


class CoreBench:
    """Drives the load port and checks every port that carries a result."""

    def __init__(self, dut, seed, name, watchdog=200000):
        self.dut = dut
        self.log = dut._log
        self.name = name
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.clk = start_clock(dut)
        start_watchdog(self.clk, watchdog, name)
        self.pending = deque()
        self.loading = None
        self.load_held = False
        self.beat = 0
        self.decoding = deque()
        self.output = deque()
        self.hd_bits = []
        self.done_count = 0
        self.hd_count = 0
        self.cycle = 0
        self.load_probability = 0.8
        self.hd_ready_probability = 0.7
        self.pool_requests = deque()
        self.pool_request_count = 0
        self.pool_delay = 0
        self.grants = {}
        self.errors = []
        self.last_load_cycle = {}
        self.decode_cycles = {}
        # Posterior writes per hard-decision slot: column -> iteration -> (shift, posterior word)
        self.slot_writes = ({}, {})
        self.parity_checked = 0
        self.tables = {1: [0] * graph.ROWS[1], 2: [0] * graph.ROWS[2]}
        self.corrections = {1: True, 2: True}
        self.correction_counts = dict.fromkeys(CORRECTION_EVENTS, 0)
        self.correction_visible = 0

    def block(self, bg, zc, **options):
        tag = options.pop("tag", self.rng.randrange(1 << 16))
        return Block(self.np_rng, bg, zc, tag, adjust=list(self.tables[bg]), correction=self.corrections[bg],
                     **options)

    def set_corrections(self, bg1=True, bg2=True):
        """Switch the min1 correction of each graph, which may change only while the core has no block."""
        assert self.idle(), f"{self.name}: min1 correction changed while blocks are outstanding"
        self.corrections = {1: bool(bg1), 2: bool(bg2)}
        self.dut.min1_corr_en.value = int(bool(bg1)) | int(bool(bg2)) << 1
        self.log.info("%s: min1 correction BG1 %s, BG2 %s", self.name, "on" if bg1 else "off",
                      "on" if bg2 else "off")

    def queue_counted(self, block):
        """Queue a block and add its min1 correction events, noting whether the correction shows at the ports."""
        correction_events(block, self.correction_counts)
        extra = min(block.credits, block.iter_cap - block.max_iter) if block.pool_en else 0
        other = decoder.decode(block.llr, block.filler, block.bg, block.zc, block.kprime, block.max_iter,
                               block.shift, block.offset, block.et_en, extra, adjust=block.adjust,
                               correction=not block.correction)
        want = block.expected
        visible = not np.array_equal(other["hard"], want["hard"]) or \
            (other["iterations"], other["converged"]) != (want["iterations"], want["converged"])
        self.correction_visible += int(visible)
        self.queue(block)

    def check_correction_reach(self):
        """Every branch of the min1 correction was taken, and the correction changed some block's result."""
        self.log.info("%s: min1 correction events %s", self.name,
                      ", ".join(f"{name} {count}" for name, count in self.correction_counts.items()))
        self.log.info("%s: %d blocks decode differently with the other correction setting", self.name,
                      self.correction_visible)
        missed = [name for name, count in self.correction_counts.items() if count == 0]
        assert not missed, f"{self.name}: no layer reached {', '.join(missed)}"
        assert self.correction_visible, f"{self.name}: no block shows the correction at the ports"

    def set_tables(self, bg1=None, bg2=None):
        """Drive new offset tables, which may change only while the core has no block."""
        assert self.idle(), f"{self.name}: offset tables changed while blocks are outstanding"
        self.tables = {1: list(bg1 or [0] * graph.ROWS[1]), 2: list(bg2 or [0] * graph.ROWS[2])}
        self.dut.offset_adj_bg1.value = decoder.table_port(self.tables[1])
        self.dut.offset_adj_bg2.value = decoder.table_port(self.tables[2])
        self.log.info("%s: offset tables BG1 %s, BG2 %s", self.name,
                      "".join(f"{e & 0xF:x}" for e in self.tables[1]), "".join(f"{e & 0xF:x}" for e in self.tables[2]))

    def random_tables(self, low=-8, high=7):
        """Random tables with at least one nonzero entry in each graph."""
        tables = {}
        for bg in (1, 2):
            while True:
                entries = [self.rng.randint(low, high) for _ in range(graph.ROWS[bg])]
                if any(entries):
                    break
            tables[bg] = entries
        return tables[1], tables[2]

    async def start(self):
        dut = self.dut
        dut.s_load_valid.value = 0
        dut.s_load_params.value = 0
        dut.s_load_llr.value = 0
        dut.s_load_filler.value = 0
        dut.s_load_last.value = 0
        dut.abort_valid.value = 0
        dut.abort_ring.value = 0
        dut.pool_req_ready.value = 1
        dut.pool_grant_valid.value = 0
        dut.pool_grant.value = 0
        dut.m_hd_ready.value = 0
        dut.offset_adj_bg1.value = 0
        dut.offset_adj_bg2.value = 0
        dut.min1_corr_en.value = 3
        await reset(self.dut, self.clk)

    def queue(self, block):
        assert block.adjust == self.tables[block.bg], f"{block.describe()} was made for other offset tables"
        assert block.correction == self.corrections[block.bg], f"{block.describe()} was made for another correction"
        self.pending.append(block)
        self.log.info("%s: queued %s, model %d iterations, converged %d", self.name, block.describe(),
                      block.expected["iterations"], block.expected["converged"])

    def fail(self, message):
        self.errors.append(message)
        self.log.error("%s: cycle %d: %s", self.name, self.cycle, message)

    def drive(self):
        dut = self.dut

        # Present the next load beat
        if self.loading is None and self.pending:
            self.loading = self.pending.popleft()
            self.beat = 0
        # Hold a beat once offered: valid may only fall after a transfer
        offer = self.loading is not None and (self.load_held or self.rng.random() < self.load_probability)
        self.load_held = offer
        dut.s_load_valid.value = int(offer)
        if self.loading is not None:
            data, mask = self.loading.beats[self.beat]
            dut.s_load_params.value = self.loading.cbp
            dut.s_load_llr.value = data
            dut.s_load_filler.value = mask
            dut.s_load_last.value = int(self.beat == len(self.loading.beats) - 1)

        # Answer pool requests after a short delay
        grant = False
        if self.pool_requests and self.pool_delay == 0:
            tag = self.pool_requests.popleft()
            left = self.grants.get(tag, 0)
            grant = left > 0
            self.grants[tag] = left - int(grant)
            dut.pool_grant_valid.value = 1
            dut.pool_grant.value = int(grant)
            self.pool_delay = self.rng.randrange(0, 4)
        else:
            dut.pool_grant_valid.value = 0
            dut.pool_grant.value = 0
            self.pool_delay = max(0, self.pool_delay - 1)

        dut.m_hd_ready.value = int(self.rng.random() < self.hd_ready_probability)
        return offer

    def watch_writes(self):
        """Record every posterior write by slot, column and iteration."""
        sched = self.dut.u_sched
        if int(sched.block_start.value):
            self.slot_writes[int(sched.start_slot.value)].clear()
        if int(sched.wb_valid.value):
            write = sched.u_write
            slot = int(write.wb_slot_reg.value)
            column = self.slot_writes[slot].setdefault(int(sched.wb_col.value), {})
            column[int(write.wb_iter_reg.value)] = (int(write.wb_vmod_reg.value),
                                                   int(self.dut.u_datapath.wb_post.value))

    def check_parity(self, block, slot, iters):
        """A block declared converged after iteration t satisfies H c = 0 for its hard decisions of t."""
        zc = block.zc
        columns = graph.COLUMNS[block.bg]
        hard = np.zeros(columns * zc, dtype=np.uint8)
        for col in range(columns):
            writes = self.slot_writes[slot].get(col, {})
            done = [it for it in writes if it <= iters]
            if not done:
                self.fail(f"{block.describe()}: column {col} never written up to iteration {iters}")
                return
            shift, word = writes[max(done)]
            # Posterior lane i holds codeword bit (i + shift) mod Zc of the column
            stored = np.array([(word >> (POST_W * lane + POST_W - 1)) & 1 for lane in range(zc)], dtype=np.uint8)
            hard[col * zc:(col + 1) * zc] = np.roll(stored, shift)
        syndrome = parity_matrix(block.bg, zc).dot(hard) % 2
        if syndrome.any():
            self.fail(f"{block.describe()}: declared converged after iteration {iters} but "
                      f"{np.count_nonzero(syndrome)} parity checks fail")
        self.parity_checked += 1

    def sample(self, offer):
        dut = self.dut
        self.watch_writes()

        # Load handshake
        if offer and int(dut.s_load_ready.value):
            self.load_held = False
            self.beat += 1
            if self.beat == len(self.loading.beats):
                self.decoding.append(self.loading)
                self.last_load_cycle[self.loading.tag] = self.cycle
                self.loading = None

        # Pool request
        if int(dut.pool_req_valid.value) and int(dut.pool_req_ready.value):
            tag = int(dut.pool_req_tag.value)
            owner = next((b for b in self.decoding if b.tag == tag), None)
            if owner is None or not owner.pool_en:
                self.fail(f"pool request for tag {tag:#06x}, which has no pool")
            else:
                self.grants.setdefault(tag, owner.credits)
            self.pool_requests.append(tag)
            self.pool_request_count += 1

        # Decode completion
        if int(dut.done_valid.value):
            self.check_done(int(dut.done_tag.value), int(dut.done_iters.value), int(dut.done_converged.value),
                            int(dut.u_sched.hd_commit_slot.value))

        # Hard-decision beat
        if int(dut.m_hd_valid.value) and int(dut.m_hd_ready.value):
            self.check_hd(int(dut.m_hd_data.value), int(dut.m_hd_last.value), int(dut.m_hd_result.value))

    def check_done(self, tag, iters, converged, slot):
        if not self.decoding:
            self.fail(f"done for tag {tag:#06x} with no block decoding")
            return
        block = self.decoding.popleft()
        self.output.append(block)
        self.done_count += 1
        self.decode_cycles[block.tag] = self.cycle - self.last_load_cycle.get(block.tag, self.cycle)
        want = block.expected
        if block.aborted:
            return
        if converged:
            self.check_parity(block, slot, iters)
        if (tag, iters, bool(converged)) != (block.tag, want["iterations"], want["converged"]):
            self.fail(f"done of {block.describe()}: saw tag {tag:#06x} iters {iters} converged {converged}, "
                      f"expected iters {want['iterations']} converged {int(want['converged'])}")

    def check_hd(self, data, last, result):
        if not self.output:
            self.fail("hard-decision beat with no finished block")
            return
        block = self.output[0]
        tag = field(result, CBR_TAG)
        aborted = (result >> CBR_ABORTED) & 1
        if tag != block.tag:
            self.fail(f"hard decisions carry tag {tag:#06x}, expected {block.tag:#06x}")
        if block.aborted:
            if not (aborted and last):
                self.fail(f"aborted {block.describe()} did not return one aborted beat")
            self.output.popleft()
            self.hd_count += 1
            return
        want = block.expected
        iters = field(result, CBR_ITERS)
        converged = (result >> CBR_CONVERGED) & 1
        if aborted or iters != want["iterations"] or converged != int(want["converged"]):
            self.fail(f"result of {block.describe()}: iters {iters} converged {converged} aborted {aborted}")
        start = 64 * len(self.hd_bits)
        count = min(64, block.kprime - start)
        self.hd_bits.append(word_bits(data, count))
        beats = -(-block.kprime // 64)
        if bool(last) != (len(self.hd_bits) == beats):
            self.fail(f"m_hd_last on beat {len(self.hd_bits)} of {beats} for {block.describe()}")
        if last or len(self.hd_bits) == beats:
            seen = np.concatenate(self.hd_bits)
            wrong = np.nonzero(seen != want["hard"])[0]
            if len(wrong):
                self.fail(f"{block.describe()}: {len(wrong)} hard decisions differ, first at bit {wrong[0]}")
            if want["converged"] and graph.syndrome(want["full_hard"], block.bg, block.zc).any():
                self.fail(f"{block.describe()}: converged block breaks a parity check")
            self.hd_bits = []
            self.output.popleft()
            self.hd_count += 1
            self.log.info("%s: block %d done, %s, %d iterations, converged %d, %d cycles after load, "
                          "%d converged blocks checked against H", self.name, self.hd_count, block.describe(),
                          want["iterations"], int(want["converged"]), self.decode_cycles.get(block.tag, 0),
                          self.parity_checked)

    def idle(self):
        return not (self.pending or self.loading or self.decoding or self.output)

    async def step(self):
        offer = self.drive()
        await ReadOnly()
        self.sample(offer)
        await RisingEdge(self.clk)
        self.cycle += 1

    async def run_until_idle(self, limit=150000):
        start = self.cycle
        while not self.idle():
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError(f"{self.name}: blocks still outstanding after {limit} cycles")
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches, first: {self.errors[0]}"

    async def abort(self, ring):
        """Abort every outstanding block whose tag carries this ring."""
        self.dut.abort_valid.value = 1
        self.dut.abort_ring.value = ring
        for block in list(self.decoding) + list(self.output):
            if block.tag >> 13 == ring:
                block.aborted = True
        await self.step()
        self.dut.abort_valid.value = 0

    async def reset_now(self, cycles=5):
        """Reset in mid-operation, check quiet outputs and forget the blocks in flight."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_load_valid.value = 0
        for _ in range(cycles):
            await RisingEdge(self.clk)
            await ReadOnly()
            for signal in ("s_load_ready", "done_valid", "m_hd_valid", "pool_req_valid"):
                if int(getattr(dut, signal).value):
                    self.fail(f"{signal} high during reset")
            self.cycle += 1
        await RisingEdge(self.clk)
        dut.rst_n.value = 1
        self.pending.clear()
        self.loading = None
        self.load_held = False
        self.decoding.clear()
        self.output.clear()
        self.pool_requests.clear()
        self.hd_bits = []
        for writes in self.slot_writes:
            writes.clear()

        # Check the release cycle accepts nothing
        await ReadOnly()
        if int(dut.s_load_ready.value):
            self.fail("s_load_ready high in the cycle that releases reset")
        await RisingEdge(self.clk)
        self.cycle += 1
