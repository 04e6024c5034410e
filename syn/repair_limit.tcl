# A unit input that feeds a register or a RAM write port directly needs up to
# about 200 ps of hold delay against the clock insertion delay inside the unit.
# The default cap of 20% new buffers stops the memory port's hold repair half
# way, so the cap is raised to half of the instance count.
rename repair_timing_helper bz_repair_timing_helper
proc repair_timing_helper {args} {
  bz_repair_timing_helper -max_buffer_percent 50 {*}$args
}
