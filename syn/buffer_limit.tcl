# Timing repair in the flow may add as many buffers as the block needs
#
# The resizer stops at 20% more instances by default. Every input has a
# minimum delay of 0 ps, so after the clock tree each path from a port to a
# flop needs hold buffers worth the clock insertion delay, and a small block
# with many inputs needs more than that share (aqf_core_fatal_drop stopped
# at CTS with RSZ-0060). Sourced before CTS and global route.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
