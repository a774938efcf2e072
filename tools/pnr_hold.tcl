# ============================================================================
# pnr_hold.tcl
# Hold repair without a cap on its buffers
# ============================================================================

# Outputs must hold their data as long as the inputs of the neighbours assume,
# so a unit with thousands of port bits needs hold buffers on most of them,
# and the repair's default cap of 20 % more cells stops it early. The flow's
# repair calls get a cap of 100 % that only warns, and the report's hold
# check still fails on every end that remains.
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 100 -warn_on_max_buffer_count {*}$args
  }
}
