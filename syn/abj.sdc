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

# PORT LOADS
# Every output is sized for the most that a neighbour's input can present. In layouts with no port
# load, the unit pins and wires that one unit output reaches came to 0.6 fF at the median and
# 36.6 fF at most (turbo_qf_req_o of abj_turbo_core into abj_ldpc_core, whose pins sit far from its
# logic), so every output takes 40 fF. A capacitance bound of 4 fF at the inputs instead asked
# abj_ldpc_core for a buffer at nearly every pin and left it unroutable, so the inputs carry no
# bound, and make pnr-top checks the real loads of the units side by side.
# The load applies to late paths and the limits only. Early paths keep no load at the ports,
# because a load delays the output and would ease its hold check against a neighbour that loads
# it less.
set port_load 40.0
set_load -max -pin_load $port_load [all_outputs]

# The library's slew limit stops at the output buffer, so a long wire from it to the pin went
# unchecked. The port gets a limit of its own, 20 ps under the library's 320 ps, for the slew
# that the receiving wire adds.
set_max_transition 300 [all_outputs]
