# MACRO PIN ACCESS
# Access points are not kept in the database, so they are found again here before detailed route.
# A wired macro pin without one stops the run, and the report tells how each pin can be entered.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
if {[llength $macros] == 0} {
  return
}

pin_access
set report [open $::env(REPORTS_DIR)/5_macro_pin_access.rpt w]
set missing 0
foreach inst $macros {
  set wired 0
  set without 0
  set kinds [dict create]
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net getSigType] ne "SIGNAL"} {
      continue
    }
    incr wired
    set points [$iterm getPrefAccessPoints]
    if {[llength $points] == 0} {
      incr without
      puts $report "no access point [$iterm getName]"
      continue
    }
    foreach point $points {
      dict incr kinds [join [lsort [$point getAccesses]] +]
    }
  }
  set location [$inst getLocation]
  puts $report "[$inst getName] [$inst getOrient] at [lmap value $location {
    expr {$value / double([$block getDbUnitsPerMicron])}
  }]: $wired wired pins, $without without access, access [dict get $kinds]"
  incr missing $without
}
puts $report "macro pins without access: $missing"
close $report
if {$missing > 0} {
  error "$missing macro pins have no access point, see 5_macro_pin_access.rpt"
}
puts "every wired macro pin has an access point"
