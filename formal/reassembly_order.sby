# Unbounded proof, by k-induction, that every code block taken from a core comes from the half
# its order entry names, and that code blocks retire strictly in dispatch order, each exactly once.
#
# Same stand-ins as reassembly.sby, with the dispatch number of each code block kept beside its
# order entry and its entry in the core stand-in. The retirement rules that reassembly_retire.sby
# proves unbounded (one core at a time, one code block per code-block entry, from the core the entry
# names) are assumed here. The strengthening invariant in nrv_reassembly_props.sv ties the order
# FIFO's code-block entries to the stand-in cores' entries, in order per core and numbered on from
# the next code block to retire. The proof takes seconds.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read -formal -D NRV_ORDER nrv_defs.vh nrv_fifo.v nrv_crc.v nrv_seg_rx.v nrv_reassembly.v nrv_reassembly_props.sv
prep -top nrv_reassembly_props

[files]
rtl/common/nrv_defs.vh
rtl/common/nrv_fifo.v
rtl/tx/nrv_crc.v
rtl/rx/nrv_seg_rx.v
rtl/rx/nrv_reassembly.v
formal/nrv_reassembly_props.sv
