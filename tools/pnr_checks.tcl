# Checks of the finished layout that use laypnr's own commands, sourced by the final report hook.
# The counts go to 6_checks.rpt in the project's format, so that no reader outside tools/ parses
# laypnr's messages.
set reports_dir $::env(REPORTS_DIR)

# PORT DELAYS, ENDPOINTS AND CLOCKS
# check_setup writes one warning line per kind of fault and, without -verbose, no names. It runs
# first, because the logger can flush lines of a later command into the file. Lines STA-1122 are
# the fast library's extra XOR arcs, which the layout note explains, and information lines are
# passed by. Every other line counts as a fault.
set setup_file $reports_dir/6_check_setup.rpt
check_setup -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock > $setup_file
set handle [open $setup_file]
set setup_faults 0
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] eq "" || [string match {\[INFO *} $line]
      || [string match {\[WARNING STA-1122\]*} $line]} {
    continue
  }
  incr setup_faults
}
close $handle

# WIRING
# check_wiring counts opens, dead ends, rings and joints by metal alone.
set wiring_faults [check_wiring]

set report [open $reports_dir/6_checks.rpt w]
puts $report "wiring faults $wiring_faults"
puts $report "timing setup faults $setup_faults"
close $report
