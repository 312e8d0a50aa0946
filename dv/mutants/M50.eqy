# The replication count of the read request length's zero fill grows past the length width, and the
# assignment drops the extra bits again, so the length keeps its value. The row changes only the driver
# of m_harq_rd_req_len, so both copies are cut down to that port with bytes_reg, the one signal it reads, made
# an input. Everything removed is the same text in both copies. The cut keeps the proof to the assignment
# itself, where the whole combiner took thousands of partitions.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_fifo.v
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_harq_combine.v
prep -top nrv_harq_combine
memory
delete -output nrv_harq_combine/o:* nrv_harq_combine/m_harq_rd_req_len %d
expose -input nrv_harq_combine/bytes_reg
delete nrv_harq_combine/t:nrv_fifo
opt_clean -purge

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/common/nrv_fifo.v
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_harq_combine.v
prep -top nrv_harq_combine
memory
delete -output nrv_harq_combine/o:* nrv_harq_combine/m_harq_rd_req_len %d
expose -input nrv_harq_combine/bytes_reg
delete nrv_harq_combine/t:nrv_fifo
opt_clean -purge

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
