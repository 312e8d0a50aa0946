#!/usr/bin/env python3
"""Decoder schedule generator"""
import argparse
import random
import re
import sys
from pathlib import Path

from py3gpp.nrLDPCEncode import _load_basegraph

ROOT = Path(__file__).resolve().parents[1]

# Pipeline figures of the core, in cycles
WRITE_AFTER_LAST_READ = 5  # Q-buffer read of a layer's first write after its last read issue
FORM_AFTER_QREAD = 1  # P_new is formed one cycle after its Q-buffer read
QBUF_ENTRIES = 64
STATE_WRITES_LEFT = 5  # writes of older layers still allowed when a layer's last edge issues
BLOCK_START_GAP = 9  # last read of one code block to first read of the next
FINISH_AFTER_LAST_WRITE = 5  # Q-buffer read of the last write to the commit pulse

TARGETS = {1: 371, 2: 231}
LAYER_MARGIN = 6
CORE_ROWS = 4
CORE_LAST = {1: False, 2: True}
ROWS = {1: 46, 2: 42}
SYSTEMATIC = {1: 22, 2: 10}


def base_graph(bg):
    """Columns of every row, in column order."""
    table = _load_basegraph(0, bg)
    return [[int(c) for c in range(table.shape[1]) if table[row, c] >= 0] for row in range(table.shape[0])]


class Schedule:
    """Layer order with the read and write column order of every layer."""

    def __init__(self, rows, layers, reads, writes):
        self.rows = rows
        self.layers = list(layers)
        self.reads = {r: list(v) for r, v in reads.items()}
        self.writes = {r: list(v) for r, v in writes.items()}

    def copy(self):
        return Schedule(self.rows, self.layers, self.reads, self.writes)


def simulate(sched, iterations, blocks=1):
    """Issue cycle of every read and Q-buffer read cycle of every write, in order.

    Returns (read_times, write_times, iteration_starts, block_ends) where the
    times are lists over the whole run.
    """
    read_times, write_times = [], []
    iteration_starts, block_ends = [], []
    layer_last_write = []
    write_times_by_alloc = []
    cycle = -1
    last_write = -10
    for block in range(blocks):
        col_ready = {}
        if block:
            cycle += BLOCK_START_GAP - 1
        for _ in range(iterations):
            iteration_starts.append(cycle + 1)
            for row in sched.layers:
                base = len(read_times)
                order = sched.reads[row]
                for pos, col in enumerate(order):
                    cycle += 1
                    cycle = max(cycle, col_ready.get(col, 0))
                    alloc = len(read_times)
                    if alloc >= QBUF_ENTRIES:
                        cycle = max(cycle, write_times_by_alloc[alloc - QBUF_ENTRIES] + 1)
                    if pos == len(order) - 1 and len(layer_last_write) >= 2:
                        # Older layers must leave at most a few writes when this state set fills
                        older = layer_last_write[-2]
                        cycle = max(cycle, older - (STATE_WRITES_LEFT - 1))
                    read_times.append(cycle)
                    write_times_by_alloc.append(None)
                last_read = cycle
                for col in sched.writes[row]:
                    qread = max(last_write + 1, last_read + WRITE_AFTER_LAST_READ)
                    last_write = qread
                    write_times.append(qread)
                    col_ready[col] = qread + FORM_AFTER_QREAD
                    write_times_by_alloc[base + order.index(col)] = qread
                layer_last_write.append(last_write)
        block_ends.append((cycle, last_write))
    return read_times, write_times, iteration_starts, block_ends


def cycles_per_iteration(sched, iterations=8):
    """Steady-state cycles of one iteration, from iteration 2 to the last."""
    _, _, starts, _ = simulate(sched, iterations)
    return (starts[-1] - starts[1]) / (iterations - 2)


def block_cycles(sched, iterations=8, blocks=3):
    """Cycles between the commits of consecutive back-to-back code blocks."""
    _, _, _, ends = simulate(sched, iterations, blocks)
    commits = [w + FINISH_AFTER_LAST_WRITE for _, w in ends]
    return (commits[-1] - commits[0]) / (blocks - 1)


def cost(sched):
    _, _, starts, _ = simulate(sched, 3)
    return starts[2] - starts[1]


