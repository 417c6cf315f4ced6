# Port delays on the clock tree and timing repair after it.

# PORT DELAYS ON THE TREE
# The ports face flops of the neighbouring units, which hang on the same tree, so from here on the
# port delays count from the clock's arrival at this unit's median register clock pin, in place of
# the virtual clock of syn/abj.sdc. A reference pin follows the tree at every corner, where one
# source latency would fit one corner only and leave the other to hold repair. The flow's repair
# at this step is skipped, because it would run on the estimate.
set arrivals {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min]
  if {[string is double -strict $arrival]} {
    lappend arrivals [list $arrival $pin]
  }
}
if {[llength $arrivals] > 0} {
  set arrivals [lsort -real -index 0 $arrivals]
  lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] arrival reference
  set period [get_property [get_clocks clk_i] period]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  # Same delays as syn/abj.sdc, only the clock edge moves.
  unset_input_delay -clock clk_io $inputs
  unset_output_delay -clock clk_io $outputs
  set_input_delay -clock clk_i -reference_pin $reference -max [expr {0.3 * $period}] $inputs
  set_input_delay -clock clk_i -reference_pin $reference -min 50 $inputs
  set_output_delay -clock clk_i -reference_pin $reference -max [expr {0.3 * $period}] $outputs
  set_output_delay -clock clk_i -reference_pin $reference -min -20 $outputs
  puts [format "port delays from %s, the median of %d register clock pins (%.1f ps)" \
    [get_full_name $reference] [llength $arrivals] $arrival]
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
