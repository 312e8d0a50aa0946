`verilator_config

// Skip the generated constant tables, whose every entry would become a coverage point per instance
coverage_off -file "*/rtl/core/nrv_bg_rom.v"
coverage_off -file "*/rtl/core/nrv_sched_rom.v"
