# SLACK BY CORNER
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  puts $report "setup worst slack $corner [worst_slack -max -corner $corner]"
  puts $report "setup total negative slack $corner [total_negative_slack -max -corner $corner]"
  puts $report "hold worst slack $corner [worst_slack -min -corner $corner]"
  puts $report "hold total negative slack $corner [total_negative_slack -min -corner $corner]"
}
close $report
