# Reachability of the scoreboard cases within the depth of scoreboard.sby: a stalled read, both
# forwarding paths, a block start and a read of the new block while the other slot still holds
# marks, and a stalled read of the new block while the old block writes the same column. Same
# model and abstraction. The run stops once every point is reached. The last one, the stall on
# the old block's write, is reached at step 43, so the depth leaves three cycles of margin.
[options]
mode cover
depth 46

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_block.v nrv_sched_issue.v nrv_sched_write.v nrv_layer_sched.v nrv_scoreboard_props.sv --top nrv_scoreboard_props
prep -top nrv_scoreboard_props
memory_map
opt -fast

[files]
rtl/common/nrv_defs.vh
formal/nrv_props_env.vh
formal/nrv_sched_rom_small.v
rtl/core/nrv_bg_rom.v
rtl/core/nrv_dec_shift_calc.v
rtl/core/nrv_sched_block.v
rtl/core/nrv_sched_issue.v
rtl/core/nrv_sched_write.v
rtl/core/nrv_layer_sched.v
formal/nrv_scoreboard_props.sv
