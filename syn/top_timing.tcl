# INPUTS
set corner      $::env(ABJ_CORNER)
set figures_file $::env(ABJ_FIGURES)
set limits_file $::env(ABJ_LIMITS)
set paths_file  $::env(ABJ_PATHS)
set start_ms    [clock milliseconds]

# LIBRARIES AND NETLISTS
# Every unit is its routed netlist with its own extraction. The wires between the units are not
# built, so they count as ideal: a net that crosses a unit border keeps the extracted wires of
# the units on each side, with no wire and no delay between the unit pins.
foreach lib $::env(ABJ_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(ABJ_TOP_NETLIST)
set units {}
set unit_list [open $::env(ABJ_UNITS)]
foreach line [split [read $unit_list] "\n"] {
  if {[llength $line] == 4} {
    lassign $line path module netlist parasitics
    read_verilog $netlist
    dict set units $path $parasitics
  } elseif {[llength $line] != 0} {
    error "top timing: $::env(ABJ_UNITS): line not read: $line"
  }
}
close $unit_list
if {![link_design abj_top -no_black_boxes]} {
  error "top timing: abj_top does not link, a cell is neither a unit netlist nor a library cell"
}

# PARASITICS
# The ideal wires between the units come last. Each joins the unit pins of one net, so that the
# wires of both units time as one net.
dict for {path parasitics} $units {
  read_spef -path $path $parasitics
}
read_spef $::env(ABJ_TOP_PARASITICS)

# CONSTRAINTS
# The constraints give the top's own outputs the load and slew limit of a unit's outputs. A unit
# border is a hierarchical pin here, so the pins and wires of the units on both sides are its load.
read_sdc $::env(ABJ_SDC)

# CLOCK
set clock [get_clocks clk_i]
set clock_port [get_ports clk_i]
set_propagated_clock $clock
set period [get_property $clock period]

proc unit_of {name units} {
  set parts [split $name /]
  for {set depth 1} {$depth < [llength $parts]} {incr depth} {
    set path [join [lrange $parts 0 [expr {$depth - 1}]] /]
    if {[dict exists $units $path]} {
      return $path
    }
  }
  return ""
}

# Median register clock pin of each unit, with its arrival, as syn/post_cts.tcl picks its
# reference pin.
proc unit_medians {units} {
  set arrivals [dict create]
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_min]
    set unit [unit_of [get_full_name $pin] $units]
    if {$unit eq ""} {
      error "top timing: register clock pin [get_full_name $pin] lies in no unit"
    }
    if {[string is double -strict $arrival]} {
      dict lappend arrivals $unit [list $arrival $pin]
    }
  }
  set medians [dict create]
  foreach unit [dict keys $units] {
    if {![dict exists $arrivals $unit]} {
      error "top timing: no clocked register in $unit"
    }
    set sorted [lsort -real -index 0 [dict get $arrivals $unit]]
    dict set medians $unit [list [llength $sorted] {*}[lindex $sorted [expr {[llength $sorted] / 2}]]]
  }
  return $medians
}

# TOP CLOCK TREE
# The top's clock tree is not built either. It is taken as a tree that brings the clock to the
# median register clock pin of every unit at one time. With no delay from clk_i into the units,
# the latest median is found, and each unit's clock input pins then get the delay by which its
# median is earlier.
set roots [dict create]
dict for {path parasitics} $units {
  set pins [get_pins -quiet -of_objects [get_nets -quiet $path/clk_i] -filter "direction == input"]
  if {[llength $pins] == 0} {
    error "top timing: the clock input of $path reaches no cell"
  }
  dict set roots $path $pins
  set_assigned_delay -net -from $clock_port -to $pins 0
}
set medians [unit_medians $units]
set latest ""
dict for {path median} $medians {
  lassign $median count arrival pin
  if {$latest eq "" || $arrival > $latest} {
    set latest $arrival
  }
}
set clock_lines {}
dict for {path median} $medians {
  lassign $median count arrival pin
  set delay [expr {$latest - $arrival}]
  set_assigned_delay -net -from $clock_port -to [dict get $roots $path] $delay
  lappend clock_lines [list $path $count $arrival $delay $pin]
}

# PORT DELAYS
# The delays of syn/abj.sdc, against the clock at the median pin of the unit behind the port, as
# syn/post_cts.tcl sets them in that unit. Where a port reaches several units, the median pin
# that the clock reaches last on the late side is taken, which is the harder case for setup
# into an input and for hold at an output.
set groups [dict create]
set port_list [open $::env(ABJ_PORTS)]
foreach line [split [read $port_list] "\n"] {
  if {[llength $line] == 0} continue
  set reference ""
  foreach path [lrange $line 1 end] {
    if {![dict exists $medians $path]} {
      error "top timing: $::env(ABJ_PORTS): $path is no unit"
    }
    set pin [lindex [dict get $medians $path] 2]
    if {$reference eq "" || [get_property $pin arrival_max_rise] > [get_property $reference arrival_max_rise]} {
      set reference $pin
    }
  }
  set port [get_ports [lindex $line 0]]
  if {$reference eq "" || [llength $port] != 1} {
    error "top timing: $::env(ABJ_PORTS): line not read: $line"
  }
  if {[get_full_name $port] eq [get_full_name $clock_port]} {
    continue
  }
  dict lappend groups [get_full_name $reference] $port
}
close $port_list
set delayed {}
unset_input_delay -clock clk_io [all_inputs -no_clocks]
unset_output_delay -clock clk_io [all_outputs]
dict for {name ports} $groups {
  set reference [get_pins $name]
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk_i -reference_pin $reference -max [expr {0.3 * $period}] $inputs
    set_input_delay -clock clk_i -reference_pin $reference -min 50 $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_i -reference_pin $reference -max [expr {0.3 * $period}] $outputs
    set_output_delay -clock clk_i -reference_pin $reference -min -20 $outputs
  }
  lappend delayed [list $name [llength $inputs] [llength $outputs]]
}

