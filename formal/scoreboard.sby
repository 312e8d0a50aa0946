# Bounded proof of the column scoreboard in nrv_layer_sched at depth 46 (46 cycles from reset).
#
# The scheduler is taken whole, with 13 BG1 and 5 BG2 edges per iteration from the two-layer
# tables of nrv_sched_rom_small.v in place of the generated schedule. The datapath is cut away,
# so RAM contents and posterior values are not modelled. Its parity and sign-change results are
# free inputs, and so are the block parameters, the load, abort and slot-free inputs and the pool
# answer (a grant only follows a request). One slot and column are watched, chosen freely.
#
# 46 cycles hold a BG1 block of one iteration and the first layers of a BG2 block that starts
# while the last BG1 layer still writes (see scoreboard_cover.sby). The read-side properties are
# also proved unbounded by scoreboard_issue.sby. The properties that need the real write pipeline
# (every write answers a read, a mark is cleared by its own write within a bound, a new block finds
# its slot clean, the other slot is idle at a finish) are proved here to this depth only.
#
# The AIG engine reaches depth 46 in 8 to 11 processor minutes, against about 25 for smtbmc with
# yices on the same model.
[options]
mode bmc
depth 46

[engines]
abc bmc3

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
