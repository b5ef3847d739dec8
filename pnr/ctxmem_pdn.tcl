# Power grid of cs_ctxmem: rails and M6 straps as on the platform, and M5
# straps placed from the register-file columns instead of at a fixed pitch

# Supplies
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# M5 straps go over the middle of every macro column, where they also feed
# the macro's M4 supply pins, over the middle of every channel and over the
# middle of the margins at the left and right. Every pin edge of a macro
# faces a channel that is then free of straps for half its width, because
# the via stacks of a strap down to the rails would block the M4 stubs of
# the macro pins.
set strap_width 0.12
set strap_spacing 0.072
set strap_set [expr {2 * $strap_width + $strap_spacing}]

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $units}]
set core_right [expr {double([$core xMax]) / $units}]

set columns {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  lappend columns [list [expr {double([$box xMin]) / $units}] [expr {double([$box xMax]) / $units}]]
}
set columns [lsort -unique -real -index 0 $columns]
if {[llength $columns] == 0} {
  error "ctxmem_pdn: no macros placed"
}

# Columns that stand back to back leave no gap and get no strap between them
set centers {}
set previous_right $core_left
foreach column [concat $columns [list [list $core_right $core_right]]] {
  lassign $column left right
  if {$left - $previous_right > 1.0} {
    lappend centers [expr {($previous_right + $left) / 2}]
  }
  if {$right > $left} {
    lappend centers [expr {($left + $right) / 2}]
  }
  set previous_right $right
}

# Core grid
define_pdn_grid -name top -voltage_domains CORE -pins M6
add_pdn_stripe -grid top -layer M1 -width 0.018 -followpins
add_pdn_stripe -grid top -layer M2 -width 0.018 -followpins
set span [expr {$core_right - $core_left}]
foreach center $centers {
  set offset [expr {$center - $strap_set / 2 - $core_left}]
  add_pdn_stripe -grid top -layer M5 -width $strap_width -spacing $strap_spacing \
    -pitch $span -offset $offset -number_of_straps 1
}
add_pdn_stripe -grid top -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid top -layers {M1 M2}
add_pdn_connect -grid top -layers {M2 M5}
add_pdn_connect -grid top -layers {M5 M6}

# Macros, fed from the M5 straps above them
define_pdn_grid -name macros -voltage_domains CORE -macro -default -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid macros -layers {M4 M5}
