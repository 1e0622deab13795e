# Timing repair allowance

# Let the repair add buffers up to half the cell count. The flow stops at a
# fifth, and a unit that is mostly enabled registers needs about one hold
# buffer per flop, because each flop feeds its own value back through a mux
# and the 50 ps uncertainty leaves that loop short at the fast corner.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper {args} {
  flow_repair_timing_helper -max_buffer_percent 50 {*}$args
}
