-f rtl/common.f
rtl/core/nrv_bg_rom.v
rtl/core/nrv_cyclic_shift.v
rtl/core/nrv_dec_cnu.v
rtl/core/nrv_dec_core.v
rtl/core/nrv_dec_datapath.v
rtl/core/nrv_dec_half.v
rtl/core/nrv_dec_input.v
rtl/core/nrv_dec_output.v
rtl/core/nrv_dec_shift_calc.v
rtl/core/nrv_sched_half.v
rtl/core/nrv_sched_block.v
rtl/core/nrv_sched_issue.v
rtl/core/nrv_sched_write.v
rtl/core/nrv_layer_sched.v
rtl/core/nrv_sched_rom.v
