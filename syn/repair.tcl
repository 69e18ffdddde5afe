# Timing repair settings

# Let hold repair add buffers past the resizer's default cap of 20% of the instances. Every short
# path at the fast corner must also cover the 50 ps clock uncertainty, and a unit's hold repair
# can take over a third of its instance count in buffers.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent $::env(SLV_MAX_BUFFER_PERCENT) {*}$args
  }
}
