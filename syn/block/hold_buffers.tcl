# A block whose inputs go straight to flops needs a hold buffer on nearly every
# input bit once the clock tree is built, which passes the resizer's default
# cap of 20% of the instance count. The cap is raised for every repair step.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock -max_buffer_percent 100 {*}$args
}
