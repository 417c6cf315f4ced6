# Repair after detailed routing, on the extracted wires.

# The repairs before routing work on estimated wires, and a net that the router takes round a
# crowded place can come out slower or over a slew limit. laypnr's repair_routed_timing extracts
# the routed design, repairs limits, setup and hold, routes again and keeps a round only where it
# helps. It keeps the unit's hold margin and slew margin, as the repair after global routing does.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" \
  ? $::env(HOLD_SLACK_MARGIN) : 0}]
set slew_margin [expr {[info exists ::env(ABJ_SLEW_MARGIN)] && $::env(ABJ_SLEW_MARGIN) ne "" \
  ? $::env(ABJ_SLEW_MARGIN) : 0}]
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_margin $hold_margin -design_args [list -slew_margin $slew_margin]
