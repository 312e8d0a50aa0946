# Bounded proof of the column scoreboard in nrv_layer_sched at depth 46 (46 cycles from reset).
#
# The scheduler is taken whole, with both lane halves, and with 17 BG1 and 5 BG2 edges per
# iteration from the four-layer BG1 and two-layer BG2 tables of nrv_sched_rom_small.v (with
# NRV_FREE_SKIP) in place of the generated schedule. The datapath is cut away, so RAM contents and
# posterior values are not modelled. Its parity, low-magnitude and sign-change results are free
# inputs, and so are the abort, slot-free and pool inputs (a grant only follows a request of its
# half). Code blocks load into the half named with them, one at a time, and are held from the
# cycle after their last beat until their release. Each takes its graph, one of two lifting sizes,
# one of two rings, its early-termination and pool enables, up to 3 iterations and skip_thr 0 or 4
# freely on its first beat. One stream tag and column are watched, chosen freely.
#
# Layer skipping is a free choice. The script cuts each half's skip decision at a layer's first
# edge and the prefetch's left-out test from their rule, so any half may skip any layer that it
# reads, and layer 2 of BG1 may be left out of any stream iteration whose first read has issued.
# The properties must hold whichever layers are skipped or left out, and the first and the last
# layer of the order are never left out.
#
# 46 cycles hold a BG1 stream of one iteration and a stream change whose first reads pass the
# marks the old stream still holds, which scoreboard_cover.sby reaches at step 41. The read-side
# properties are also proved unbounded by scoreboard_issue.sby. The properties that need the real
# write pipeline (every write answers a read, a mark is cleared by its own write within 24 cycles)
# are proved here to this depth only. The stream, join and write-mask properties are proved by
# scoreboard_stream.sby.
#
# abc sweeps the model for equivalent nodes (&fraig -x) before bmc3, which takes about a fifth off
# the processor time to depth 46 (960 s against 1,180 s, both on one loaded machine).
[options]
mode bmc
depth 46

[engines]
abc &get; &fraig -x; &put; bmc3

[script]
read_slang -D FORMAL -D NRV_FREE_SKIP -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_half.v nrv_sched_block.v nrv_sched_issue.v nrv_sched_write.v nrv_layer_sched.v nrv_scoreboard_props.sv --top nrv_scoreboard_props
prep -top nrv_scoreboard_props
cutpoint w:u_sched.u_issue.skip_now w:u_sched.u_issue.out_ok
memory_map
opt -fast

[files]
rtl/common/nrv_defs.vh
formal/nrv_props_env.vh
formal/nrv_sched_rom_small.v
rtl/core/nrv_bg_rom.v
rtl/core/nrv_dec_shift_calc.v
rtl/core/nrv_sched_half.v
rtl/core/nrv_sched_block.v
rtl/core/nrv_sched_issue.v
rtl/core/nrv_sched_write.v
rtl/core/nrv_layer_sched.v
formal/nrv_scoreboard_props.sv
