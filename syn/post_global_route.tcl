# Design repair after the last hold repair.

# The flow repairs slew, capacitance and fanout before its last hold repair and not after it, so the
# hold buffers that this repair adds keep whatever slew their input nets get. In abj_ldpc_core 20
# hold-buffer inputs ended past the 320 ps slew limit. The repair here keeps ABJ_SLEW_MARGIN percent
# of each slew limit in hand, because the slew at those pins moved by up to 85 ps from the estimate
# to the extraction after detailed routing. Where the repair takes hold slack below the margin of
# the last hold repair, hold is repaired again and then the design once more.
set slew_margin [expr {[info exists ::env(ABJ_SLEW_MARGIN)] && $::env(ABJ_SLEW_MARGIN) ne "" \
  ? $::env(ABJ_SLEW_MARGIN) : 0}]
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" \
  ? $::env(HOLD_SLACK_MARGIN) : 0}]

proc abj_limit_figures {when} {
  foreach corner [sta::corners] {
    set name [$corner name]
    puts [format "%s: corner %s setup %.1f hold %.1f" $when $name \
      [worst_slack -max -corner $name] [worst_slack -min -corner $name]]
  }
  puts [format "%s: pins past the slew, capacitance and fanout limits %d %d %d" $when \
    [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
    [sta::max_fanout_violation_count]]
}

# REPAIR
estimate_parasitics -global_routing
abj_limit_figures "before design repair"
log_cmd repair_design -slew_margin $slew_margin -verbose
if {[worst_slack -min] < $hold_margin} {
  repair_timing_helper -hold
  log_cmd repair_design -slew_margin $slew_margin -verbose
}

# LEGALIZE AND ROUTE THE CHANGES
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_design_repair.rpt
estimate_parasitics -global_routing
abj_limit_figures "after design repair"
