# Port clock latency and timing repair after the clock tree.

# PORT CLOCK LATENCY
# The ports face flops of the neighbouring units, which hang on the same tree, so the virtual
# port clock takes the median clock arrival at this unit's own flops in place of the estimate of
# syn/abj.sdc. The flow's repair at this step is skipped, because it would run on the estimate.
set arrivals {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min]
  if {[string is double -strict $arrival]} {
    lappend arrivals $arrival
  }
}
if {[llength $arrivals] > 0} {
  set arrivals [lsort -real $arrivals]
  set latency [lindex $arrivals [expr {[llength $arrivals] / 2}]]
  set_clock_latency -source $latency [get_clocks clk_io]
  puts [format "port clock latency %.1f ps, the median of %d register clock pins" $latency [llength $arrivals]]
}

# REPAIR
# A unit cut from the top has thousands of short paths, and each needs the 50 ps of clock
# uncertainty in hold delay. The flow stops hold repair at a buffer count of 20% of the
# instances, which left some of them failing, so the limit here is 60%.
estimate_parasitics -placement
repair_timing -setup -setup_margin 0 -repair_tns 100 -verbose
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
