"""Decoder core testbench"""
import random
import sys
from collections import deque
from functools import cached_property, lru_cache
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
ITER_W = 5
TAG_W = 16
RING_SHIFT = 13
HALF_NAMES = "AB"
EDGES = {bg: len(graph.edges(bg)) for bg in (1, 2)}
SKIP_CNT_W = 11

# Cycles after the last result within which the core must show core_idle
IDLE_BOUND = 200

# Ways of choosing the half of the next load: a fixed half, in turn, at random among free halves, or as the
# dispatcher does (a free half, then one with a free hard-decision slot, then half A)
POLICIES = ("A", "B", "alternate", "random", "dispatch")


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


def ring_tag(ring, index):
    return (ring << RING_SHIFT) | index


def half_field(word, half, width):
    return (word >> (width * half)) & ((1 << width) - 1)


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


def skipped_rows(block, extra):
    """Rows that the model skips in each own iteration of a block, from its layer trace.

    The traced decode must give the plain decode's result and skip count.
    """
    rows = {}

    def trace(iteration, frames, layer, skipped, q, read, written):
        if skipped[0]:
            rows.setdefault(iteration, []).append(layer)

    channel = decoder.quantize(block.llr, block.filler, block.shift)
    posterior, iterations, _ = decoder.decode_batch(channel[None, :], block.bg, block.zc, block.max_iter,
                                                    block.offset, block.et_en, extra, adjust=block.adjust,
                                                    correction=block.correction, skip_thr=block.skip_thr,
                                                    trace=trace)
    want = block.expected
    assert np.array_equal((posterior[0] < 0).astype(np.uint8)[:block.kprime], want["hard"]) \
        and iterations[0] == want["iterations"], f"{block.describe()}: traced decode differs from the plain decode"
    assert sum(map(len, rows.values())) == want["skipped_layers"], f"{block.describe()}: traced skips differ"
    return rows


class Block:
    """One code block: its load beats and the model's result."""

    def __init__(self, rng, bg, zc, tag, shift=2, offset=1, max_iter=8, et_en=True, noise=0.5, fillers=0,
                 ncb=None, pool_en=False, iter_cap=0, credits=0, adjust=None, channel_limit=None, ties=0.0,
                 correction=True, amplitude=6, skip_thr=0, llr=None):
        self.bg, self.zc, self.tag = bg, zc, tag
        self.skip_thr = skip_thr
        self.adjust = adjust
        self.correction = correction
        self.max_iter, self.et_en, self.shift, self.offset = max_iter, et_en, shift, offset
        self.pool_en, self.iter_cap, self.credits = pool_en, iter_cap, credits
        systematic = graph.SYSTEMATIC[bg] * zc
        self.kprime = systematic - fillers
        length = graph.COLUMNS[bg] * zc
        ncb = length - 2 * zc if ncb is None else ncb

        # Make a codeword with zero fillers, unless the test brings its own soft bits
        if llr is None:
            bits = np.zeros(systematic, dtype=np.uint8)
            bits[:self.kprime] = rng.integers(0, 2, self.kprime)
            self.codeword = encode.encode(bits, bg, zc)

            # Form 8-bit combined LLRs as rate recovery would load them
            # The amplitude is in channel units after the shift (six by default), so large shifts saturate at 127.
            amplitude <<= shift
            soft = (1 - 2 * self.codeword.astype(float)) * amplitude + rng.normal(0, noise * amplitude, length)
            self.llr = np.clip(np.round(soft), -127, 127).astype(np.int64)
        else:
            self.codeword = None
            self.llr = np.array(llr, dtype=np.int64)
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
                                    "OFFSET": offset, "TAG": tag, "SKIP_THR": skip_thr})
        self.beats = raterecover.load_beats(self.llr, self.filler)

        # Decode with the model
        extra = min(credits, iter_cap - max_iter) if pool_en else 0
        self.expected = decoder.decode(self.llr, self.filler, bg, zc, self.kprime, max_iter, shift, offset,
                                       et_en, extra, adjust=adjust, correction=correction, skip_thr=skip_thr)

        # Load controls that a test may set: a half of its own and a gate on the last beat
        self.want_half = None
        self.release = None

        # What the bench sees of the block in the core
        self.aborted = False
        self.abort_cycle = None
        self.late_abort = False
        self.half = None
        self.load_start = None
        self.load_end = None
        self.slot = None
        self.first_write = None
        self.last_write = None
        self.iteration = 0
        self.iteration_start = {}
        self.iteration_writes = {}
        self.posterior = {}
        self.partner = None
        self.partner_iteration = None
        self.done_cycle = None
        self.credits_left = credits
        self.granted = 0
        self.requests = []
        self.answers = []

    def describe(self):
        table = "" if not any(self.adjust or ()) else f" table {self.adjust_text()}"
        pool = f" pool cap {self.iter_cap} credits {self.credits}" if self.pool_en else ""
        skip = f" skip_thr={self.skip_thr}" if self.skip_thr else ""
        return (f"tag {self.tag:#06x} BG{self.bg} Zc={self.zc} K'={self.kprime} shift={self.shift} "
                f"offset={self.offset} max_iter={self.max_iter} ET={int(self.et_en)}{pool}{table}{skip}"
                f"{'' if self.correction else ' no correction'}")

    @cached_property
    def skipped_rows(self):
        extra = min(self.credits, self.iter_cap - self.max_iter) if self.pool_en else 0
        return skipped_rows(self, extra) if self.skip_thr else {}

    def expected_writes(self, iteration):
        """Enabled writes of one own iteration: every edge of the rows the model did not skip."""
        rows = graph.row_edges(self.bg, self.zc)
        return EDGES[self.bg] - sum(len(rows[row][0]) for row in self.skipped_rows.get(iteration, ()))

    def where(self):
        return "not loaded" if self.half is None else f"half {HALF_NAMES[self.half]}"

    def started(self):
        return self.first_write is not None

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


