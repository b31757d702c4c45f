# Timing repair limits

# Raise the buffer cap of every timing repair from a fifth of the instance count to the instance
# count. Each port that reaches a flop through no logic needs hold buffers of its own, and
# kw_ingress has about 3,000 such ports for about 11,000 instances.
if {[info procs kw_repair_timing_helper] eq ""} {
  rename repair_timing_helper kw_repair_timing_helper
  proc repair_timing_helper {args} {
    kw_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
