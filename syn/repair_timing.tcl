# hold repair may insert buffers up to half the instance count instead of the flow's 20 %,
# because every input that goes straight into a flop is held against the whole clock
# insertion delay (see the minimum input delay in constraint.sdc)
if {[info procs repair_timing_stock] eq ""} {
  rename repair_timing_helper repair_timing_stock
  proc repair_timing_helper {args} {
    repair_timing_stock {*}$args -max_buffer_percent 50
  }
}
