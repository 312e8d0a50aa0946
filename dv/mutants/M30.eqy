# The capture registers of the column write are loaded in more cycles, but they are read only in the
# cycle after a real capture. Four lanes stand in for the full width, which does not change the control.
[gold]
read_verilog -sv -DNRV_LANES=4 -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_ram_1r1w.v @GOLD@/rtl/core/nrv_dec_input.v
prep -top nrv_dec_input
flatten
memory

[gate]
read_verilog -sv -DNRV_LANES=4 -I@GATE@/rtl/common @GATE@/rtl/common/nrv_ram_1r1w.v @GATE@/rtl/core/nrv_dec_input.v
prep -top nrv_dec_input
flatten
memory

# Match ports, registers and the RAM words, and keep the mutated capture path inside one partition
[match nrv_dec_input]
gold-nomatch col_write_*
gate-nomatch col_write_*
gold-match *_reg*
gold-match u_buffer.g_model.*
gold-match s_load_*
gold-match ib_*
gold-match load_free
gold-match clk
gold-match rst_n
gold-nomatch *
gate-nomatch *

[strategy sby]
use sby
depth 4
