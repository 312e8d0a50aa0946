# The replication count of the stride's zero fill grows past the address width, and the assignment to the
# 64-bit stride drops the extra bits again, so the stride keeps its value. The FIFOs and the parameter
# derivation, which the row does not touch, stay black boxes whose ports are matched.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_fifo.v @GOLD@/rtl/tx/nrv_tb_params.v
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_dispatch.v
prep -top nrv_dispatch
memory

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/common/nrv_fifo.v @GATE@/rtl/tx/nrv_tb_params.v
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_dispatch.v
prep -top nrv_dispatch
memory

# Yosys's own SAT solver starts faster than a SymbiYosys run on each of the many small partitions
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
