# Unbounded proof of the column scoreboard in the read issue stage, by k-induction at depth 20.
#
# The stream control with both halves (nrv_sched_block, nrv_sched_half) and the read issue
# (nrv_sched_issue) are taken whole, with the 13-edge BG1 and 5-edge BG2 tables of
# nrv_sched_rom_small.v and the input-buffer stand-in of scoreboard.sby. The write pipeline is cut
# away: the formed write (stream tag, column, halves and slots) is a free input, assumed only for a
# read that still waits for its write, the write-back stage follows it by one cycle, and a stream
# iteration is decided only after its last read. scoreboard.sby proves both assumptions of the real
# write pipeline to depth 46, and the simulation checker checks the first at full size. The write
# side's decisions, Q-buffer frees, layer retirements, stalls, pool answers and block parameters
# are free.
#
# Proved for any watched stream tag and column: a mark is set exactly while a read of its stream
# waits for its write, a column is never read twice in a stream before its write, a stalled read
# waits on a mark of its own stream, a new stream starts on a tag without marks, and each half's
# forwarding selects pick the write of its own code block and column, with the write enable on.
# Also proved: every read of a stream iteration after its first carries the halves, slots,
# iterations and join flags of the first, and code blocks join only at a stream iteration's first
# read.
# The strengthening invariants in nrv_issue_props.sv tie the edges in flight to the schedule table
# and to the next index to issue, tie the layer and stream-iteration flags to that index, tie the
# latched halves of the stream iteration to its last read, and keep the idle tag free of new marks.
#
# No code block reaches iteration 4 here, so no layer is skipped or left out and the reads follow
# the schedule one edge after another, as the invariants require. Only the scoreboard proof takes
# skipping as a free choice, and the stream and cover proofs run with skip_thr 0.
#
# The proof takes about a processor minute.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I. nrv_sched_rom_small.v nrv_bg_rom.v nrv_dec_shift_calc.v nrv_sched_half.v nrv_sched_block.v nrv_sched_issue.v nrv_issue_props.sv --top nrv_issue_props
prep -top nrv_issue_props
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
formal/nrv_issue_props.sv
