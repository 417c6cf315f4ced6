lassign $argv top file_list config out_dir
set libs [lrange $argv 4 end]

# LIBRARIES
foreach lib $libs {
  read_liberty $lib
}
lassign $::env(SYN_TIE) low_cell low_pin high_cell high_pin
set_tie_cells -low [list $low_cell $low_pin] -high [list $high_cell $high_pin]

# SOURCES
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  if {[string match "-*" $line]} {
    error "structural top: $file_list: options are not read here: $line"
  }
  lappend sources $line
}
close $list_file

# UNITS
# Every unit is a black box. A black box takes no type parameter (SV-037), so the configuration
# binds each unit instance at its own defaults, as the unit is laid out.
set boxes {}
foreach unit $::env(SYN_UNITS) {
  lappend boxes -blackbox $unit
}
read_rtl -top $top -config [file rootname [file tail $config]] {*}$boxes {*}$sources $config
if {$::env(SYN_LEVELS) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYN_LEVELS)
}

# BUILD
synthesize
report_cell_usage > $out_dir/$top.stat
write_netlist $out_dir/$top.v
