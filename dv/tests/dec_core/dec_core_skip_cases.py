"""Layer skipping scenarios"""
import sys
from functools import lru_cache

from dec_core_bench import EDGES, HALF_NAMES, ROOT, decoder, graph, ring_tag
from dec_core_cases import GATE_DELAY, placed

sys.path.insert(0, str(ROOT / "scripts"))
import fer  # noqa: E402
import gen_schedule  # noqa: E402

NOISE_LEVELS = (0.6, 0.8, 0.9, 1.0, 1.1)


def first_skip(block):
    return min(block.skipped_rows, default=None)


def pick(bench, bg, zc, accept, noise=NOISE_LEVELS, tries=80, **options):
    """Draw blocks at each noise level in turn until one passes the test, which sees the whole block."""
    for draw in range(tries):
        block = bench.block(bg, zc, noise=noise[draw % len(noise)], **options)
        if accept(block):
            return block
    raise AssertionError(f"{bench.name}: no BG{bg} Zc {zc} block with {options} passed in {tries} draws")


def settles_early(block):
    """The block skips, and its first skip comes in iteration 4 or 6, so its layers settle in iterations 2 to 5."""
    return block.expected["skipped_layers"] > 0 and first_skip(block) <= 6


def skipping(bench, bg, zc, **options):
    options.setdefault("skip_thr", 4)
    options.setdefault("et_en", False)
    options.setdefault("max_iter", 8)
    return pick(bench, bg, zc, settles_early, **options)


def skips_text(block):
    return ", ".join(f"{len(rows)} in iteration {it}" for it, rows in sorted(block.skipped_rows.items())) or "none"


def report(bench, blocks):
    for block in blocks:
        bench.log.info("%s: %s in %s, %d iterations, converged %d, skipped %s", bench.name, block.describe(),
                       block.where(), block.expected["iterations"], block.expected["converged"], skips_text(block))


async def thresholds(bench, bg, zc, values, ets):
    """One block per threshold and early-termination setting, in alternate halves."""
    bench.load_probability = 1.0
    blocks = []
    for skip_thr, et_en in zip(values, ets):
        if skip_thr:
            block = pick(bench, bg, zc, settles_early, skip_thr=skip_thr, et_en=et_en, max_iter=8)
        else:
            block = bench.block(bg, zc, skip_thr=0, et_en=et_en, max_iter=8, noise=0.9)
        blocks.append(block)
        bench.queue(block)
    await bench.run_until_idle()
    report(bench, blocks)
    bench.log.info("%s: BG%d Zc %d at skip_thr %s bit-exact, %d converged blocks checked against H", bench.name, bg,
                   zc, list(values), bench.parity_checked)


@lru_cache(maxsize=None)
def stall_rows(bg):
    """Rows whose write of a column holds a later read of it, by the schedule generator's pipeline model."""
    sched = gen_schedule.load_rom()[bg]
    reads, _, _, _ = gen_schedule.simulate(sched, 2)
    sequence = [(row, col) for _ in range(2) for row in sched.layers for col in sched.reads[row]]
    writer = {}
    rows = set()
    for index, (row, col) in enumerate(sequence):
        if index and reads[index] > reads[index - 1] + 1 and col in writer:
            rows.add(writer[col])
        writer[col] = row
    return frozenset(rows)


async def beside_partner(bench, bg, zc, skipping_half):
    """A skipping block decodes beside a block at skip_thr 0, which processes and writes every layer."""
    bench.load_probability = 1.0
    skipper = placed(pick(bench, bg, zc, lambda b: settles_early(b) and b.skipped_rows.keys() & {4, 6},
                          skip_thr=4, et_en=False, max_iter=8), skipping_half)
    partner = placed(bench.block(bg, zc, skip_thr=0, et_en=False, max_iter=8, noise=0.8), 1 - skipping_half,
                     bench.in_iteration(skipper, 1, GATE_DELAY))
    for block in (skipper, partner):
        bench.queue(block)
    bench.clear_left_out()
    await bench.run_until_idle()
    report(bench, (skipper, partner))

    # Count the skipped layers whose columns hold a later read of the stream, while the partner wrote them
    if partner.partner is not skipper:
        bench.fail("the block at skip_thr 0 did not join beside the skipping block")
    joined = partner.partner_iteration or 0
    beside = {it: rows for it, rows in skipper.skipped_rows.items() if it >= joined}
    held = sum(len(set(rows) & stall_rows(bg)) for rows in beside.values())
    bench.log.info("%s: half %s skipped %d layer processings beside the partner, %d of them on layers whose write "
                   "holds a later read", bench.name, HALF_NAMES[skipping_half], sum(map(len, beside.values())), held)
    if not held:
        bench.fail("no skipped layer beside the partner holds a later read of its columns")
    if left := bench.left_out:
        bench.fail(f"{left} layers left out while a half at skip_thr 0 decoded")
    bench.check()


