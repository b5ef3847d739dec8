# Register-file columns of cs_ctxmem, see the cs_ctxmem part of README.rst

# Column grid
set macro_width 8.36
set macro_height 33.6
set channel_width 21.6
set first_column_x 10.0
set first_row_y 12.0
# One M4 pitch, so that the pins of the two columns of a channel sit on
# different tracks and each stub can run the whole channel
set right_column_shift 0.048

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
set block [ord::get_db_block]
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
  lappend regfile($ram,$slice) [list $bank $name]
}

set group_width [expr {2 * $macro_width + $channel_width}]
set total 0
set group_index 0
foreach group $groups {
  lassign $group ram slices per_column

  set names {}
  foreach slice $slices {
    foreach entry [lsort -integer -index 0 $regfile($ram,$slice)] {
      lappend names [lindex $entry 1]
    }
  }
  if {[llength $names] != 2 * $per_column} {
    error "ctxmem_macros: group $ram $slices has [llength $names] macros, not [expr {2 * $per_column}]"
  }

  # Left column mirrored so that its pins face the channel, right column as drawn
  set group_x [expr {$first_column_x + $group_index * $group_width}]
  set placed 0
  set column 0
  foreach name $names {
    set row [expr {$placed % $per_column}]
    if {$row == 0 && $placed > 0} {
      incr column
    }
    if {$column == 0} {
      set x $group_x
      set y [expr {$first_row_y + $row * $macro_height}]
      set orientation MY
    } else {
      set x [expr {$group_x + $macro_width + $channel_width}]
      set y [expr {$first_row_y + $row * $macro_height + $right_column_shift}]
      set orientation R0
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
    incr placed
  }
  incr total $placed
  incr group_index
}

set count 0
foreach key [array names regfile] {
  incr count [llength $regfile($key)]
}
if {$total != $count} {
  error "ctxmem_macros: placed $total of $count macros"
}
