set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set spacing $::env(ELK_MACRO_SPACING)
set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)

# MACROS BY NAME
# The macros keep the order of their names, so the two halves of a bank sit next to each other.
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
if {[llength $macros] == 0} {
  error "no macros in the netlist"
}

# COLUMN HEIGHT
set column_height [expr {-$spacing}]
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set column_height [expr {$column_height + [$master getHeight] / double($dbu) + $spacing}]
}
if {$column_height > $core_top - $core_bottom} {
  error [format "macro column of %.1f um does not fit the core height of %.1f um" \
    $column_height [expr {$core_top - $core_bottom}]]
}

# PLACEMENT
# The column is centred on the edge. Each macro gets a hard blockage over itself and its halo,
# so the router can fan the pins out on M4 and M5 without standard cells in the way. The blockage
# must not reach past the halo, because the rows cut back by that halo end in fixed endcaps, and
# a fixed cell under a hard blockage fails detailed placement. The macros are turned (MY) so that
# their M4 pins face the core.
set y [expr {$core_bottom + ($core_top - $core_bottom - $column_height) / 2.0}]
foreach entry $macros {
  lassign $entry name inst
  place_macro -macro_name $name -location [list $core_left $y] -orientation MY
  $inst setPlacementStatus FIRM

  set box [$inst getBBox]
  set left [expr {[$box xMin] / double($dbu)}]
  set bottom [expr {[$box yMin] / double($dbu)}]
  set right [expr {[$box xMax] / double($dbu)}]
  set top [expr {[$box yMax] / double($dbu)}]
  puts [format "macro %s at %.3f %.3f to %.3f %.3f" $name $left $bottom $right $top]

  # Pins toward the core
  set pin_box [[$inst findITerm wen_in] getBBox]
  if {[$pin_box xMax] != [$box xMax]} {
    error "pins of $name do not face the core"
  }

  set blockage_bottom [expr {max($core_bottom, $bottom - $halo_y)}]
  set blockage_top [expr {min($core_top, $top + $halo_y)}]
  create_blockage -region [list $core_left $blockage_bottom [expr {$right + $halo_x}] $blockage_top]

  set y [expr {$top + $spacing}]
}
