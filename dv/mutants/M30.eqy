# The capture registers of the column write are loaded in more cycles, but they are read only in the
# cycle after a real capture. The row changes only the enable of col_write_pend_sel_reg and
# col_write_pend_addr_reg, whose one reader is the pair col_write_sel_reg and col_write_addr_reg, so both
# copies are cut down to that pair as outputs with the capture condition and the column position made
# inputs, and the RAM instance deleted. The keep attributes are removed so that the purge can drop the
# lane registers. The cut is made ahead of prep because optimizing the quantizer and the lanes first
# costs most of the read, and four lanes stand in for the full width to shorten the elaboration, since
# the cut removes the lanes anyway. The internal names are hidden so that eqy partitions at the ports alone.
# Everything removed is the same text in both copies.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_ram_1r1w.v
read_verilog -sv -DNRV_LANES=4 -I@GOLD@/rtl/common @GOLD@/rtl/core/nrv_dec_input.v
hierarchy -top nrv_dec_input
proc
expose nrv_dec_input/col_write_sel_reg nrv_dec_input/col_write_addr_reg
delete -output nrv_dec_input/o:* nrv_dec_input/col_write_sel_reg nrv_dec_input/col_write_addr_reg %u %d
expose -input nrv_dec_input/assemble nrv_dec_input/col_end nrv_dec_input/col_sel_reg nrv_dec_input/col_count_reg
delete nrv_dec_input/t:nrv_ram_1r1w
setattr -unset keep nrv_dec_input/c:*
opt_clean -purge
prep -top nrv_dec_input
rename -hide nrv_dec_input/w:* nrv_dec_input/x:* %d

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/common/nrv_ram_1r1w.v
read_verilog -sv -DNRV_LANES=4 -I@GATE@/rtl/common @GATE@/rtl/core/nrv_dec_input.v
hierarchy -top nrv_dec_input
proc
expose nrv_dec_input/col_write_sel_reg nrv_dec_input/col_write_addr_reg
delete -output nrv_dec_input/o:* nrv_dec_input/col_write_sel_reg nrv_dec_input/col_write_addr_reg %u %d
expose -input nrv_dec_input/assemble nrv_dec_input/col_end nrv_dec_input/col_sel_reg nrv_dec_input/col_count_reg
delete nrv_dec_input/t:nrv_ram_1r1w
setattr -unset keep nrv_dec_input/c:*
opt_clean -purge
prep -top nrv_dec_input
rename -hide nrv_dec_input/w:* nrv_dec_input/x:* %d

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
