# The port budgets run on a clock 370 ps late, so a unit with a shorter tree needs long delays
# behind its register-driven outputs to meet hold. Repair hold again after the flow's own repair
# with a higher buffer cap, because the flow stops at 20% of the instances and leaves them open.
# The margins are the config's HOLD_SLACK_MARGIN and SETUP_SLACK_MARGIN, as in the flow's own repairs.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
set setup_margin 0
if {[info exists ::env(SETUP_SLACK_MARGIN)] && $::env(SETUP_SLACK_MARGIN) ne ""} {
  set setup_margin $::env(SETUP_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -setup_margin $setup_margin -max_buffer_percent 60
detailed_placement
check_placement
