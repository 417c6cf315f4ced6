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

# PORT CLOCK
# Port delays are taken from a virtual copy of the clock that arrives late. A unit's ports face
# flops of the neighbouring units, whose clock comes through the same tree as the unit's own
# flops, so an input against the ideal edge would need the whole insertion delay in hold delay.
# 80 ps is the estimate until the clock tree exists. After it, syn/post_cts.tcl counts the port
# delays from the clock's arrival at the unit's median register clock pin instead.
set io_latency 80
create_clock -name clk_io -period $period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_uncertainty 50 [get_clocks clk_io]

# PORT DELAYS
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max [expr {0.3 * $period}] $inputs
set_input_delay -clock clk_io -min 50 $inputs
set_output_delay -clock clk_io -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk_io -min -20 [all_outputs]
