# Hold repair with a larger buffer limit, sourced before CTS and global route

# nh_dc_ctl carries hundreds of bits from port to flop and from flop to flop
# without logic, and at the fast corner each needs hold buffers. Its repair
# ran into repair_timing's default limit of 20 % new buffers with 0.6 ps of
# hold left, so the limit is raised per design (NH_MAX_BUFFER_PERCENT).
if { [info procs nh_repair_timing_helper] eq "" } {
  rename repair_timing_helper nh_repair_timing_helper
  proc repair_timing_helper { args } {
    nh_repair_timing_helper {*}$args -max_buffer_percent $::env(NH_MAX_BUFFER_PERCENT)
  }
}
