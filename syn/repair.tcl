# Timing repair settings

# Let hold repair add buffers past the resizer's default cap of 20% of the instances. Port inputs
# reach flops and macros with only the 50 ps minimum input delay, and in slv_hport the repair adds
# buffers for nearly half of its instances.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent $::env(SLV_MAX_BUFFER_PERCENT) {*}$args
  }
}
