# The history update loop runs over slot 2 as well, but the history arrays have two entries, so the extra
# iteration writes out of range and Verilog drops those writes. The row changes only the writes of
# hist_new_reg and hist_old_reg in each half of g_skip, so both copies are cut down to those eight
# registers as outputs with the update, settled and block start signals that the loop reads made inputs,
# and the ROM and shift-calculation instances deleted. The internal names are hidden so that eqy
# partitions at the ports alone. Everything removed is the same text in both copies.
[gold]
read_verilog -sv -lib -I@GOLD@/rtl/common @GOLD@/rtl/core/nrv_bg_rom.v @GOLD@/rtl/core/nrv_dec_shift_calc.v
read_verilog -sv -I@GOLD@/rtl/common @GOLD@/rtl/core/nrv_sched_issue.v
prep -top nrv_sched_issue
memory
expose nrv_sched_issue/w:g_skip*.hist_*_reg*
delete -output nrv_sched_issue/o:* nrv_sched_issue/w:g_skip*.hist_*_reg* %d
expose -input nrv_sched_issue/upd_valid_reg nrv_sched_issue/upd_en_reg nrv_sched_issue/upd_slot_reg nrv_sched_issue/upd_row_reg nrv_sched_issue/w:g_skip*.settled_reg
delete nrv_sched_issue/t:nrv_bg_rom nrv_sched_issue/t:nrv_dec_shift_calc
opt_clean -purge
rename -hide nrv_sched_issue/w:* nrv_sched_issue/x:* %d

[gate]
read_verilog -sv -lib -I@GATE@/rtl/common @GATE@/rtl/core/nrv_bg_rom.v @GATE@/rtl/core/nrv_dec_shift_calc.v
read_verilog -sv -I@GATE@/rtl/common @GATE@/rtl/core/nrv_sched_issue.v
prep -top nrv_sched_issue
memory
expose nrv_sched_issue/w:g_skip*.hist_*_reg*
delete -output nrv_sched_issue/o:* nrv_sched_issue/w:g_skip*.hist_*_reg* %d
expose -input nrv_sched_issue/upd_valid_reg nrv_sched_issue/upd_en_reg nrv_sched_issue/upd_slot_reg nrv_sched_issue/upd_row_reg nrv_sched_issue/w:g_skip*.settled_reg
delete nrv_sched_issue/t:nrv_bg_rom nrv_sched_issue/t:nrv_dec_shift_calc
opt_clean -purge
rename -hide nrv_sched_issue/w:* nrv_sched_issue/x:* %d

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
