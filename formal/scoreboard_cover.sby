# Reachability of the scoreboard and stream cases within the depth of scoreboard.sby, in the same
# model and abstraction, with skip_thr 0 and the skipping logic cut as in scoreboard_stream.sby. The
# points, with the step at which each is reached: a stalled read (15), a stream restarted at layer 0
# (15), a layer drained with a half's writes off (18), a forward of the posterior formed in the
# cycle of the read (22), a read of one half stalled on the other half's mark (24), a forward of
# the posterior written the cycle before (25), a stream change after a code block of the other
# graph or lifting size waited, with no abort (25), a join in stream iteration 2 beside a running
# code block (25 to 29), a first write held for a decision (31), a mark 16 cycles old (40) and a
# read of a new stream that passes a mark of the old one (41). The run stops once every point is
# reached, so the depth of 46 leaves five cycles of margin.
#
# With -D NRV_FREE_SKIP in place of -D NRV_SKIP_OFF and the cut of scoreboard.sby, the same run
# also reaches a half that skips a layer its partner reads (13) and a layer left out (14), so the
# free choice of scoreboard.sby is not vacuous. That run took about 17 processor minutes with
# the word-level engine and is not part of make formal.
#
# The engine solves the gate-level model that sby synthesizes with abc and leaves the model's
# functions of the state to the solver instead of unrolling them (--syn --nounroll), because
# yices then needs about half the processor time. No VCD is written, because a pass needs only
# the witness of each trace. To depth 26 the two changes take the run from 93 s to 34 s, and the
# full run reaches step 41 in under 6 processor minutes, both on one loaded machine.
[options]
mode cover
depth 46
vcd off

[engines]
smtbmc --syn --nounroll yices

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
