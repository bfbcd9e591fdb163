# ROUTE AGAIN
# Faults left at the register-file pins after the last pass can clear in a further call, which
# goes on from the wires already laid. Detailed route is called again while faults remain, three
# times at most in all.
proc route_faults {report} {
  set handle [open $report]
  set count [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  return $count
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set calls 1
while {$calls < 3 && [route_faults $drc_report] > 0} {
  puts "detailed route left [route_faults $drc_report] faults, calling it again"
  detailed_route {*}$::all_args
  incr calls
}
