+incdir+rtl/common
rtl/common/nrv_ram_1r1w.v
rtl/common/nrv_ram_1rw.v
rtl/common/nrv_fifo.v
rtl/common/nrv_fifo_ram.v
