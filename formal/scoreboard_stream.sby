# Bounded proof of the stream, join and write-mask rules of nrv_layer_sched at depth 40 (40 cycles
# from reset).
#
# Same model and abstraction as scoreboard.sby. Proved to this depth: every read of a half belongs
# to the code block that joined its slot last, in the running stream and with its graph and
# lifting size; joins happen only at a stream iteration's first read, from a held input buffer, in
# load order; the halves of a stream iteration stay fixed for all its reads, which follow the
# schedule except that they pass over whole layers that were left out; the first and the last layer
# of the order are never left out; a stream starts only
# when every code block of the stream before it has issued its known last iteration or has been
# decided; a half's write mask is taken at the first write of a stream iteration and lasts for it
# (an abort masks from the next layer); a code block with early termination writes an iteration
# only after the decision of the previous one; and no posterior, sign, minimum-memory or
# hard-decision write enable of a masked half or of a half that skips the layer.
#
# The model is that of scoreboard.sby with the two-layer BG1 table (13 edges) and without the free
# choice of skipping, and every code block has skip_thr 0 (NRV_SKIP_OFF). The script cuts the skip
# decision, the hold and the left-out test, which are then assumed off as skip_thr 0 makes them, so
# the skipping logic behind them leaves the model. No code block reaches iteration 4 in any case, so no layer is skipped or left out.
#
# 40 cycles hold a stream change after a code block of the other graph or lifting size waited
# (step 25 in scoreboard_cover.sby), a join in stream iteration 2 (step 29) and a first write held
# for a decision (step 31), with room for the writes that follow.
#
# abc sweeps the model for equivalent nodes (&fraig -x) before bmc3, which takes about a third off
# the processor time to depth 40 (610 s against 940 s, both on one loaded machine).
[options]
mode bmc
depth 40

[engines]
abc &get; &fraig -x; &put; bmc3

[script]
read_slang -D FORMAL -D NRV_STREAM -D NRV_SKIP_OFF -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_half.v nrv_sched_block.v nrv_sched_issue.v nrv_sched_write.v nrv_layer_sched.v nrv_scoreboard_props.sv --top nrv_scoreboard_props
prep -top nrv_scoreboard_props
cutpoint w:u_sched.u_issue.skip_now w:u_sched.u_issue.skip_hold w:u_sched.u_issue.leave_ok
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