def predicted_left_out(first, second=None, per_iteration=False):
    """Layers that both in-step blocks skip, or a block alone, at order positions other than the first and the
    last."""
    middle = set(decoder.layer_order(first.bg)[1:-1])
    counts = {}
    for iteration, rows in first.skipped_rows.items():
        both = set(rows) if second is None else set(rows) & set(second.skipped_rows.get(iteration, ()))
        counts[iteration] = len(both & middle)
    return counts if per_iteration else sum(counts.values())


def left_out_by_iteration(bench, block):
    """left_out pulses between the starts of the odd iterations around each even iteration of a block."""
    spans = {it: (block.iteration_start.get(it - 1, 0), block.iteration_start.get(it + 1, block.done_cycle or 0))
             for it in block.skipped_rows}
    return {it: sum(1 for cycle in bench.left_out_cycles if low <= cycle < high) for it, (low, high) in spans.items()}


async def left_out_in_step(bench, bg, zc, carrier, noise, every=False):
    """Two skipping blocks wait behind a block of another stream and start the new stream together, in step.

    Every layer both skip at a middle position of the layer order is left out. With every set, both blocks
    skip every layer in iterations 4, 6 and 8.
    """
    bench.load_probability = 1.0
    rows = graph.ROWS[bg]
    if every:
        def accept(block):
            return block.expected["skipped_layers"] >= 3 * rows and \
                all(len(block.skipped_rows.get(it, ())) == rows for it in (4, 6, 8))
    else:
        def accept(block):
            return settles_early(block) and any(len(r) < rows for r in block.skipped_rows.values())
    head = placed(bench.block(*carrier, skip_thr=0, et_en=False, max_iter=3, noise=0.5), 0)
    first = placed(pick(bench, bg, zc, accept, noise=noise, skip_thr=4, et_en=False, max_iter=8), 1,
                   bench.in_iteration(head, 1, GATE_DELAY))
    second = placed(pick(bench, bg, zc, accept, noise=noise, skip_thr=4, et_en=False, max_iter=8), 0)
    for block in (head, first, second):
        bench.queue(block)
    bench.clear_left_out()
    await bench.run_until_idle()
    report(bench, (first, second))

    want = predicted_left_out(first, second)
    bench.log.info("%s: left_out pulses per even iteration %s, expected %s", bench.name,
                   left_out_by_iteration(bench, first), predicted_left_out(first, second, per_iteration=True))
    bench.log.info("%s: BG%d Zc %d in step from cycle %s and %s, %d left_out pulses, %d layers skipped by both "
                   "(%d and %d skips)", bench.name, bg, zc, first.first_write, second.first_write, bench.left_out,
                   want, first.expected["skipped_layers"], second.expected["skipped_layers"])
    starts = {it: (first.iteration_start.get(it), second.iteration_start.get(it)) for it in range(1, 9)}
    bench.log.info("%s: iteration starts %s", bench.name, starts)
    if first.first_write != second.first_write:
        bench.fail(f"blocks of the new stream started at cycles {first.first_write} and {second.first_write}, "
                   "not in step")
    if bench.left_out != want:
        bench.fail(f"{bench.left_out} left_out pulses, expected {want} from the layers both blocks skip")
    if every and want != 3 * (rows - 2):
        bench.fail(f"setup: {want} layers skipped by both, expected every middle layer of iterations 4, 6 and 8")
    bench.check()


async def join_parity(bench, bg, zc):
    """A block joins a skipping partner whose next iteration is odd, and one whose next iteration is even.

    While either block skips, a block that would join beside an even partner iteration waits one stream
    iteration, so both joins land beside an odd partner iteration.
    """
    bench.load_probability = 1.0
    joins = []
    for loaded_in in (2, 3):
        partner = placed(skipping(bench, bg, zc), 0)
        joiner = placed(skipping(bench, bg, zc), 1, bench.in_iteration(partner, loaded_in, GATE_DELAY))
        for block in (partner, joiner):
            bench.queue(block)
        await bench.run_until_idle()
        report(bench, (partner, joiner))
        want = loaded_in + 1 if (loaded_in + 1) % 2 else loaded_in + 2
        joins.append((loaded_in, joiner.partner_iteration, want))
        bench.log.info("%s: load done in partner iteration %d, joined beside partner iteration %s (rule: %d), "
                       "done at cycles %d and %d", bench.name, loaded_in, joiner.partner_iteration, want,
                       partner.done_cycle, joiner.done_cycle)
        if joiner.partner is not partner or joiner.partner_iteration != want:
            bench.fail(f"block loaded in partner iteration {loaded_in} joined beside iteration "
                       f"{joiner.partner_iteration}, expected {want}")
    bench.check()


