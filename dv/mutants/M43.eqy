# The replication count of the stride's zero fill grows past the address width, and the assignment to the
# stride drops the extra bits again, so the stride keeps its value. The row changes only the driver of
# harq_stride, whose one reader is iss_harq_stride_reg, so both copies are cut down to that register as an
# output with tbp and start_run, the signals it reads, made inputs. The register rather than the wire is
# the output because prep trims the wire's constant upper bits, so a wrong stride could change the port
# width and stop the proof before it runs. Everything removed is the same text in both copies. The cut
# keeps the proof to the assignment itself, where the whole dispatcher took thousands of partitions.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_fifo.v @GOLD@/rtl/tx/nrv_tb_params.v
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_dispatch.v
prep -top nrv_dispatch
memory
expose nrv_dispatch/iss_harq_stride_reg
delete -output nrv_dispatch/o:* nrv_dispatch/iss_harq_stride_reg %d
expose -input nrv_dispatch/tbp nrv_dispatch/start_run
delete nrv_dispatch/t:nrv_fifo nrv_dispatch/t:nrv_tb_params
opt_clean -purge

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/common/nrv_fifo.v @GATE@/rtl/tx/nrv_tb_params.v
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_dispatch.v
prep -top nrv_dispatch
memory
expose nrv_dispatch/iss_harq_stride_reg
delete -output nrv_dispatch/o:* nrv_dispatch/iss_harq_stride_reg %d
expose -input nrv_dispatch/tbp nrv_dispatch/start_run
delete nrv_dispatch/t:nrv_fifo nrv_dispatch/t:nrv_tb_params
opt_clean -purge

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
