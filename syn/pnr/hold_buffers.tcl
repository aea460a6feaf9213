# Hold repair may add buffers up to 100 % of the unit's instances, not the
# default 20 %. In a RAM wrapper every macro pin is fed straight from a port
# with the 20 ps minimum input delay of the SDC against a hold time of about
# 50 ps, and the wrapper has few other cells, so the default limit stopped
# the repair with pins still failing (RSZ-0060).
if { [info commands tf_stock_repair_timing_helper] eq "" } {
  rename repair_timing_helper tf_stock_repair_timing_helper
  proc repair_timing_helper { args } {
    tf_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
