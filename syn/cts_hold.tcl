# The port budgets assume that the tree of the launching partition adds 60 ps at the fast corner, and a
# large partition's own tree adds far more, so its ports that feed flops directly need hold buffers for the
# difference. In vdf_mul_glue that is more than the flow's limit of 20% of the instances, so the limit is
# raised to 60%.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent 60 {*}$args
}
