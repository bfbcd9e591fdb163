set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$tech getDbUnitsPerMicron]
proc to_dbu {microns} {
  return [expr {round($microns * $::dbu)}]
}
proc setting {name} {
  return [expr {[info exists ::env($name)] ? $::env($name) : ""}]
}

set channel [to_dbu $::env(MACRO_ROWS_HALO_X)]
set row_gap [to_dbu $::env(MACRO_ROWS_HALO_Y)]

# M5 straps of the platform grid: offset 0.3 um from the core, 0.12 um wide, 0.072 um apart and
# 5.4 um pitch. Slots are placed on whole strap pitches, with a strap pair in each channel.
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

# SLOTS
# Register files go in rows of slots, each with a channel free of cells on every pin edge. By
# default a slot holds a back-to-back pair, R0 on the left and MY on the right. With
# MACRO_SLOT_PAIRS set to 0 a slot holds one macro at R0, whose channel lies against the back of
# its left neighbour. Only R0 and MY are used, which keep the M4 pins horizontal.
set paired [expr {[setting MACRO_SLOT_PAIRS] ne "0"}]
set slot_size [expr {$paired ? 2 : 1}]
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set slot_width [expr {$slot_size * ($width + $channel) + $back_gap_min}]
if {[setting MACRO_SLOT_PITCH] ne ""} {
  set slot_width [expr {max($slot_width, [to_dbu [setting MACRO_SLOT_PITCH]])}]
}
set slot_pitch [expr {int(ceil(double($slot_width) / $strap_pitch)) * $strap_pitch}]
set first_strap [expr {$core_left + $strap_centre}]
set slots_per_row [expr {($core_right - $first_strap) / $slot_pitch}]
if {$slots_per_row < 1} {
  error "a slot of macros with channels ([expr {$slot_pitch / double($dbu)}] um) is wider than the core"
}
set slot_count [expr {([llength $macros] + $slot_size - 1) / $slot_size}]
set rows [expr {($slot_count + $slots_per_row - 1) / $slots_per_row}]
set used_slots [expr {min($slot_count, $slots_per_row)}]
if {$rows * ($height + $row_gap) > [$core dy]} {
  error "$rows rows of macros do not fit the core height"
}

# The block of slots is centred on the core, on a strap pitch.
set spare [expr {$core_right - $first_strap - $used_slots * $slot_pitch}]
set first_slot_strap [expr {$spare / 2 / $strap_pitch}]

# The M5 tracks come back to the same place against the straps every two strap pitches (10.8 um).
# In the earlier layouts with 27 um pairs, the MY pin edges lay 1.4 um past a strap, and only
# those past an even strap, counted from the first, kept faults. MACRO_MY_STRAP_PARITY moves the
# block by a strap so that the first MY pin edge follows a strap of that parity, and a slot pitch
# of a multiple of 10.8 um (MACRO_SLOT_PITCH) keeps every MY pin edge so.
set slot_straps [expr {$slot_pitch / $strap_pitch}]
set parity [setting MACRO_MY_STRAP_PARITY]
if {$parity ne "" && ($first_slot_strap + $slot_straps - 1) % 2 != $parity} {
  incr first_slot_strap [expr {$first_slot_strap > 0 ? -1 : 1}]
}
set block_left [expr {$first_strap + $first_slot_strap * $strap_pitch}]
if {$block_left + $used_slots * $slot_pitch > $core_right} {
  error "the slots moved for MACRO_MY_STRAP_PARITY do not fit the core width"
}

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
  set slot [expr {$index / $slot_size}]
  set row [expr {$slot / $slots_per_row}]
  set column [expr {$slot % $slots_per_row}]
  set slot_left [expr {$block_left + $column * $slot_pitch}]

  # Left of a slot: pins on its left edge. Right of a pair: mirrored, pins on its right edge.
  if {$index % $slot_size == 0} {
    set orientation R0
    set pin_edge [snap_down [expr {$slot_left + $channel}] $m5_origin $m5_step]
    set x $pin_edge
  } else {
    set orientation MY
    set pin_edge [snap_up [expr {$slot_left + $slot_pitch - $channel}] $m5_origin $m5_step]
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
  set row_slots [expr {min($slots_per_row, $slot_count - $row * $slots_per_row)}]
  set y [lindex $row_y $row]
  set low [expr {$row == 1 ? $core_bottom : max($y - $row_gap, $core_bottom)}]
  set high [expr {$row == 0 ? $core_top : min($y + $height + $row_gap, $core_top)}]
  set right [expr {min($block_left + $row_slots * $slot_pitch, $core_right)}]
  create_blockage -region [list [expr {$block_left / double($dbu)}] [expr {$low / double($dbu)}] \
    [expr {$right / double($dbu)}] [expr {$high / double($dbu)}]] -soft
}

# PIN BUFFERS
# Each pin of a bus named in MACRO_PIN_BUFFERS whose net also reaches another macro pin, of the
# same macro or of another, is given a buffer of its own, so that it ends a net of two pins. The
# router left faults at pin edges where it joined such nets. The buffers are marked dont_touch,
# because global placement removes buffers.
if {[setting MACRO_PIN_BUFFERS] eq ""} {
  return
}
proc macro_iterms {net} {
  set iterms {}
  foreach iterm [$net getITerms] {
    if {[[[$iterm getInst] getMaster] isBlock]} {
      lappend iterms $iterm
    }
  }
  return $iterms
}

set buffer_cell BUFx2_ASAP7_75t_R
set shared {}
foreach inst $macros {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net getSigType] ne "SIGNAL"} {
      continue
    }
    set bus [regsub {\[\d+\]$} [[$iterm getMTerm] getName] ""]
    if {$bus in $::env(MACRO_PIN_BUFFERS) && [llength [macro_iterms $net]] > 1} {
      lappend shared $iterm
    }
  }
}
foreach iterm $shared {
  set buffer [insert_buffer -buffer_cell $buffer_cell -load_pins [sta::db_to_sta_pin $iterm] \
    -buffer_name macro_pin_buffer -net_name macro_pin_net]
  set_dont_touch $buffer
}
puts "[llength $shared] macro pins of $::env(MACRO_PIN_BUFFERS) given a buffer of their own"

# Every other wired macro pin should now end a net of its own, tie-offs included.
set joined 0
foreach inst $macros {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net ne "NULL" && [$net getSigType] eq "SIGNAL" && [llength [macro_iterms $net]] > 1} {
      incr joined
    }
  }
}
puts "$joined macro pins share a net with another macro pin"
