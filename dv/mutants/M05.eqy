# The output data register is loaded in more cycles, but only while rd_valid is about to fall, so the
# data is compared only while rd_valid is high, as every client reads it. A small landing buffer and
# short bursts stand in for the shipped sizes, which do not change the output stage.
[gold]
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/common/nrv_fifo.v @GOLD@/rtl/common/nrv_ram_1r1w.v @GOLD@/rtl/common/nrv_fifo_ram.v @GOLD@/rtl/sys/nrv_dma_burst.v @GOLD@/rtl/sys/nrv_dma_rd_chan.v @GOLD@/dv/mutants/nrv_dma_rd_chan_observed.v
prep -top nrv_dma_rd_chan_observed
flatten
memory

[gate]
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/common/nrv_fifo.v @GATE@/rtl/common/nrv_ram_1r1w.v @GATE@/rtl/common/nrv_fifo_ram.v @GATE@/rtl/sys/nrv_dma_burst.v @GATE@/rtl/sys/nrv_dma_rd_chan.v @GOLD@/dv/mutants/nrv_dma_rd_chan_observed.v
prep -top nrv_dma_rd_chan_observed
flatten
memory

# Match ports and registers, and keep the mutated output register inside one partition
[match nrv_dma_rd_chan_observed]
gold-nomatch u_chan.out_data_reg
gate-nomatch u_chan.out_data_reg
gold-match u_chan.*_reg*
gold-match u_chan.*.mem
gold-match u_chan.*.g_model.*
gold-match req_*
gold-match rd_*
gold-match burst_*
gold-match land_*
gold-match run
gold-match clk
gold-match rst_n
gold-nomatch *
gate-nomatch *

[strategy sby]
use sby
depth 4
