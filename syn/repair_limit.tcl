# HOLD BUFFER LIMIT
# A unit whose outputs leave straight from flops needs one or two hold
# buffers per output bit at BC, which in a small unit with wide ports can
# pass the resizer's default limit of 20% of its instances. The stages call
# the flow's repair_timing_helper, so the limit is raised there.
if { [info commands snr_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper snr_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    snr_flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
