# CLOCK
set period 2500
set clock_port [get_ports -quiet clk_i]
if {[llength $clock_port] > 0} {
  create_clock -name clk_i -period $period $clock_port
} else {
  # A block without a clock port, such as the row rotator, is timed between virtual registers.
  create_clock -name clk_i -period $period
}
set_clock_uncertainty 50 [get_clocks clk_i]

# PORT DELAYS
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {0.3 * $period}] $inputs
set_input_delay -clock clk_i -min 50 $inputs
set_output_delay -clock clk_i -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk_i -min -20 [all_outputs]

# RESET REMOVAL
# Every unit takes rst_ni from the top's reset synchronizer, a flop on the same clock tree as the
# unit's own flops. At a unit's port the removal check sees that edge against an ideal clock, and
# hold repair then chains buffers in front of every reset pin until it reaches its limit. The
# removal check of the synchronized reset is therefore made at the top, where both ends have a
# propagated clock, and only recovery is checked here.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_false_path -hold -from $reset_port
}
