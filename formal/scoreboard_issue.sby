# Unbounded proof of the column scoreboard in the read issue stage, by k-induction at depth 20.
#
# The block control (nrv_sched_block) and the read issue (nrv_sched_issue) are taken whole, with
# the 13-edge BG1 and 5-edge BG2 tables of nrv_sched_rom_small.v. The write pipeline is cut away:
# the formed write (slot and column) is a free input, assumed only for a read that still waits for
# its write, and the write-back stage follows it by one cycle. scoreboard.sby proves that
# assumption of the real write pipeline to depth 46, and the simulation checker checks it at full
# size. The write side's decisions, pool answers and block parameters are free.
#
# Proved for any watched slot and column: a mark is set exactly while a read waits for its write,
# a column is never read twice before its write, an input-buffer read finds no mark, a stalled
# read waits on its own mark, and the forwarding selects pick the write of the read's own slot and
# column. The strengthening invariants in nrv_issue_props.sv tie the edges in flight to the
# schedule table and to the next index to issue, bound the read iteration, and keep columns not
# yet read in iteration 1 free of marks.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_block.v nrv_sched_issue.v nrv_issue_props.sv --top nrv_issue_props
prep -top nrv_issue_props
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
formal/nrv_issue_props.sv
