# Register-file macros in columns from the left edge of the core

# Every pin of the macro sits on its left edge in M4. The macro placer packs
# macros 2 um apart with pins facing the back of a neighbour, and the router
# then cannot reach them (over a thousand violations in the encoder). We
# stack the macros in columns with their pins turned to the right, toward a
# channel of cells and wires before the next column.
set channel 20.0

# Placement grid: macro origins on a multiple of the M4 track pitch in y, so
# that every pin lies on a track, and of sites and tracks in x
set y_grid 0.048
set x_grid 0.432

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}
set macros [lsort -dictionary -command {apply {{a b} {
  string compare -nocase [$a getName] [$b getName]
}}} $macros]

proc snap_up {value grid} {
  return [expr {ceil($value / $grid - 1e-6) * $grid}]
}

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]

set x [snap_up [expr {$core_x0 + $halo_x}] $x_grid]
set y [snap_up [expr {$core_y0 + $halo_y}] $y_grid]
foreach inst $macros {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  # Next column
  if {$y + $height + $halo_y > $core_y1} {
    set x [snap_up [expr {$x + $width + $channel}] $x_grid]
    set y [snap_up [expr {$core_y0 + $halo_y}] $y_grid]
  }
  if {$x + $width + $halo_x > $core_x1} {
    error "macros.tcl: [llength $macros] macros do not fit the core"
  }

  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
  $inst setPlacementStatus FIRM
  set y [snap_up [expr {$y + $height + 2 * $halo_y}] $y_grid]
}
