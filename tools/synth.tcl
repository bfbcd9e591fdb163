# Synthesis of one top for the ASAP7 slow corner: gatesyn synth.tcl TOP LISTS SDC OUT_DIR [DEFINES..]
# LISTS is one word with the file lists, each naming its files relative to itself.
lassign $argv top lists sdc out_dir
set defines [lrange $argv 4 end]
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set macros {fakeregfile_128x64}
set units {lrp_regs lrp_shot lrp_ingress lrp_hist lrp_bgest lrp_spatial lrp_mf lrp_peak lrp_range lrp_zoom lrp_adapt lrp_out}
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  set parameters $::env(SYNTH_PARAMETERS)
}
file mkdir $out_dir

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# LIBRARIES
# The first library sets the time unit (ps), so the macros, in ns, come last.
set libs {}
foreach group {AO INVBUF OA SIMPLE SEQ} {
  lappend libs {*}[lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]]
}
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

set lefs [list $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  lappend lefs $platform_dir/lef/$macro.lef
}
read_lef $lefs

# FILE LISTS
# A macro's simulation model is left out, so that its Liberty cell stands for it.
set sources {}
set includes {}
proc read_list {list} {
  global sources includes macros
  set list_dir [file dirname $list]
  set handle [open $list]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      set folder [file normalize [file join $list_dir [string range $line 8 end]]]
      if {$folder ni $includes} {
        lappend includes $folder
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      read_list [file join $list_dir $nested]
    } elseif {[file rootname [file tail $line]] in $macros} {
      continue
    } else {
      lappend sources [file normalize [file join $list_dir $line]]
    }
  }
}
foreach list $lists {
  read_list $list
}

# DESIGN
set rtl_args {}
foreach folder $includes {
  lappend rtl_args -include $folder
}
foreach define $defines {
  lappend rtl_args -define $define
}
foreach parameter $parameters {
  lappend rtl_args -parameter $parameter
}
set_design_rules -same_polarity

# Units stay as modules of the netlist, built in place with the times of the whole block, so that
# each can be laid out and proved by itself.
set kept [lsearch -all -inline -not -exact $units $top]
if {$top eq "lrp_top"} {
  set_keep_hierarchy -in_place $kept
}
read_rtl -top $top {*}$rtl_args $sources
link_design $top
read_sdc $sdc
# Nets of more than 16 readers are buffered here instead of being left to layout. Unbuffered, the
# report by ideal clocks timed fan-outs of 20 to 45 behind x1 cells and put some endpoints under
# the 150 ps margin that the estimate met.
set_max_fanout 16 [current_design]

# The goal stays balanced: the speed goal frees the period, and the build then aims past the clock.
file delete -force $out_dir/$top.stages
synthesize -effort medium -removed $out_dir/$top.removed.tsv -stages $out_dir/$top.stages

# REPORTS
report_results > $out_dir/$top.results.rpt
report_worst_slack -as_given > $out_dir/$top.wns.rpt
report_tns -as_given > $out_dir/$top.tns.rpt
report_checks -path_count 20 -format full -as_given > $out_dir/$top.timing.rpt
report_checks -path_count 1000000 -format end -as_given > $out_dir/$top.endpoints.rpt
report_checks -to [all_outputs] -path_count 100000 -format full -as_given > $out_dir/$top.outputs.rpt
report_estimate -path_count 4 > $out_dir/$top.estimate.rpt
report_design_area > $out_dir/$top.area.rpt
report_cell_usage > $out_dir/$top.cells.rpt
report_memories > $out_dir/$top.memories.rpt
report_check_types > $out_dir/$top.drv.rpt
write_register_record -declared $out_dir/$top.registers.tsv
write_netlist $out_dir/$top.v
