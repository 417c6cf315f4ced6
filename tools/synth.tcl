lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]

# LIBRARIES
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[info exists ::env(SYN_DONT_USE)] && $::env(SYN_DONT_USE) ne ""} {
  set_dont_use $::env(SYN_DONT_USE)
}
if {[info exists ::env(SYN_TIE)] && [llength $::env(SYN_TIE)] == 4} {
  lassign $::env(SYN_TIE) low_cell low_pin high_cell high_pin
  set_tie_cells -low [list $low_cell $low_pin] -high [list $high_cell $high_pin]
}

# SOURCES
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  if {[string match "-*" $line]} {
    error "synthesis: $file_list: options are not read here: $line"
  }
  lappend sources $line
}
close $list_file
set_design_rules -same_polarity
read_rtl -top $top {*}$sources
read_sdc $sdc

# BUILD
# With SYN_STAGES set, the inner stages go to SYN_DIR/TOP.stages as hints for the equivalence check.
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  file delete -force $out_dir/$top.stages
  synthesize -stages $out_dir/$top.stages
} else {
  synthesize
}

# REPORTS
report_results > $out_dir/$top.results
report_cell_usage > $out_dir/$top.stat
report_checks -slack_max 0 -path_count 1000000 -format end > $out_dir/$top.ends
report_checks -path_count 10000000 -format end > $out_dir/$top.slacks
report_checks -path_count 20 > $out_dir/$top.paths
report_memories > $out_dir/$top.memories
report_estimate -path_count 4 > $out_dir/$top.estimate
write_netlist $out_dir/$top.v

# SUMMARY
# Plain figures for the Makefile. Macro bits come from the words x bits in the cell name.
# estimate_slack includes the buffering that layout adds, worst_slack is before any repair.
set macros 0
set macro_bits 0
set area ""
set stat [open $out_dir/$top.stat]
foreach line [split [read $stat] "\n"] {
  if {[regexp {^\s+(\d+)\s+[\d.]+\s+(fake\w*_(\d+)x(\d+))\s*$} $line -> count cell words bits]} {
    incr macros $count
    incr macro_bits [expr {$count * $words * $bits}]
  }
  regexp {Chip area for module .*: ([\d.]+)} $line -> area
}
close $stat
if {$area eq ""} {
  error "synthesis: no chip area in $out_dir/$top.stat"
}
set slack [worst_slack]
set failing [open $out_dir/$top.failing w]
set ends [open $out_dir/$top.ends]
foreach line [split [read $ends] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (-[\d.]+), from (\S+)} $line -> end path_slack start]} {
    puts $failing "$path_slack $start $end"
  }
}
close $ends
close $failing
set estimate_slack ""
set estimate [open $out_dir/$top.estimate]
foreach line [split [read $estimate] "\n"] {
  if {[regexp {^Path from .*, slack (-?[\d.]+)$} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
close $estimate
if {$estimate_slack eq ""} {
  error "synthesis: no timed path in $out_dir/$top.estimate"
}
set summary [open $out_dir/$top.summary w]
puts $summary "area $area"
puts $summary "macros $macros"
puts $summary "macro_bits $macro_bits"
puts $summary "estimate_slack [format %.1f $estimate_slack]"
puts $summary "worst_slack [format %.1f $slack]"
close $summary
