# Reachability of the scoreboard and stream cases within the depth of scoreboard.sby, in the same
# model and abstraction. The points, with the step at which each is reached: a stalled read (15), a
# stream restarted at layer 0 (15), a layer drained with a half's writes off (18), a forward of the
# posterior formed in the cycle of the read (22), a read of one half stalled on the other half's
# mark (24), a forward of the posterior written the cycle before (25), a stream change after a code
# block of the other graph or lifting size waited, with no abort (25), a join in stream iteration 2
# beside a running code block (29), a first write held for a decision (31), a mark 16 cycles old (40)
# and a read of a new stream that passes a mark of the old one (41). The run stops once every point
# is reached, so the depth of 46 leaves five cycles of margin.
[options]
mode cover
depth 46

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NRV_STREAM -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_half.v nrv_sched_block.v nrv_sched_issue.v nrv_sched_write.v nrv_layer_sched.v nrv_scoreboard_props.sv --top nrv_scoreboard_props
prep -top nrv_scoreboard_props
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
