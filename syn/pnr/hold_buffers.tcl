# Buffer limit of the resizer's timing repair, raised to 40 % of instances
# The default of 20 % stops hold repair of a small unit whose inputs feed
# flops directly, since each such input needs about two hold buffers.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 40
}
