# Per-corner slack, constraints, placement, routing and area of the finished block, for
# scripts/pnr_report.py.

# CONSTRAINT READERS
namespace eval final_figures {
  variable delays
  variable uncertainties
  variable exceptions 0
}

proc final_figures::finite {value} {
  expr {[string is double -strict $value] && ![catch {expr {abs($value) < 1e29}} small] && $small}
}

proc final_figures::names {command args} {
  set names {}
  foreach object [$command {*}$args] {
    lappend names [get_full_name $object]
  }
  return $names
}

# A delay with neither -min nor -max sets both, and one with neither -rise nor -fall both edges.
# A delay on no clock, or one that cannot be read, counts as none.
proc final_figures::port_delay {direction args} {
  variable delays
  set bounds {}
  set edges {}
  set clocks {}
  set words {}
  for {set i 0} {$i < [llength $args]} {incr i} {
    set word [lindex $args $i]
    switch -- $word {
      -min - -max { lappend bounds [string range $word 1 end] }
      -rise - -fall { lappend edges [string range $word 1 end] }
      -clock { set clocks [lindex $args [incr i]] }
      -reference_pin { incr i }
      -clock_fall - -add_delay - -network_latency_included - -source_latency_included {}
      default { lappend words $word }
    }
  }
  if {[llength $words] != 2 || ![finite [lindex $words 0]] || [llength $clocks] == 0} {
    return
  }
  if {$bounds eq ""} {
    set bounds {min max}
  }
  if {$edges eq ""} {
    set edges {rise fall}
  }
  foreach port [lindex $words 1] {
    foreach bound $bounds {
      foreach edge $edges {
        set delays([list $direction $port $bound $edge]) 1
      }
    }
  }
}

# Uncertainty between two clocks or at pins overrides that of the clock on some paths, so it
# counts with the exceptions.
proc final_figures::clock_uncertainty {args} {
  variable uncertainties
  variable exceptions
  set checks {}
  set words {}
  foreach word $args {
    switch -- $word {
      -setup - -hold { lappend checks [string range $word 1 end] }
      -from - -to - -rise_from - -rise_to - -fall_from - -fall_to {
        incr exceptions
        return
      }
      default { lappend words $word }
    }
  }
  if {[llength $words] != 2 || ![finite [lindex $words 0]]} {
    return
  }
  if {$checks eq ""} {
    set checks {setup hold}
  }
  foreach object [lindex $words 1] {
    if {[llength [get_clocks -quiet $object]] == 0} {
      incr exceptions
      continue
    }
    foreach check $checks {
      set uncertainties([list $object $check]) [lindex $words 0]
    }
  }
}

# The objects are the last word of each budget command, whatever its options.
proc final_figures::port_budget {kind args} {
  variable budgets
  foreach port [lindex $args end] {
    set budgets([list $kind $port]) 1
  }
}

proc final_figures::exception {args} {
  variable exceptions
  incr exceptions
}

array unset final_figures::delays
array unset final_figures::uncertainties
array unset final_figures::budgets
set final_figures::exceptions 0

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# SLACK PER CORNER
# Written as the timer gives it, so that a slack just below zero keeps its sign.
foreach corner [sta::corners] {
  set name [$corner name]
  puts $figures "corner $name setup [worst_slack -max -corner $name]"
  puts $figures "corner $name hold [worst_slack -min -corner $name]"
}

# CONSTRAINTS AS TIMED
# The timer gives no port delay or clock uncertainty as a property, so the constraints are
# written out and run again in an interpreter of their own, where only the commands below act.
set sdc_file $::env(OBJECTS_DIR)/6_figures.sdc
write_sdc $sdc_file
set reader [interp create]
$reader eval {
  rename unknown {}
  proc unknown {args} {}
}
foreach command {get_ports get_pins get_cells get_nets get_clocks all_inputs all_outputs all_clocks} {
  $reader alias $command ::final_figures::names $command
}
$reader alias set_input_delay ::final_figures::port_delay input
$reader alias set_output_delay ::final_figures::port_delay output
$reader alias set_clock_uncertainty ::final_figures::clock_uncertainty
foreach {command kind} {set_driving_cell drive set_max_capacitance capacitance set_load load
                        set_max_transition slew} {
  $reader alias $command ::final_figures::port_budget $kind
}
foreach command {set_false_path set_multicycle_path set_max_delay set_min_delay set_clock_groups
                 set_disable_timing set_case_analysis set_timing_derate} {
  $reader alias $command ::final_figures::exception
}
$reader eval [list source $sdc_file]
interp delete $reader
file delete $sdc_file

