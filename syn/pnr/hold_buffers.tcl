# Hold repair with more buffers
# Almost every flop of ftd_sync_boundary takes its D input from a port, so
# each needs its own hold buffers, more than the resizer's default share of
# 20 % of the instances.
rename repair_timing_helper repair_timing_helper_default
proc repair_timing_helper { args } {
  repair_timing_helper_default {*}$args -max_buffer_percent 100
}
