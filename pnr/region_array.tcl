# =============================================================================
# region_array.tcl : core column regions placed as an array
# =============================================================================
# The 96 x 4 regions are folded into four stacks of 24 region rows, side by
# side, so the array is 16 macros wide and 24 high. Region row r, column c
# goes to array column (r / 24) * 4 + c and array row r % 24. The macros are
# spread evenly over the core, and the channels between them hold the base
# logic and the column's wiring.
set region_rows    96
set region_cols    4
set stack_rows     24
set array_cols     [expr {$region_rows / $stack_rows * $region_cols}]
set array_rows     $stack_rows

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set pitch_x [expr {double([$core dx]) / $dbu / $array_cols}]
set pitch_y [expr {double([$core dy]) / $dbu / $array_rows}]

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "lroc_region"} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_rrow\\?\[(\d+)\\?\]\.g_rcol\\?\[(\d+)\\?\]} $name -> row col]} {
    error "region instance $name has no row and column in its name"
  }
  set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
  set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
  set array_col [expr {$row / $stack_rows * $region_cols + $col}]
  set array_row [expr {$row % $stack_rows}]
  set x [expr {$core_x + ($array_col + 0.5) * $pitch_x - $width / 2}]
  set y [expr {$core_y + ($array_row + 0.5) * $pitch_y - $height / 2}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr placed
}

if {$placed != $region_rows * $region_cols} {
  error "placed $placed region macros, expected [expr {$region_rows * $region_cols}]"
}
puts "region array: $placed macros at a pitch of [format %.2f $pitch_x] x [format %.2f $pitch_y] um"
