# The cleared default of the published parameters is overwritten field by field in the same block, and the
# fields cover every bit of the bus, so the default never reaches a flip-flop.
[gold]
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/tx/nrv_seq_div.v @GOLD@/rtl/tx/nrv_tb_params.v
prep -top nrv_tb_params
flatten

[gate]
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/tx/nrv_seq_div.v @GATE@/rtl/tx/nrv_tb_params.v
prep -top nrv_tb_params
flatten

# Yosys's own SAT solver starts faster than a SymbiYosys run on each of the many small partitions
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
