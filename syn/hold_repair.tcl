# Hold repair with a larger buffer allowance

# Let timing repair insert hold buffers up to NRV_HOLD_BUFFER_PERCENT of the
# instances instead of 20 %, because a unit whose ports pass straight through
# it needs a delay buffer on every such bit
if {[info commands nrv_repair_timing_helper] == ""} {
  rename repair_timing_helper nrv_repair_timing_helper
  proc repair_timing_helper { args } {
    nrv_repair_timing_helper {*}$args -max_buffer_percent $::env(NRV_HOLD_BUFFER_PERCENT)
  }
}
