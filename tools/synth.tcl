# Synthesis of one top for the ASAP7 slow corner: gatesyn synth.tcl TOP LIST SDC OUT_DIR [DEFINES..]
lassign $argv top list sdc out_dir
set defines [lrange $argv 4 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend libs $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
lappend libs $lib_dir/fakeregfile_128x64.lib
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFH* DFFL*} $libs

# File lists name their files relative to the list.
set list_dir [file dirname $list]
set sources {}
set includes {}
set handle [open $list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} { continue }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [file join $list_dir [string range $line 8 end]]
  } else {
    lappend sources [file join $list_dir $line]
  }
}
close $handle

set define_args {}
foreach define $defines { lappend define_args -define $define }
set_design_rules -same_polarity
read_rtl -top $top {*}$includes {*}$define_args -blackbox fakeregfile_128x64 {*}$sources
link_design $top
read_sdc $sdc
synthesize -effort medium -goal speed
report_checks -path_count 5 -format full > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
write_verilog $out_dir/$top.v
