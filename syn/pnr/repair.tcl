# Timing repair settings of the layout flow

# Let repair add buffers up to the instance count
# Hold repair stops with RSZ-0060 once its buffers reach 20 percent of the
# instances, which a small unit with wide ports reaches before the 20 ps
# hold margin is met (msf_isched_launch: 654 buffers on 1,831 cells).
if {[info procs repair_timing_helper_flow] eq ""} {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper {args} {
    repair_timing_helper_flow {*}$args -max_buffer_percent 100
  }
}