# CLOCKS
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  set line "clock $name period [get_property $clock period]"
  foreach check {setup hold} {
    set key [list $name $check]
    if {[info exists final_figures::uncertainties($key)]} {
      append line " ${check}_uncertainty $final_figures::uncertainties($key)"
    } else {
      append line " ${check}_uncertainty none"
    }
  }
  puts $figures $line
}
puts $figures "exceptions $final_figures::exceptions"

# Once a clock is gone its register pins keep finite arrivals, and a pin cut off the tree has
# none, so a pin counts as clocked only with both a clock and finite arrivals.
set clock_pins [all_registers -clock_pins]
set unclocked 0
foreach pin $clock_pins {
  if {[llength [get_property $pin clocks]] == 0
      || ![final_figures::finite [get_property $pin arrival_min]]
      || ![final_figures::finite [get_property $pin arrival_max]]} {
    incr unclocked
  }
}
puts $figures "register_clock_pins [llength $clock_pins]"
puts $figures "unclocked $unclocked"

# PORT DELAYS
# The first ports without a delay on one of their four bounds and edges are named in the log.
set undelayed 0
foreach direction {input output} ports [list [all_inputs -no_clocks] [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    set lacking {}
    foreach bound {min max} {
      foreach edge {rise fall} {
        if {![info exists final_figures::delays([list $direction $name $bound $edge])]} {
          lappend lacking "$bound $edge"
        }
      }
    }
    if {$lacking ne ""} {
      incr undelayed
      if {$undelayed <= 20} {
        puts "port $name has no $direction delay for [join $lacking {, }]"
      }
    }
  }
}
if {$undelayed > 20} {
  puts "[expr {$undelayed - 20}] more ports lack a delay"
}
puts $figures "undelayed_ports $undelayed"

# PORT BUDGETS
# Every output needs a load and a slew limit.
set unbudgeted 0
foreach kinds {{load slew}} ports [list [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    set lacking {}
    foreach kind $kinds {
      if {![info exists final_figures::budgets([list $kind $name])]} {
        lappend lacking $kind
      }
    }
    if {$lacking ne ""} {
      incr unbudgeted
      if {$unbudgeted <= 20} {
        puts "port $name has no [join $lacking { or }] budget"
      }
    }
  }
}
if {$unbudgeted > 20} {
  puts "[expr {$unbudgeted - 20}] more ports lack a budget"
}
puts $figures "unbudgeted_ports $unbudgeted"

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
set unplaced 0
foreach inst [$block getInsts] {
  if {![$inst isPlaced]} {
    incr unplaced
  }
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "unplaced $unplaced"

# NETS WITHOUT WIRES
# A signal net with two or more pins must have a routed wire, otherwise it is an open.
set opens 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr opens
  }
}
puts $figures "unrouted_nets $opens"

# ANTENNAS
# The flow checks antennas after detailed routing only, and its log is empty whether or not the
# check ran, so the final design is checked here. ASAP7's LEF files hold no antenna rule, so
# there the count is 0 whatever the wires; the layers that have a rule are written beside it.
set rule_layers 0
foreach layer [[ord::get_db_tech] getLayers] {
  if {[$layer getType] eq "ROUTING" && [$layer hasDefaultAntennaRule]} {
    incr rule_layers
  }
}
puts $figures "antenna_rule_layers $rule_layers"
puts $figures "antenna_nets [check_antennas]"
close $figures

# AREA
report_design_area >> $figures_file

# LIMITS PER CORNER
# The worst pin of each limit and every pin past it. A limit that no pin carries is named with
# none, so that scripts/pnr_report.py can tell a missing table from a limit that is not set.
set limits_file $::env(REPORTS_DIR)/6_limits.rpt
set limits [open $limits_file w]
foreach kind {slew capacitance fanout} {
  set limit [sta::max_${kind}_check_limit]
  puts $limits "limit $kind [expr {$limit < 1e30 ? $limit : {none}}]"
}
close $limits
foreach corner [sta::corners] {
  set name [$corner name]
  foreach part {worst violators} options {{} {-violators}} {
    set limits [open $limits_file a]
    puts $limits "corner $name $part"
    close $limits
    report_check_types -max_slew -max_capacitance -max_fanout {*}$options -corner $name \
      -no_line_splits >> $limits_file
  }
}
set limits [open $limits_file a]
puts $limits "end"
close $limits
