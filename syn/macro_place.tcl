set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$tech getDbUnitsPerMicron]
proc to_dbu {microns} {
  return [expr {round($microns * $::dbu)}]
}

set channel [to_dbu $::env(MACRO_ROWS_HALO_X)]
set row_gap [to_dbu $::env(MACRO_ROWS_HALO_Y)]

# M5 straps of the platform grid: offset 0.3 um from the core, 0.12 um wide, 0.072 um apart and
# 5.4 um pitch. Pairs are placed on whole strap pitches, with a strap pair in each channel.
set strap_pitch [to_dbu 5.4]
set strap_centre [to_dbu [expr {0.3 + (0.12 + 0.072) / 2.0}]]
set back_gap_min [to_dbu 1.0]

# TRACKS
# The macro's M4 power rails start 0.048 um inside the pin edge. A V4 via on an M5 track that
# runs through the pin centre reaches within 0.013 um of a rail, so each pin edge is put on an M5
# track instead, where the via's M4 end stays 0.025 um off the rail. Pin centres go on M4 tracks.
set m4_grid [$block findTrackGrid [$tech findLayer M4]]
set m5_grid [$block findTrackGrid [$tech findLayer M5]]
lassign [$m5_grid getGridPatternX 0] m5_origin m5_count m5_step
lassign [$m4_grid getGridPatternY 0] m4_origin m4_count m4_step

proc snap_up {value origin step} {
  return [expr {$origin + int(ceil(double($value - $origin) / $step)) * $step}]
}
proc snap_down {value origin step} {
  return [expr {$origin + int(floor(double($value - $origin) / $step)) * $step}]
}

# MACROS
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {
  string compare -nocase [$a getName] [$b getName]
}}} $macros]
if {[llength $macros] == 0} {
  return
}
set master [[lindex $macros 0] getMaster]
set width [$master getWidth]
set height [$master getHeight]

# Pin centres sit 0.060 um above the origin, one M4 track above a multiple of the pitch.
set pin_offset [to_dbu 0.060]

# PAIRS
# Register files go in rows of back-to-back pairs, so that each pin edge faces a channel free of
# cells. Only R0 and MY are used, which keep the M4 pins horizontal.
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set pair_width [expr {2 * $width + 2 * $channel + $back_gap_min}]
set pair_pitch [expr {int(ceil(double($pair_width) / $strap_pitch)) * $strap_pitch}]
set first_strap [expr {$core_left + $strap_centre}]
set pairs_per_row [expr {($core_right - $first_strap) / $pair_pitch}]
if {$pairs_per_row < 1} {
  error "a pair of macros with channels ([expr {$pair_pitch / double($dbu)}] um) is wider than the core"
}
set pair_count [expr {([llength $macros] + 1) / 2}]
set rows [expr {($pair_count + $pairs_per_row - 1) / $pairs_per_row}]
set used_pairs [expr {min($pair_count, $pairs_per_row)}]
if {$rows * ($height + $row_gap) > [$core dy]} {
  error "$rows rows of macros do not fit the core height"
}

# The block of pairs is centred on the core, on a strap pitch.
set spare [expr {$core_right - $first_strap - $used_pairs * $pair_pitch}]
set block_left [expr {$first_strap + ($spare / 2 / $strap_pitch) * $strap_pitch}]

# ROWS
# Rows of macros alternate between the top and the bottom of the core, so that the cells between
# them are near both, and each channel carries the wires of one row alone.
set core_bottom [$core yMin]
set core_top [$core yMax]
set row_y {}
for {set row 0} {$row < $rows} {incr row} {
  set level [expr {$row / 2}]
  if {$row % 2 == 0} {
    set wanted [expr {$core_top - $height - $level * ($height + $row_gap)}]
    lappend row_y [expr {[snap_down [expr {$wanted + $pin_offset}] $m4_origin $m4_step] - $pin_offset}]
  } else {
    set wanted [expr {$core_bottom + $level * ($height + $row_gap)}]
    lappend row_y [expr {[snap_up [expr {$wanted + $pin_offset}] $m4_origin $m4_step] - $pin_offset}]
  }
}

