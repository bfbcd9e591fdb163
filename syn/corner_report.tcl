# SLACK BY CORNER
# The first line gives whether the reset pins are timed, as the SDC of the last step leaves it.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "recovery and removal checks $::sta_recovery_removal_checks_enabled"
foreach corner {WC BC} {
  puts $report "setup worst slack $corner [worst_slack -max -corner $corner]"
  puts $report "setup total negative slack $corner [total_negative_slack -max -corner $corner]"
  puts $report "hold worst slack $corner [worst_slack -min -corner $corner]"
  puts $report "hold total negative slack $corner [total_negative_slack -min -corner $corner]"
}
close $report

# WIRING AND PORT CHECKS
# The checks use the router's own commands, so they stand in the tools folder. Without them the
# check report is missing and the layout fails its gates.
if {[info exists ::env(PNR_CHECKS_TCL)]} {
  source $::env(PNR_CHECKS_TCL)
}
