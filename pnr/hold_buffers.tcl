# Hold repair after clock tree synthesis and global routing may add buffers
# up to the design's own instance count. With the flow's default of 20%, a
# RAM wrapper stopped with -133 ps left, because its macro clock pins sit at
# the end of long clock wires and get the clock about 150 ps after the
# registers that write them, and every macro data pin needs several buffers.
if {[info procs repair_timing_helper_stock] eq ""} {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper {args} {
    repair_timing_helper_stock {*}$args -max_buffer_percent 100
  }
}