def initial_orders(rows, layers):
    """Read shared columns last and write them first, in the order the next layer reads them."""
    reads, writes = {}, {}
    count = len(layers)
    for index, row in enumerate(layers):
        prev_cols = set(rows[layers[index - 1]])
        prev2_cols = set(rows[layers[index - 2]])
        cols = rows[row]
        fresh = [c for c in cols if c not in prev_cols and c not in prev2_cols]
        older = [c for c in cols if c in prev2_cols and c not in prev_cols]
        shared = [c for c in cols if c in prev_cols]
        reads[row] = fresh + older + shared
    for index, row in enumerate(layers):
        nxt = reads[layers[(index + 1) % count]]
        rank = {c: nxt.index(c) if c in nxt else len(nxt) + i for i, c in enumerate(rows[row])}
        writes[row] = sorted(rows[row], key=lambda c: rank[c])
    return reads, writes


def improve_columns(sched, rng, rounds):
    """Swap pairs inside one layer's read or write order while the cost does not rise."""
    best = cost(sched)
    for _ in range(rounds):
        trial = sched.copy()
        row = rng.choice(trial.layers)
        target = trial.reads[row] if rng.random() < 0.5 else trial.writes[row]
        if len(target) < 2:
            continue
        a, b = rng.sample(range(len(target)), 2)
        target[a], target[b] = target[b], target[a]
        value = cost(trial)
        if value <= best:
            sched, best = trial, value
    return sched, best


