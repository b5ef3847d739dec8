# Register-file columns of cs_ctxmem, see the cs_ctxmem part of README.rst

# Column grid, in database units
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
proc to_units {microns} {
  return [expr {round($microns * $::units)}]
}
set macro_width [to_units 8.36]
set macro_height [to_units 33.6]
set channel_width [to_units 21.6]
set first_column_x [to_units 10.0]
set first_row_y [to_units 12.0]
# One M4 pitch, so that the pins of the two columns of a channel sit on
# different tracks and each stub can run the whole channel
set right_column_shift [to_units 0.048]

# The macro's M4 supply rails start 48 nm inside its pin edge. We put the
# outer edge of every pin on an M5 track, with an M3 track 9 nm (drawn) or
# 3 nm (mirrored) inside it, so that a wire along M4 ends inside the pin.
# With the platform's tracks (M5 every 48 nm from 12 nm, M3 every 36 nm from
# 9 nm) this repeats every 144 nm.
set track_period [to_units 0.144]
set drawn_edge_phase [to_units 0.108]
set mirrored_edge_phase [to_units 0.012]
proc snap_up {position phase} {
  set offset [expr {($position - $phase) % $::track_period}]
  if {$offset == 0} {
    return $position
  }
  return [expr {$position + $::track_period - $offset}]
}

# Groups from left to right: the RAM, its slices and the macros per column.
# Every bank of a slice faces the same channel, so its write data and its
# read mux stay in that channel.
set groups {
  {send {0 1 2 3} 8}
  {send {4 5 6 7} 8}
  {send {8 9 10 11} 8}
  {send {12 13 14} 6}
  {flow {0} 8}
  {flow {1} 8}
  {flow {2} 8}
  {flow {3} 8}
  {recv {0 1 2 3} 8}
  {recv {4 5} 4}
}

# Macros by RAM, slice and bank
array set regfile {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set name [$inst getName]
  if {![regexp {u_(send|flow|recv)_store\..*g_bank\\?\[(\d+)\\?\]\.g_slice\\?\[(\d+)\\?\]} \
      $name -> ram bank slice]} {
    error "ctxmem_macros: no RAM, bank and slice in $name"
  }
  lappend regfile($ram,$slice) [list $bank $inst]
}

# Left column mirrored so that its pins face the channel, right column as
# drawn. The columns of neighbouring groups stand back to back, 32 nm apart
# after snapping.
set total 0
set next_x $first_column_x
foreach group $groups {
  lassign $group ram slices per_column

  set insts {}
  foreach slice $slices {
    foreach entry [lsort -integer -index 0 $regfile($ram,$slice)] {
      lappend insts [lindex $entry 1]
    }
  }
  if {[llength $insts] != 2 * $per_column} {
    error "ctxmem_macros: group $ram $slices has [llength $insts] macros, not [expr {2 * $per_column}]"
  }

  set left_x [expr {[snap_up [expr {$next_x + $macro_width}] $mirrored_edge_phase] - $macro_width}]
  set right_x [snap_up [expr {$left_x + $macro_width + $channel_width}] $drawn_edge_phase]
  set next_x [expr {$right_x + $macro_width}]

  set placed 0
  foreach inst $insts {
    set row [expr {$placed % $per_column}]
    if {$placed < $per_column} {
      set x $left_x
      set y [expr {$first_row_y + $row * $macro_height}]
      set orientation MY
    } else {
      set x $right_x
      set y [expr {$first_row_y + $row * $macro_height + $right_column_shift}]
      set orientation R0
    }
    place_macro -macro_name [$inst getName] -orientation $orientation -exact \
      -location [list [expr {double($x) / $units}] [expr {double($y) / $units}]]
    incr placed
  }
  incr total $placed
}

set count 0
foreach key [array names regfile] {
  incr count [llength $regfile($key)]
}
if {$total != $count} {
  error "ctxmem_macros: placed $total of $count macros"
}

# M5 is kept off a strip along every pin edge, 48 nm outside it and 72 nm
# inside. The router then reaches the pins along M4 and turns onto M3 or M5
# clear of the macro, because a via landing on a pin came too near the rails.
set m5 [[[ord::get_db] getTech] findLayer M5]
set strip_outside [to_units 0.048]
set strip_inside [to_units 0.072]
foreach key [array names regfile] {
  foreach entry $regfile($key) {
    set inst [lindex $entry 1]
    set box [$inst getBBox]
    if {[$inst getOrient] eq "MY"} {
      set left [expr {[$box xMax] - $strip_inside}]
      set right [expr {[$box xMax] + $strip_outside}]
    } else {
      set left [expr {[$box xMin] - $strip_outside}]
      set right [expr {[$box xMin] + $strip_inside}]
    }
    odb::dbObstruction_create $block $m5 $left [$box yMin] $right [$box yMax]
  }
}
