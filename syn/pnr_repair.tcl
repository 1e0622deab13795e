# Timing repair allowance

# Let the repair add buffers up to half the cell count. The flow stops at a
# fifth, but with the 50 ps uncertainty and the hold margin nearly every flop
# of a unit takes a hold buffer at the fast corner.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper {args} {
  flow_repair_timing_helper -max_buffer_percent 50 {*}$args
}
