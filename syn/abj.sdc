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
