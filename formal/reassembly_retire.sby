# Unbounded proof that every order entry retires exactly one code block from the core it names,
# one core at a time, and that no record overtakes its job's marker, with the stand-ins of
# reassembly.sby. reassembly_order.sby builds on these properties. The proof takes seconds.
[options]
mode prove

[engines]
abc pdr

[script]
read -formal -D NRV_RETIRE_ONLY nrv_defs.vh nrv_fifo.v nrv_crc.v nrv_seg_rx.v nrv_reassembly.v nrv_reassembly_props.sv
prep -top nrv_reassembly_props

[files]
rtl/common/nrv_defs.vh
rtl/common/nrv_fifo.v
rtl/tx/nrv_crc.v
rtl/rx/nrv_seg_rx.v
rtl/rx/nrv_reassembly.v
formal/nrv_reassembly_props.sv