def search(bg, layer_rounds, column_rounds, seed):
    rows = base_graph(bg)
    rng = random.Random(seed)
    layers = list(range(ROWS[bg]))
    if CORE_LAST[bg]:
        layers = layers[CORE_ROWS:] + layers[:CORE_ROWS]
    reads, writes = initial_orders(rows, layers)
    sched = Schedule(rows, layers, reads, writes)
    sched, best = improve_columns(sched, rng, column_rounds)
    print(f"BG{bg}: starting layer order, {best} cycles per iteration after column search", flush=True)
    if best <= TARGETS[bg] - LAYER_MARGIN:
        return sched, best

    # Swap extension rows only, so the core rows keep their place at one end. BG2 converges faster
    # in a fixed number of iterations with its core rows last.
    movable = range(len(layers) - CORE_ROWS) if CORE_LAST[bg] else range(CORE_ROWS, len(layers))
    for step in range(layer_rounds):
        layers = list(sched.layers)
        a, b = rng.sample(movable, 2)
        layers[a], layers[b] = layers[b], layers[a]
        reads, writes = initial_orders(rows, layers)
        trial, value = improve_columns(Schedule(rows, layers, reads, writes), rng, column_rounds // 4)
        if value < best:
            sched, best = trial, value
            print(f"BG{bg}: layer step {step}, {best} cycles per iteration", flush=True)
    return sched, best


def rom_entries(sched):
    """Flattened read and write tables of one iteration."""
    rows = sched.rows
    edge_of = {}
    index = 0
    for row, cols in enumerate(rows):
        for col in cols:
            edge_of[(row, col)] = index
            index += 1
    order = [(row, col) for row in sched.layers for col in sched.reads[row]]
    last_edge_of_col = {}
    for row, col in order:
        last_edge_of_col[col] = edge_of[(row, col)]
    reads, writes = [], []
    seen = set()
    prev_edge = dict(last_edge_of_col)
    for row in sched.layers:
        cols = sched.reads[row]
        for pos, col in enumerate(cols):
            edge = edge_of[(row, col)]
            reads.append({
                "edge": edge, "col": col, "row": row, "pos": pos,
                "first": pos == 0, "last": pos == len(cols) - 1,
                "first_read": col not in seen, "prev_edge": prev_edge[col],
            })
            seen.add(col)
            prev_edge[col] = edge
        for col in sched.writes[row]:
            writes.append({"pos": cols.index(col), "last": col == sched.writes[row][-1]})
    return reads, writes


def layer_entries(sched):
    """Start index, degree and row of every position of the layer order."""
    entries, start = [], 0
    for row in sched.layers:
        degree = len(sched.reads[row])
        entries.append({"start": start, "degree": degree, "row": row})
        start += degree
    return entries


HEADER = "Generated by scripts/gen_schedule.py; do not edit."


def emit_rom(path, scheds):
    lines = [
        "// Decoder schedule table",
        f"// {HEADER}",
        "",
        "module nrv_sched_rom (",
        "    input  wire       rd_bg2,",
        "    input  wire [8:0] rd_index,",
        "    output reg  [8:0] rd_edge,",
        "    output reg  [6:0] rd_col,",
        "    output reg  [5:0] rd_row,",
        "    output reg  [4:0] rd_pos,",
        "    output reg        rd_first,",
        "    output reg        rd_last,",
        "    output reg        rd_first_read,",
        "    output reg  [8:0] rd_prev_edge,",
        "    input  wire       wr_bg2,",
        "    input  wire [8:0] wr_index,",
        "    output reg  [4:0] wr_pos,",
        "    output reg        wr_last,",
        "    input  wire       ly_bg2,",
        "    input  wire [5:0] ly_pos,",
        "    output reg  [8:0] ly_start,",
        "    output reg  [4:0] ly_degree,",
        "    output reg  [5:0] ly_row",
        ");",
        "",
        "  // Read order",
        "  always @(*) begin",
        "    rd_edge = 9'd0;",
        "    rd_col = 7'd0;",
        "    rd_row = 6'd0;",
        "    rd_pos = 5'd0;",
        "    rd_first = 1'b0;",
        "    rd_last = 1'b0;",
        "    rd_first_read = 1'b0;",
        "    rd_prev_edge = 9'd0;",
        "    case ({rd_bg2, rd_index})",
    ]
    tables = {bg: rom_entries(s) for bg, s in scheds.items()}
    for bg in (1, 2):
        for index, e in enumerate(tables[bg][0]):
            lines.append(
                f"      {{1'b{bg - 1}, 9'd{index}}}: begin rd_edge = 9'd{e['edge']}; rd_col = 7'd{e['col']}; "
                f"rd_row = 6'd{e['row']}; rd_pos = 5'd{e['pos']}; rd_first = 1'b{int(e['first'])}; "
                f"rd_last = 1'b{int(e['last'])}; rd_first_read = 1'b{int(e['first_read'])}; "
                f"rd_prev_edge = 9'd{e['prev_edge']}; end")
    lines += [
        "      default: ;",
        "    endcase",
        "  end",
        "",
        "  // Write order",
        "  always @(*) begin",
        "    wr_pos = 5'd0;",
        "    wr_last = 1'b0;",
        "    case ({wr_bg2, wr_index})",
    ]
    for bg in (1, 2):
        for index, e in enumerate(tables[bg][1]):
            lines.append(f"      {{1'b{bg - 1}, 9'd{index}}}: begin wr_pos = 5'd{e['pos']}; "
                         f"wr_last = 1'b{int(e['last'])}; end")
    lines += [
        "      default: ;",
        "    endcase",
        "  end",
        "",
        "  // Layer order",
        "  always @(*) begin",
        "    ly_start = 9'd0;",
        "    ly_degree = 5'd0;",
        "    ly_row = 6'd0;",
        "    case ({ly_bg2, ly_pos})",
    ]
    for bg in (1, 2):
        for pos, e in enumerate(layer_entries(scheds[bg])):
            lines.append(f"      {{1'b{bg - 1}, 6'd{pos}}}: begin ly_start = 9'd{e['start']}; "
                         f"ly_degree = 5'd{e['degree']}; ly_row = 6'd{e['row']}; end")
    lines += ["      default: ;", "    endcase", "  end", "", "endmodule", ""]
    Path(path).write_text("\n".join(lines))


def emit_model(path, scheds):
    lines = [f'"""Decoder layer and read order of each base graph. {HEADER}"""', "", "LAYER_ORDER = {"]
    for bg in (1, 2):
        lines.append(f"    {bg}: {scheds[bg].layers},")
    lines += ["}", "", "# Columns of every row in the order the core reads them", "READ_ORDER = {"]
    for bg in (1, 2):
        lines.append(f"    {bg}: {{")
        for row in range(len(scheds[bg].rows)):
            lines.append(f"        {row}: {scheds[bg].reads[row]},")
        lines.append("    },")
    lines += ["}", ""]
    Path(path).write_text("\n".join(lines))


def emit_doc(path, scheds, figures):
    lines = [
        "Layer order",
        "===========",
        "",
        "The decoder core processes the rows of a base graph in the layer order",
        "below, which is held in the schedule table of the core",
        "(``rtl/core/nrv_sched_rom.v``). The layer order changes the decoded result,",
        "so a model that you compare with the core must use the same order. Each",
        "line of a layer table holds ten consecutive layers, and its first column",
        "gives the step of the first of them. Inside a layer, the core reads the",
        "columns in the read order listed after it. Among equal magnitudes, the",
        "edge read first holds min1, which decides the message of that edge under",
        "the min1 correction, so a model must break ties in the same order. The",
        "write order changes only the timing and is not listed. The tables, the",
        "model's copy of both orders and this page are written by",
        "``python3 scripts/gen_schedule.py``. BG2 processes its four core rows",
        "last, because it converges faster that way within a fixed number of",
        "iterations. BG1 keeps them first.",
        "",
    ]
    for bg in (1, 2):
        layers = scheds[bg].layers
        title = f"Base graph {bg}"
        lines += [title, "-" * len(title), "",
                  f"The schedule takes {figures[bg]:.0f} cycles per iteration at Zc 384 "
                  f"for {sum(len(r) for r in scheds[bg].rows)} edges.", ""]
        width = 8
        lines += ["========  " + "  ".join(["=" * 4] * 10)]
        lines += ["Step      " + "  ".join(f"+{i:<3d}" for i in range(10))]
        lines += ["========  " + "  ".join(["=" * 4] * 10)]
        for start in range(0, len(layers), 10):
            chunk = layers[start:start + 10]
            lines.append(f"{start:<{width}d}  " + "  ".join(f"{r:<4d}" for r in chunk))
        lines += ["========  " + "  ".join(["=" * 4] * 10), ""]
        orders = [" ".join(str(c) for c in scheds[bg].reads[row]) for row in range(len(scheds[bg].rows))]
        span = max(len(text) for text in orders)
        rule = "=====  " + "=" * span
        lines += [f"Read order of the columns of each row of BG{bg}:", "", rule, "Row    Columns in read order", rule]
        lines += [f"{row:<5d}  {text}" for row, text in enumerate(orders)]
        lines += [rule, ""]
    Path(path).write_text("\n".join(lines))


def load_rom(path=ROOT / "rtl/core/nrv_sched_rom.v"):
    """Rebuild the schedules of both graphs from a generated table."""
    text = Path(path).read_text()
    scheds = {}
    for bg in (1, 2):
        rows = base_graph(bg)
        tag = f"1'b{bg - 1}"
        reads = re.findall(tag + r", 9'd(\d+)}: begin rd_edge = 9'd\d+; rd_col = 7'd(\d+); rd_row = 6'd(\d+);", text)
        writes = re.findall(tag + r", 9'd(\d+)}: begin wr_pos = 5'd(\d+);", text)
        layers, read_orders = [], {}
        for _, col, row in reads:
            row, col = int(row), int(col)
            if row not in read_orders:
                layers.append(row)
                read_orders[row] = []
            read_orders[row].append(col)
        write_orders, index = {}, 0
        for row in layers:
            count = len(read_orders[row])
            write_orders[row] = [read_orders[row][int(pos)] for _, pos in writes[index:index + count]]
            index += count
        scheds[bg] = Schedule(rows, layers, read_orders, write_orders)
    return scheds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--layer-rounds", type=int, default=150)
    parser.add_argument("--column-rounds", type=int, default=1200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--from-rom", action="store_true",
                        help="keep the orders of the committed table and write the outputs again")
    args = parser.parse_args()

    scheds, figures = {}, {}
    loaded = load_rom() if args.from_rom else None
    for bg in (1, 2):
        if loaded:
            sched = loaded[bg]
            print(f"BG{bg}: orders taken from rtl/core/nrv_sched_rom.v", flush=True)
        else:
            sched, _ = search(bg, args.layer_rounds, args.column_rounds, args.seed)
        scheds[bg] = sched
        figures[bg] = cycles_per_iteration(sched)
        edges = sum(len(r) for r in sched.rows)
        print(f"BG{bg}: {figures[bg]:.1f} cycles per iteration for {edges} edges "
              f"({100 * edges / figures[bg]:.1f} % busy, target {TARGETS[bg]})", flush=True)
    print(f"BG1 Zc 384, 8 iterations back to back: {block_cycles(scheds[1]):.0f} cycles per code block",
          flush=True)

    emit_rom(ROOT / "rtl/core/nrv_sched_rom.v", scheds)
    emit_model(ROOT / "dv/model/nrv_layer_order.py", scheds)
    emit_doc(ROOT / "doc/layer_order.rst", scheds, figures)
    print("wrote rtl/core/nrv_sched_rom.v, dv/model/nrv_layer_order.py, doc/layer_order.rst")
    failed = [bg for bg in (1, 2) if figures[bg] > TARGETS[bg]]
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
