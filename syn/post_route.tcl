# Second detailed route of the nets in the violations that the first one left.

# NETS IN VIOLATIONS
# The detailed router of abj_ldpc_core stopped with one short between a port wire and the wire of
# a neighbouring port at the bottom edge, below the pool macros, and kept it through its last
# rounds. The wires of the nets named in the report are removed and the detailed router runs
# again over the block, so that it routes those nets afresh. A layout without violations is left
# as it is.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set names {}
if {[file exists $drc_file]} {
  set drc [open $drc_file]
  foreach {match name} [regexp -all -inline {net:(\S+)} [read $drc]] {
    dict set names $name 1
  }
  close $drc
}

# REROUTE
if {[dict size $names] > 0} {
  set block [ord::get_db_block]
  foreach name [dict keys $names] {
    set net [$block findNet $name]
    if {$net ne "NULL" && [$net getWire] ne "NULL"} {
      odb::dbWire_destroy [$net getWire]
    }
  }
  puts "post route: routing [dict size $names] nets again: [dict keys $names]"
  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1
}
