# Bounded proof of the reassembly records: order FIFO depth 4, two cores, up to two code blocks
# per job, 20 cycles from reset. The receive segmentation (nrv_seg_rx and its CRC units) is the
# real one. The dispatcher and the cores are stand-ins that follow their handshakes: order entries
# name a core and a half, and each core returns its code blocks in its own load order with the
# half on the stream. Proved to this depth: a marker closes its job only once every code block of
# the job has retired, records leave in job order, one per job, and something moves within 24
# cycles while every peer is ready, beside the properties of reassembly_retire.sby.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read -formal nrv_defs.vh nrv_fifo.v nrv_crc.v nrv_seg_rx.v nrv_reassembly.v nrv_reassembly_props.sv
prep -top nrv_reassembly_props

[files]
rtl/common/nrv_defs.vh
rtl/common/nrv_fifo.v
rtl/tx/nrv_crc.v
rtl/rx/nrv_seg_rx.v
rtl/rx/nrv_reassembly.v
formal/nrv_reassembly_props.sv
