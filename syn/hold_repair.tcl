# sourced before clock tree synthesis and global routing of a unit that sets
# PD_MAX_BUFFER_PERCENT, to let timing repair insert more buffers than the
# tool's default of 20% of the instances
rename repair_timing_helper repair_timing_helper_default
proc repair_timing_helper { args } {
  repair_timing_helper_default {*}$args -max_buffer_percent $::env(PD_MAX_BUFFER_PERCENT)
}