# PLACEMENT
set index 0
foreach inst $macros {
  set pair [expr {$index / 2}]
  set row [expr {$pair / $pairs_per_row}]
  set column [expr {$pair % $pairs_per_row}]
  set pair_left [expr {$block_left + $column * $pair_pitch}]

  # Left of a pair: pins on its left edge. Right of a pair: mirrored, pins on its right edge.
  if {$index % 2 == 0} {
    set orientation R0
    set pin_edge [snap_down [expr {$pair_left + $channel}] $m5_origin $m5_step]
    set x $pin_edge
  } else {
    set orientation MY
    set pin_edge [snap_up [expr {$pair_left + $pair_pitch - $channel}] $m5_origin $m5_step]
    set x [expr {$pin_edge - $width}]
  }
  set y [lindex $row_y $row]

  place_macro -macro_name [$inst getName] -location [list [expr {$x / double($dbu)}] \
    [expr {$y / double($dbu)}]] -orientation $orientation -exact
  $inst setPlacementStatus FIRM
  puts "macro [$inst getName] $orientation at [expr {$x / double($dbu)}] [expr {$y / double($dbu)}]"
  incr index
}

# CHANNELS
# Global placement keeps cells out of the channels and of the gaps between macro rows, one
# blockage per row so that a short row leaves the rest of its height to cells. tapcell cuts the
# rows there (MACRO_ROWS_HALO_X and MACRO_ROWS_HALO_Y). The blockages are soft, because a gap wider
# than two halos keeps rows with fixed taps, which a hard blockage fails in detailed placement.
for {set row 0} {$row < $rows} {incr row} {
  set row_pairs [expr {min($pairs_per_row, $pair_count - $row * $pairs_per_row)}]
  set y [lindex $row_y $row]
  set low [expr {$row == 1 ? $core_bottom : max($y - $row_gap, $core_bottom)}]
  set high [expr {$row == 0 ? $core_top : min($y + $height + $row_gap, $core_top)}]
  set right [expr {min($block_left + $row_pairs * $pair_pitch, $core_right)}]
  create_blockage -region [list [expr {$block_left / double($dbu)}] [expr {$low / double($dbu)}] \
    [expr {$right / double($dbu)}] [expr {$high / double($dbu)}]] -soft
}

# PIN BUFFERS
# Each pin of a bus named in MACRO_PIN_BUFFERS whose net also reaches another pin of the same
# macro is given a buffer of its own, so that it ends a net of two pins. The router left faults at
# pin edges where it joined such nets. The buffers are marked dont_touch, because global placement
# removes buffers.
if {![info exists ::env(MACRO_PIN_BUFFERS)] || $::env(MACRO_PIN_BUFFERS) eq ""} {
  return
}
set buffer_cell BUFx2_ASAP7_75t_R
set buffer_count 0
foreach inst $macros {
  set shared [dict create]
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net getSigType] ne "SIGNAL"} {
      continue
    }
    set bus [regsub {\[\d+\]$} [[$iterm getMTerm] getName] ""]
    if {$bus in $::env(MACRO_PIN_BUFFERS)} {
      dict lappend shared [$net getName] $iterm
    }
  }
  dict for {name iterms} $shared {
    if {[llength $iterms] < 2} {
      continue
    }
    foreach iterm $iterms {
      set buffer [insert_buffer -buffer_cell $buffer_cell -load_pins [sta::db_to_sta_pin $iterm] \
        -buffer_name macro_pin_buffer -net_name macro_pin_net]
      set_dont_touch $buffer
      incr buffer_count
    }
  }
}
puts "$buffer_count macro pins of $::env(MACRO_PIN_BUFFERS) given a buffer of their own"
