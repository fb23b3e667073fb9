# Units with hundreds of registered ports need a hold buffer on most of them,
# more than the resizer's default limit of 20 % of the instances, so every
# repair that the flow runs after the clock tree gets a higher limit.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent 50
  }
}
