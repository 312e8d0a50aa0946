# The level-index function compares (run + 1) << bit_index with 15 by >= instead of >. The left side is
# even for every run and bit index, so it never equals 15 and both comparisons agree and the function
# builds the same logic. The function feeds only the packed 5- and 4-bit groups, so both copies are cut
# down to those two vectors as outputs, with the two transfer controls they read made inputs, and the
# internal names are hidden so that eqy partitions at the ports alone. Everything removed is the same
# text in both copies. Both copies are read with slang, because Yosys's own Verilog front end took more
# than two processor minutes to elaborate the function.
[gold]
read_slang -I@GOLD@/rtl/common @GOLD@/rtl/rx/nrv_harq_compress.v --top nrv_harq_compress
prep -top nrv_harq_compress
memory
expose nrv_harq_compress/packed_5 nrv_harq_compress/packed_4
delete -output nrv_harq_compress/o:* nrv_harq_compress/packed_5 nrv_harq_compress/packed_4 %u %d
expose -input nrv_harq_compress/grp_final nrv_harq_compress/tail_mask
opt_clean -purge
rename -hide nrv_harq_compress/w:* nrv_harq_compress/x:* %d

[gate]
read_slang -I@GATE@/rtl/common @GATE@/rtl/rx/nrv_harq_compress.v --top nrv_harq_compress
prep -top nrv_harq_compress
memory
expose nrv_harq_compress/packed_5 nrv_harq_compress/packed_4
delete -output nrv_harq_compress/o:* nrv_harq_compress/packed_5 nrv_harq_compress/packed_4 %u %d
expose -input nrv_harq_compress/grp_final nrv_harq_compress/tail_mask
opt_clean -purge
rename -hide nrv_harq_compress/w:* nrv_harq_compress/x:* %d

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
