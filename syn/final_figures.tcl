# Per-corner slack, routing and area of the finished block, for scripts/pnr_report.py.
set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# SLACK PER CORNER
foreach corner [sta::corners] {
  set name [$corner name]
  puts $figures [format "corner %s setup %.1f" $name [worst_slack -max -corner $name]]
  puts $figures [format "corner %s hold %.1f" $name [worst_slack -min -corner $name]]
}

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $figures "cells $cells"
puts $figures "macros $macros"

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
