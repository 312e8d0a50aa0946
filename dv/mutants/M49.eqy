# The level-index function compares (run + 1) << bit_index with 15 by >= instead of >. The left side is
# even for every run and bit index, so it never equals 15 and both comparisons agree and the function
# builds the same logic.
[gold]
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_harq_compress.v
prep -top nrv_harq_compress
memory

[gate]
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_harq_compress.v
prep -top nrv_harq_compress
memory

# Yosys's own SAT solver starts faster than a SymbiYosys run on each of the many small partitions
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