# FIGURES
set figures [open $figures_file w]
puts $figures "corner $corner"
foreach line $clock_lines {
  lassign $line path count arrival delay pin
  set after [get_property $pin arrival_min]
  puts $figures [format "clock %s registers %d median %.1f delay %.1f after %.1f pin %s" \
    $path $count $arrival $delay $after [get_full_name $pin]]
}
puts $figures [format "clock_latest %.1f" $latest]
foreach group $delayed {
  lassign $group name inputs outputs
  puts $figures "port_reference $name inputs $inputs outputs $outputs"
}
set unreferenced [llength [concat [all_inputs -no_clocks] [all_outputs]]]
foreach group $delayed {
  incr unreferenced [expr {-[lindex $group 1] - [lindex $group 2]}]
}
puts $figures "ports_without_delay $unreferenced"
puts $figures [format "setup %.1f" [worst_slack -max]]
puts $figures [format "hold %.1f" [worst_slack -min]]

proc path_line {kind ends} {
  if {[llength $ends] == 0} {
    return "$kind none"
  }
  set end [lindex $ends 0]
  return [format "%s %.1f %s %s" $kind [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

# Resets: recovery and removal at every asynchronous pin.
set async_pins [all_registers -async_pins]
puts $figures [path_line recovery [find_timing_paths -to $async_pins -path_delay max -sort_by_slack -group_path_count 1]]
puts $figures [path_line removal [find_timing_paths -to $async_pins -path_delay min -sort_by_slack -group_path_count 1]]

# Paths across unit borders, from unit to unit, from a top port or to one.
set borders {}
dict for {path parasitics} $units {
  foreach pin [get_pins $path/*] {
    if {[get_full_name $pin] ne "$path/clk_i"} {
      lappend borders $pin
    }
  }
}
set border_setup [find_timing_paths -through $borders -path_delay max -sort_by_slack -group_path_count 1]
set border_hold [find_timing_paths -through $borders -path_delay min -sort_by_slack -group_path_count 1]
puts $figures [path_line border_setup $border_setup]
puts $figures [path_line border_hold $border_hold]
puts $figures "border_pins [llength $borders]"

# Nets without a driver, and drivers whose nets the extractions do not cover in full. A driver
# with no load and no unit port on its net, such as the unused carry of an adder, has no wire.
with_output_to_variable floating {report_floating_nets}
set floating_nets 0
foreach line [split [string trim $floating] "\n"] {
  if {[regexp {found (\d+) floating nets} $line -> count]} {
    incr floating_nets $count
  } elseif {[regexp {found (\d+) unconnected input pins} $line -> count]} {
    incr floating_nets $count
  } elseif {[string trim $line] ne ""} {
    set floating_nets unread
    puts "top timing: floating nets: line not read: $line"
  }
}
puts $figures "floating_nets $floating_nets"
with_output_to_variable annotation {report_parasitic_annotation -report_unannotated}
set found ""
set listed 0
set unannotated 0
set unloaded 0
set partial unread
set part ""
foreach line [split $annotation "\n"] {
  if {[regexp {^Found (\d+) unannotated drivers} $line -> found]} {
    set part unannotated
  } elseif {[regexp {^Found (\d+) partially unannotated drivers} $line -> partial]} {
    set part partial
  } elseif {$part eq "unannotated" && [string trim $line] ne ""} {
    incr listed
    set driver [string trim $line]
    set net [get_nets -quiet -of_objects [get_pins -quiet $driver]]
    if {$net eq "" || ([llength [get_pins -quiet -of_objects $net]] == 1
                       && [llength [get_pins -quiet [get_full_name $net]]] == 0
                       && [llength [get_ports -quiet [get_full_name $net]]] == 0)} {
      incr unloaded
    } else {
      incr unannotated
    }
  }
}
if {$found eq "" || $listed != $found} {
  set unannotated unread
}
puts $figures "unannotated_drivers $unannotated"
puts $figures "partially_annotated_drivers $partial"
puts $figures "unloaded_drivers $unloaded"
close $figures

# WORST PATHS
report_checks -path_delay max -group_path_count 5 -format full_clock -no_line_splits > $paths_file
report_checks -path_delay min -group_path_count 5 -format full_clock -no_line_splits >> $paths_file
report_checks -through $borders -path_delay max -group_path_count 5 -format full_clock -no_line_splits >> $paths_file
report_checks -through $borders -path_delay min -group_path_count 5 -format full_clock -no_line_splits >> $paths_file
set paths [open $paths_file a]
puts $paths $annotation
puts $paths $floating
close $paths

# LIMITS
# The same tables as syn/final_figures.tcl writes for each unit, over every pin.
set limits [open $limits_file w]
foreach kind {slew capacitance fanout} {
  set limit [sta::max_${kind}_check_limit]
  puts $limits "limit $kind [expr {$limit < 1e30 ? $limit : {none}}]"
}
close $limits
foreach part {worst violators} options {{} {-violators}} {
  set limits [open $limits_file a]
  puts $limits "corner $corner $part"
  close $limits
  report_check_types -max_slew -max_capacitance -max_fanout {*}$options -no_line_splits >> $limits_file
}
set limits [open $limits_file a]
puts $limits "end"
close $limits

# RUN
set status [open /proc/self/status]
regexp {VmHWM:\s+(\d+) kB} [read $status] -> peak
close $status
set figures [open $figures_file a]
puts $figures [format "run_seconds %.0f" [expr {([clock milliseconds] - $start_ms) / 1000.0}]]
puts $figures "peak_kib $peak"
close $figures
