# Bounded proof of the reassembly order: order FIFO depth 4, two cores, up to
# two code blocks per job, 20 cycles from reset. The seg_rx datapath is replaced
# by a stand-in with the same handshakes.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read -formal nrv_defs.vh nrv_fifo.v nrv_seg_rx_stub.sv nrv_reassembly.v nrv_reassembly_props.sv
prep -top nrv_reassembly_props

[files]
rtl/common/nrv_defs.vh
rtl/common/nrv_fifo.v
formal/nrv_seg_rx_stub.sv
rtl/rx/nrv_reassembly.v
formal/nrv_reassembly_props.sv