async def masked_partner(bench, bg, zc):
    """A skipping block runs on while its partner half changes stream, waits for the pool and has both
    hard-decision slots full."""
    bench.load_probability = 1.0

    # Stream change: a block of the other graph waits behind the skipping one, which decodes alone
    runner = placed(skipping(bench, bg, zc), 0)
    other = placed(bench.block(3 - bg, zc, skip_thr=4, et_en=False, max_iter=3, noise=0.6), 1,
                   bench.in_iteration(runner, 2, GATE_DELAY))
    for block in (runner, other):
        bench.queue(block)
    bench.clear_left_out()
    await bench.run_until_idle()
    report(bench, (runner, other))
    if not other.first_write > runner.last_write:
        bench.fail("the block of the other graph wrote before the skipping block finished")
    want = predicted_left_out(runner)
    bench.log.info("%s: %d left_out pulses beside a block waiting for a stream change, %d expected", bench.name,
                   bench.left_out, want)
    if bench.left_out != want:
        bench.fail(f"{bench.left_out} left_out pulses beside a waiting stream change, expected {want}")

    # Pool wait: the partner asks for grants that come hundreds of cycles later
    bench.pool_delay = (400, 700)
    runner = placed(skipping(bench, bg, zc, max_iter=12), 0)
    asker = placed(pick(bench, bg, zc, lambda b: b.expected["iterations"] > 3, noise=(1.3, 1.4), max_iter=2,
                        iter_cap=6, pool_en=True, credits=3, et_en=True, skip_thr=4), 1,
                   bench.in_iteration(runner, 1, GATE_DELAY))
    for block in (runner, asker):
        bench.queue(block)
    await bench.run_until_idle()
    report(bench, (runner, asker))
    bench.pool_delay = (0, 3)

    # Full slots: half B fills both hard-decision slots under output stalls while half A skips
    bench.hd_stall = ((1500, 2500), (100, 300))
    bench.hd_ready_probability = 0.5
    runner = placed(skipping(bench, bg, zc, max_iter=14), 0)
    short = [placed(bench.block(bg, zc, skip_thr=4, et_en=False, max_iter=1, noise=0.6), 1) for _ in range(3)]
    short[0].release = bench.in_iteration(runner, 1, GATE_DELAY)
    for block in [runner, *short]:
        bench.queue(block)
    await bench.run_until_idle(limit=300000)
    report(bench, [runner, *short])
    if not bench.seen_hd_full[1]:
        bench.fail("hd_free of half B never fell")
    bench.hd_stall = None
    bench.hd_ready_probability = 0.7
    bench.check()


async def abort_skipping(bench, bg, zc):
    """Abort a block in its iteration 5, after it skipped in iteration 4, while the other half skips on."""
    bench.load_probability = 1.0
    runner = placed(skipping(bench, bg, zc, tag=ring_tag(2, 1), max_iter=10), 1)
    victim = placed(skipping(bench, bg, zc, tag=ring_tag(5, 1)), 0, bench.in_iteration(runner, 1, GATE_DELAY))
    for block in (runner, victim):
        bench.queue(block)
    await bench.run_until(bench.in_iteration(victim, 5, GATE_DELAY), limit=100000, what="iteration 5 of the victim")
    await bench.abort(5)
    follower = placed(skipping(bench, bg, zc, tag=ring_tag(3, 1)), 0)
    bench.queue(follower)
    await bench.run_until_idle()
    report(bench, (runner, follower))
    bench.log.info("%s: block aborted in iteration %d after skipping %s", bench.name, victim.iteration,
                   skips_text(victim))
    bench.check()


async def pause_restart(bench, bg, zc, delay=(400, 700)):
    """Both halves skip and then wait for pool grants at once, so a stream iteration pauses and restarts."""
    bench.load_probability = 1.0
    bench.pool_delay = delay

    def accept(block):
        return (block.expected["iterations"] > block.max_iter and 4 in block.skipped_rows
                and max(block.skipped_rows) > block.max_iter)
    first = placed(pick(bench, bg, zc, accept, noise=(0.9, 1.0, 1.1, 1.2), tries=200, max_iter=4, iter_cap=10,
                        pool_en=True, credits=6, et_en=True, skip_thr=1), 0)
    second = placed(pick(bench, bg, zc, accept, noise=(0.9, 1.0, 1.1, 1.2), tries=200, max_iter=4, iter_cap=10,
                         pool_en=True, credits=6, et_en=True, skip_thr=1), 1, bench.in_iteration(first, 1, GATE_DELAY))
    for block in (first, second):
        bench.queue(block)
    await bench.run_until_idle()
    report(bench, (first, second))
    spans = [list(zip((cycle for cycle, _ in b.requests), b.answers)) for b in (first, second)]
    overlap = [(a, b) for a in spans[0] for b in spans[1] if max(a[0], b[0]) < min(a[1], b[1])]
    bench.log.info("%s: waits of half A %s, of half B %s, both waiting in %s", bench.name, spans[0], spans[1],
                   overlap)
    if not overlap:
        bench.fail("the two halves never waited for a grant at the same time")
    bench.pool_delay = (0, 3)
    bench.check()


