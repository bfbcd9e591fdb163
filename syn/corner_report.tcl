# SLACK BY CORNER
# Sign-off times the reset pins whatever the SDC of the last step says.
set ::sta_recovery_removal_checks_enabled 1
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
