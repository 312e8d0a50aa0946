# The replication count of the read request length's zero fill grows past the length width, and the
# assignment drops the extra bits again, so the length keeps its value. The FIFOs, which the row does not
# touch, stay black boxes whose ports are matched.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_fifo.v
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_harq_combine.v
prep -top nrv_harq_combine
memory

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/common/nrv_fifo.v
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_harq_combine.v
prep -top nrv_harq_combine
memory

# Yosys's own SAT solver starts faster than a SymbiYosys run on each of the many small partitions
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