# Eb/N0 1 dB above the model's FER 1e-2 crossing without skipping, from the microarchitecture's table
# "Core budget point"
BUDGET_DB = {1: 0.42, 2: -2.09}
BUDGET_ZC = 384


def budget_blocks(bench, bg, skip_thr, et_en, seed, count):
    """Blocks of the budget code of a graph at its budget point, with the settings of the Zc 64 code of the same
    graph and rate. The same seed gives the same frames at every threshold."""
    code = next(c for c in fer.BUDGET_CODES if c["bg"] == bg)
    setting = fer.recommended(fer.code_by_name(code["like"]))
    tbp, _, llr, filler = fer.channel_frames(code, BUDGET_DB[bg], seed, count)
    assert tbp["ZC"] == BUDGET_ZC and tbp["KPRIME"] == tbp["K"] and not filler.any(), f"budget code {code['name']}"
    soft = fer.soft_bits(llr, filler, setting["demapper"])
    assert bench.tables[bg] == list(setting["adjust"]), "set the recommended offset tables first"
    return [bench.block(bg, BUDGET_ZC, llr=soft[index], shift=setting["shift"], offset=setting["offset"],
                        max_iter=8, et_en=et_en, skip_thr=skip_thr) for index in range(count)]


def set_budget_tables(bench):
    bench.set_tables(list(fer.OFFSET_ADJUST[1]), list(fer.OFFSET_ADJUST[2]))


async def budget_run(bench, bg, skip_thr, et_en, seed, count):
    """Cycles per code block with blocks back to back in both halves, and the model's skipped-edge share."""
    bench.load_probability = 1.0
    bench.hd_ready_probability = 1.0
    bench.clear_left_out()
    blocks = budget_blocks(bench, bg, skip_thr, et_en, seed, count)
    for block in blocks:
        bench.queue(block)
    await bench.run_until_idle(limit=40000 * count)
    # Leave out the last block, whose final iterations run alone and leave out every layer it skips
    done = sorted(block.done_cycle for block in blocks)
    per_block = (done[-2] - done[0]) / (count - 2)
    with_tail = (done[-1] - done[1]) / (count - 2)
    share = sum(b.expected["skipped_edges"] / (b.expected["iterations"] * EDGES[bg]) for b in blocks) / count
    halves = "".join(HALF_NAMES[b.half] for b in blocks)
    bench.log.info("%s: BG%d Zc %d at %.2f dB, ET %s, skip_thr %d, %d blocks in halves %s: %.1f cycles per code "
                   "block in steady state, %.1f with the last block (done cycles %s), model skips %.2f %% of the "
                   "edges, mean iterations %.2f, %d left_out pulses", bench.name, bg, BUDGET_ZC, BUDGET_DB[bg],
                   "on" if et_en else "off", skip_thr, count, halves, per_block, with_tail, done, 100 * share,
                   sum(b.expected["iterations"] for b in blocks) / count, bench.left_out)
    bench.log.info("%s: own iterations of the partner at each block's first write %s", bench.name,
                   [b.partner_iteration for b in blocks])
    if set(halves) != set(HALF_NAMES):
        bench.fail(f"all budget blocks went to half {halves[0]}")
    bench.check()
    return per_block, share


async def budget_compare(bench, bg, et_en, seed, count, skip_thr=4):
    """Cycles per code block at skip_thr 0 and at skip_thr on the same frames, and the saving."""
    plain, _ = await budget_run(bench, bg, 0, et_en, seed, count)
    skipped, share = await budget_run(bench, bg, skip_thr, et_en, seed, count)
    saving = 1 - skipped / plain
    bench.log.info("%s: BG%d Zc %d, ET %s: %.1f cycles per code block at skip_thr 0, %.1f at skip_thr %d, %.2f %% "
                   "fewer, model skips %.2f %% of the edges", bench.name, bg, BUDGET_ZC, "on" if et_en else "off",
                   plain, skipped, skip_thr, 100 * saving, 100 * share)
    return saving, share
