# A partition whose ports feed many flops directly is checked for hold against an ideal launch
# clock and a capture clock propagated through the tree, so its hold repair after CTS can need
# more buffers than the default limit of 20% of the instances. The limit is raised to 60%.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent 60 {*}$args
}