def datapath(dut, half):
    return dut.g_half[half].u_half.u_datapath


def posterior_signs(word, zc):
    """Sign bits of the first Zc lanes of a posterior word."""
    size = -(-(zc * POST_W) // 8)
    data = (word & ((1 << (8 * size)) - 1)).to_bytes(size, "little")
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")
    return bits[POST_W * np.arange(zc) + POST_W - 1]


class CoreBench:
    """Drives the load port and checks every port that carries a result, for both halves."""

    def __init__(self, dut, seed, name, watchdog=200000, policy="dispatch", watch=True):
        """watch: follow the posterior writes inside the core, which a netlist of its units does not name."""
        assert policy in POLICIES, policy
        self.dut = dut
        self.log = dut._log
        self.name = name
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.clk = start_clock(dut)
        start_watchdog(self.clk, watchdog, name)
        self.sched = dut.u_sched
        self.watch = watch
        self.posts = [datapath(dut, half).wb_post for half in (0, 1)] if watch else None
        self.policy = policy
        self.next_alternate = 0

        # Load port
        self.pending = deque()
        self.loading = None
        self.load_held = False
        self.beat = 0
        self.load_probability = 0.8
        self.start_blocked = False
        self.free_seen = (0, 0, -1)
        self.load_end = [-1, -1]
        self.last_loaded = None
        self.stream_checked = False

        # Blocks in the core: per half until done, and every block in load order until its results are back
        self.decoding = (deque(), deque())
        self.order = deque()
        self.hd_bits = []
        self.done_count = 0
        self.hd_count = 0
        self.cycle = 0

        # Output backpressure: a ready probability, or stretches of ready low (low and high cycle ranges)
        self.hd_ready_probability = 0.7
        self.hd_stall = None
        self.hd_stall_left = 0
        self.hd_stalled = False

        # Iteration pool of each half: queued answers and the range of cycles before one
        self.pool_waiting = (deque(), deque())
        self.pool_delay = (0, 3)
        self.pool_ready_probability = 1.0
        self.pool_ready = 0
        self.pool_request_count = 0

        self.errors = []
        self.stream = None
        self.parity_checked = 0
        self.joins = []
        self.seen_hd_full = [False, False]
        self.tables = {1: [0] * graph.ROWS[1], 2: [0] * graph.ROWS[2]}
        self.corrections = {1: True, 2: True}
        self.correction_counts = dict.fromkeys(CORRECTION_EVENTS, 0)
        self.correction_visible = 0

        # Layer skipping ports, which a core without the feature lacks, and the threshold of new blocks
        self.skip_thr = 0
        self.skip_ports = all(hasattr(dut, port) for port in ("done_skipped", "left_out"))
        self.skip_tail = False
        self.left_out = 0
        self.left_out_cycles = []
        self.log.info("%s: seed %d, half policy %s", name, seed, policy)

    def block(self, bg, zc, **options):
        tag = options.pop("tag", self.rng.randrange(1 << 16))
        options.setdefault("skip_thr", self.skip_thr)
        rng = options.pop("rng", self.np_rng)
        return Block(rng, bg, zc, tag, adjust=list(self.tables[bg]), correction=self.corrections[bg],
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

    def clear_left_out(self):
        self.left_out = 0
        self.left_out_cycles = []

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
        dut.s_load_half.value = 0
        dut.s_load_params.value = 0
        dut.s_load_llr.value = 0
        dut.s_load_filler.value = 0
        dut.s_load_last.value = 0
        dut.abort_valid.value = 0
        dut.abort_ring.value = 0
        dut.pool_req_ready.value = 3
        dut.pool_grant_valid.value = 0
        dut.pool_grant.value = 0
        dut.m_hd_ready.value = 0
        dut.offset_adj_bg1.value = 0
        dut.offset_adj_bg2.value = 0
        dut.min1_corr_en.value = 3
        await reset(self.dut, self.clk)
        await ReadOnly()
        self.sample_free()
        await RisingEdge(self.clk)
        self.cycle += 1

    def queue(self, block):
        assert block.adjust == self.tables[block.bg], f"{block.describe()} was made for other offset tables"
        assert block.correction == self.corrections[block.bg], f"{block.describe()} was made for another correction"
        self.pending.append(block)
        self.log.info("%s: queued %s, model %d iterations, converged %d", self.name, block.describe(),
                      block.expected["iterations"], block.expected["converged"])

    def fail(self, message):
        self.errors.append(message)
        self.log.error("%s: cycle %d: %s", self.name, self.cycle, message)

    def running(self, half):
        """The block that decodes in a half: its oldest block that has written."""
        return next((b for b in self.decoding[half] if b.started()), None)

    def choose_half(self, block):
        """Half for the next load among the halves whose load_free bit was set in the last cycle."""
        load_free, hd_free, seen = self.free_seen
        free = [h for h in (0, 1) if (load_free >> h) & 1 and seen > self.load_end[h]]
        if block.want_half is not None:
            return block.want_half if block.want_half in free else None
        if self.policy in ("A", "B"):
            want = HALF_NAMES.index(self.policy)
            return want if want in free else None
        if self.policy == "alternate":
            want = self.next_alternate
            if want not in free:
                return None
            self.next_alternate ^= 1
            return want
        if not free:
            return None
        if self.policy == "random":
            return self.rng.choice(free)
        with_slot = [h for h in free if (hd_free >> h) & 1]
        return (with_slot or free)[0]

    def hd_ready(self):
        if self.hd_stall is None:
            return self.rng.random() < self.hd_ready_probability
        if self.hd_stall_left == 0:
            self.hd_stalled = not self.hd_stalled
            low, high = self.hd_stall
            self.hd_stall_left = self.rng.randint(*(low if self.hd_stalled else high))
        self.hd_stall_left -= 1
        return not self.hd_stalled and self.rng.random() < self.hd_ready_probability

    def drive(self):
        dut = self.dut

        # Start the next block in a half that takes it
        if self.loading is None and self.pending and not self.start_blocked:
            half = self.choose_half(self.pending[0])
            if half is not None:
                self.loading = self.pending.popleft()
                self.loading.half = half
                self.beat = 0
                self.stream_checked = False

        # Hold a beat once offered, because valid may only fall after a transfer
        offer = False
        if self.loading is not None:
            block = self.loading
            last = self.beat == len(block.beats) - 1
            gated = last and block.release is not None and not block.release()
            offer = self.load_held or (not gated and self.rng.random() < self.load_probability)
            data, mask = block.beats[self.beat]
            dut.s_load_half.value = block.half
            dut.s_load_params.value = block.cbp
            dut.s_load_llr.value = data
            dut.s_load_filler.value = mask
            dut.s_load_last.value = int(last)
        self.load_held = offer
        dut.s_load_valid.value = int(offer)

        # Answer pool requests of each half after its delay
        valid = grant = 0
        for half in (0, 1):
            waiting = self.pool_waiting[half]
            if waiting and waiting[0][1] <= self.cycle:
                block, _ = waiting.popleft()
                give = block is not None and block.credits_left > 0
                if block is not None:
                    block.answers.append(self.cycle)
                if give:
                    block.credits_left -= 1
                    block.granted += 1
                valid |= 1 << half
                grant |= int(give) << half
        dut.pool_grant_valid.value = valid
        dut.pool_grant.value = grant
        self.pool_ready = sum(int(self.rng.random() < self.pool_ready_probability) << h for h in (0, 1))
        dut.pool_req_ready.value = self.pool_ready

        dut.m_hd_ready.value = int(self.hd_ready())
        return offer

    def check_stream_ports(self):
        """Before the first beat of a load, the stream ports name the graph and Zc of the block loaded last."""
        self.stream_checked = True
        want = self.last_loaded
        if want is None or self.cycle < want.load_end + 2:
            return
        bg2, zc = int(self.dut.stream_bg2.value), int(self.dut.stream_zc.value)
        if (bg2 + 1, zc) != (want.bg, want.zc):
            self.fail(f"stream ports show BG{bg2 + 1} Zc {zc} after the load of {want.describe()}")

    def sample_free(self):
        self.free_seen = (int(self.dut.load_free.value), int(self.dut.hd_free.value), self.cycle)
        for half in (0, 1):
            if not (self.free_seen[1] >> half) & 1:
                self.seen_hd_full[half] = True

    def writer(self, half, slot):
        """The block that owns an enabled write of a half: the one on that slot, else the next to start."""
        for block in self.decoding[half]:
            if block.started() and block.slot == slot:
                return block
        for block in self.decoding[half]:
            if block.started():
                continue
            if block.aborted and block.abort_cycle is not None and block.abort_cycle <= block.load_end:
                continue
            return block
        return None

    def watch_writes(self):
        """Record every enabled posterior write against the block of its half."""
        sched = self.sched
        if not int(sched.wb_valid.value):
            return
        enables = int(sched.wb_half_en.value)
        if not enables:
            return
        column = int(sched.wb_col.value)
        vmod = int(sched.wb_vmod.value)
        slots = int(sched.wb_hslot.value)
        iterations = int(sched.wb_iter.value)
        writes = {}
        for half in (0, 1):
            if (enables >> half) & 1:
                slot = (slots >> half) & 1
                block = self.writer(half, slot)
                if block is None:
                    self.fail(f"enabled write of column {column} in half {HALF_NAMES[half]}, which holds no block")
                    continue
                writes[half] = (block, slot, half_field(iterations, half, ITER_W))

        # Take the new blocks first, both at once, so that a join in this cycle sees its partner
        new = [half for half, (block, _, _) in writes.items() if not block.started()]
        for half in new:
            writes[half][0].first_write = self.cycle
            writes[half][0].slot = writes[half][1]
        for half in new:
            self.start_block(writes[half][0], half, writes.get(1 - half))
        for half, (block, slot, iteration) in writes.items():
            self.record_write(block, half, slot, iteration, column, vmod)

    def start_block(self, block, half, partner):
        self.skip_tail = False
        if partner is not None and partner[0].first_write < self.cycle:
            block.partner, _, block.partner_iteration = partner
            self.joins.append(block)

        # Blocks join in load order
        for other in self.order:
            if other is block:
                break
            if not other.started() and not other.aborted:
                self.fail(f"{block.describe()} in half {HALF_NAMES[half]} started ahead of {other.describe()}, "
                          f"loaded earlier into half {HALF_NAMES[other.half]}")

        # A block of another graph or Zc starts a new stream
        key = (block.bg, block.zc)
        if self.stream is not None and self.stream[0] != key:
            self.log.info("%s: stream change from BG%d Zc %d to BG%d Zc %d at cycle %d", self.name,
                          *self.stream[0], *key, self.cycle)
        self.stream = (key, self.cycle)
        join = "" if block.partner is None else \
            f", beside {block.partner.describe()} in its iteration {block.partner_iteration}"
        self.log.info("%s: %s starts in half %s slot %d at cycle %d, %d cycles after its load%s", self.name,
                      block.describe(), HALF_NAMES[half], block.slot, self.cycle, self.cycle - block.load_end, join)

    def record_write(self, block, half, slot, iteration, column, vmod):
        if block.slot != slot:
            self.fail(f"{block.describe()}: write in slot {slot}, started in slot {block.slot}")
        if (block.bg, block.zc) != self.stream[0]:
            self.fail(f"{block.describe()} writes column {column} after BG{self.stream[0][0]} Zc "
                      f"{self.stream[0][1]} started at cycle {self.stream[1]}")
        if iteration != block.iteration:
            # An iteration in which the block skips every layer writes nothing
            passed = range(block.iteration + 1, iteration)
            if iteration < block.iteration or any(block.expected_writes(it) for it in passed):
                self.fail(f"{block.describe()}: iteration {iteration} follows iteration {block.iteration}")
            for it in passed:
                block.iteration_start[it] = self.cycle
            block.iteration = iteration
            block.iteration_start[iteration] = self.cycle
        block.iteration_writes[iteration] = block.iteration_writes.get(iteration, 0) + 1
        block.posterior[column] = (vmod, self.posts[half].value)
        block.last_write = self.cycle

    def check_parity(self, block):
        """A block declared converged after iteration t satisfies H c = 0 for its hard decisions of t."""
        zc = block.zc
        columns = graph.COLUMNS[block.bg]
        hard = np.zeros(columns * zc, dtype=np.uint8)
        for col in range(columns):
            if col not in block.posterior:
                self.fail(f"{block.describe()}: column {col} never written")
                return
            shift, word = block.posterior[col]
            # Posterior lane i holds codeword bit (i + shift) mod Zc of the column
            hard[col * zc:(col + 1) * zc] = np.roll(posterior_signs(int(word), zc), shift)
        syndrome = parity_matrix(block.bg, zc).dot(hard) % 2
        if syndrome.any():
            self.fail(f"{block.describe()}: declared converged after iteration {block.iteration} but "
                      f"{np.count_nonzero(syndrome)} parity checks fail")
        self.parity_checked += 1

    def sample(self, offer):
        dut = self.dut
        if self.watch:
            self.watch_writes()

        # Load handshake
        if self.loading is not None and self.beat == 0 and not self.stream_checked:
            self.check_stream_ports()
        if offer and int(dut.s_load_ready.value):
            block = self.loading
            self.load_held = False
            if self.beat == 0:
                block.load_start = self.cycle
            self.beat += 1
            if self.beat == len(block.beats):
                block.load_end = self.cycle
                self.load_end[block.half] = self.cycle
                self.decoding[block.half].append(block)
                self.order.append(block)
                self.last_loaded = block
                self.loading = None
                self.log.info("%s: %s loaded into half %s in cycles %d to %d", self.name, block.describe(),
                              HALF_NAMES[block.half], block.load_start, block.load_end)
        self.sample_free()

        # A held block keeps the core busy
        if int(dut.core_idle.value):
            held = [b for b in self.decoding[0] + self.decoding[1] if b.load_end <= self.cycle - 2]
            if held:
                self.fail(f"core_idle with {held[0].describe()} held in {held[0].where()}")

        # Pool requests of each half
        requests = int(dut.pool_req_valid.value) & self.pool_ready
        if requests:
            tags, iterations = int(dut.pool_req_tag.value), int(dut.pool_req_iters.value)
            for half in (0, 1):
                if (requests >> half) & 1:
                    self.pool_request(half, half_field(tags, half, TAG_W), half_field(iterations, half, ITER_W))

        # Left-out layers, which only a block with skipping on can cause. The stream iteration that follows
        # its done pulse may have been prefetched already, so the block counts until the next block starts.
        if self.skip_ports and int(dut.left_out.value):
            self.left_out += 1
            self.left_out_cycles.append(self.cycle)
            if not (self.skip_tail or any(b.skip_thr for b in self.decoding[0] + self.decoding[1])):
                self.fail("left_out pulse while no block in the core has skipping on")

        # Done pulses, both halves in one cycle allowed
        done = int(dut.done_valid.value)
        if done:
            tags, iterations = int(dut.done_tag.value), int(dut.done_iters.value)
            converged = int(dut.done_converged.value)
            skipped = int(dut.done_skipped.value) if self.skip_ports else None
            commits, slots = int(self.sched.hd_commit_valid.value), int(self.sched.hd_commit_slot.value)
            for half in (0, 1):
                if (done >> half) & 1:
                    slot = (slots >> half) & 1 if (commits >> half) & 1 else None
                    count = None if skipped is None else half_field(skipped, half, SKIP_CNT_W)
                    self.check_done(half, half_field(tags, half, TAG_W), half_field(iterations, half, ITER_W),
                                    (converged >> half) & 1, slot, count)

        # Hard-decision beat
        if int(dut.m_hd_valid.value) and int(dut.m_hd_ready.value):
            self.check_hd(int(dut.m_hd_data.value), int(dut.m_hd_last.value), int(dut.m_hd_result.value),
                          int(dut.m_hd_half.value))

    def pool_request(self, half, tag, iterations):
        self.pool_request_count += 1
        owner = self.running(half)
        if owner is None or owner.tag != tag or not owner.pool_en:
            self.fail(f"pool request of half {HALF_NAMES[half]} for tag {tag:#06x}, whose block has no pool")
            owner = None
        else:
            owner.requests.append((self.cycle, iterations))
            if iterations != owner.max_iter + owner.granted:
                self.fail(f"{owner.describe()}: pool request after {iterations} iterations, "
                          f"expected {owner.max_iter + owner.granted}")
            if iterations >= owner.iter_cap:
                self.fail(f"{owner.describe()}: pool request at the cap")
        delay = self.rng.randint(*self.pool_delay)
        self.pool_waiting[half].append((owner, self.cycle + 1 + delay))
        self.log.info("%s: pool request of half %s after %d iterations, answer in %d cycles", self.name,
                      HALF_NAMES[half], iterations, delay + 1)

    def check_done(self, half, tag, iters, converged, slot, skipped=None):
        queue = self.decoding[half]
        if not queue:
            self.fail(f"done in half {HALF_NAMES[half]} for tag {tag:#06x} with no block there")
            return
        block = queue.popleft()
        block.done_cycle = self.cycle
        self.skip_tail = self.skip_tail or bool(block.skip_thr)
        self.done_count += 1
        if tag != block.tag:
            self.fail(f"done in half {HALF_NAMES[half]} carries tag {tag:#06x}, expected {block.describe()}")
        if block.aborted:
            return
        want = block.expected
        if slot is not None and block.slot is not None and slot != block.slot:
            self.fail(f"{block.describe()}: committed from slot {slot}, written in slot {block.slot}")
        if (iters, bool(converged)) != (want["iterations"], want["converged"]):
            self.fail(f"done of {block.describe()}: saw iters {iters} converged {converged}, "
                      f"expected iters {want['iterations']} converged {int(want['converged'])}")

        # Skipped layer processings leave with the done pulse
        if skipped is None and block.skip_thr:
            self.fail(f"done of {block.describe()}: the core has no done_skipped or left_out port")
        elif skipped is not None and skipped != want["skipped_layers"]:
            self.fail(f"done of {block.describe()}: done_skipped {skipped}, model skipped "
                      f"{want['skipped_layers']} layer processings")

        # Every counted iteration writes every edge of its processed layers once, and a masked one writes nothing
        if not self.watch:
            return
        last = max(max(block.iteration_writes, default=0), want["iterations"])
        counts = [block.iteration_writes.get(it, 0) for it in range(1, last + 1)]
        expected = [block.expected_writes(it) for it in range(1, want["iterations"] + 1)]
        if counts != expected:
            self.fail(f"{block.describe()}: enabled writes per iteration {counts}, expected {expected}")
        if converged:
            self.check_parity(block)

    def check_hd(self, data, last, result, half):
        if not self.order:
            self.fail("hard-decision beat with no block loaded")
            return
        block = self.order[0]
        tag = field(result, CBR_TAG)
        aborted = (result >> CBR_ABORTED) & 1
        if not self.hd_bits:
            if block.done_cycle is None:
                self.fail(f"hard decisions of {block.describe()} before its done pulse")
            if tag != block.tag:
                self.fail(f"hard decisions carry tag {tag:#06x}, expected {block.describe()}")
            if half != block.half:
                self.fail(f"hard decisions of {block.describe()} name half {HALF_NAMES[half]}, "
                          f"loaded into half {HALF_NAMES[block.half]}")
        if block.aborted or (block.late_abort and aborted and not self.hd_bits):
            if not (aborted and last):
                self.fail(f"aborted {block.describe()} did not return one aborted beat")
            self.order.popleft()
            self.hd_count += 1
            self.log.info("%s: block %d aborted, %s, %s", self.name, self.hd_count, block.describe(), block.where())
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
            self.order.popleft()
            self.hd_count += 1
            self.log.info("%s: block %d done, %s, %s, %d iterations, converged %d, %d cycles from load to done, "
                          "%d converged blocks checked against H", self.name, self.hd_count, block.describe(),
                          block.where(), want["iterations"], int(want["converged"]),
                          (block.done_cycle or self.cycle) - block.load_end, self.parity_checked)

    def idle(self):
        return not (self.pending or self.loading or self.decoding[0] or self.decoding[1] or self.order)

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

        # Wait for the stream to drain once every result is back
        for _ in range(IDLE_BOUND):
            if int(self.dut.core_idle.value):
                break
            await self.step()
        else:
            self.fail(f"core_idle still low {IDLE_BOUND} cycles after the last result")
        self.check()

    async def run_until(self, condition, limit=50000, what="condition"):
        start = self.cycle
        while not condition():
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError(f"{self.name}: {what} not reached within {limit} cycles")

    def check(self):
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches, first: {self.errors[0]}"

    def in_iteration(self, block, iteration, delay=0):
        """Gate that opens once a block has been in its own iteration for some cycles."""
        def ready():
            start = block.iteration_start.get(iteration)
            return start is not None and self.cycle >= start + delay
        return ready

    async def abort(self, ring):
        """Abort every block of this ring that is being loaded or decodes."""
        self.dut.abort_valid.value = 1
        self.dut.abort_ring.value = ring
        held = list(self.decoding[0]) + list(self.decoding[1])
        if self.loading is not None and self.beat > 0:
            held.append(self.loading)
        assert not (self.loading is not None and self.beat == 0 and self.load_held
                    and self.loading.tag >> RING_SHIFT == ring), \
            f"{self.name}: abort in the cycle that may take the first beat of {self.loading.describe()}"
        for block in held:
            if block.tag >> RING_SHIFT == ring and not block.aborted:
                block.aborted = True
                block.abort_cycle = self.cycle
                self.log.info("%s: abort of ring %d at cycle %d reaches %s in %s, own iteration %d", self.name,
                              ring, self.cycle, block.describe(), block.where() if block.load_end is not None
                              else f"the load into half {HALF_NAMES[block.half]}", block.iteration)

        # A block already finished may leave whole or aborted
        for block in self.order:
            if block.tag >> RING_SHIFT == ring and block.done_cycle is not None:
                block.late_abort = True
        self.start_blocked = True
        await self.step()
        self.start_blocked = False
        self.dut.abort_valid.value = 0

    async def reset_now(self, cycles=5):
        """Reset in mid-operation, check quiet outputs and forget the blocks in flight."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_load_valid.value = 0
        dut.pool_grant_valid.value = 0
        dut.abort_valid.value = 0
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
        self.last_loaded = None
        for half in (0, 1):
            self.decoding[half].clear()
            self.pool_waiting[half].clear()
        self.order.clear()
        self.hd_bits = []
        self.stream = None
        self.skip_tail = False
        self.load_end = [-1, -1]

        # Check the release cycle accepts nothing
        await ReadOnly()
        if int(dut.s_load_ready.value):
            self.fail("s_load_ready high in the cycle that releases reset")
        self.log.info("%s: reset released at cycle %d, load_free %d, hd_free %d, core_idle %d", self.name,
                      self.cycle, int(dut.load_free.value), int(dut.hd_free.value), int(dut.core_idle.value))

        # Take both halves as free, because reset empties them, so that a load can start in the next cycle
        self.free_seen = (3, 3, self.cycle)
        await RisingEdge(self.clk)
        self.cycle += 1
