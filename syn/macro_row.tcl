# =============================================================================
# macro_row.tcl : RAM macros in rows from the lower core edge
# =============================================================================

# Every ASAP7 fake RAM has all its pins on its left edge. The macros are
# placed side by side with their pins facing left, and a channel of
# BW_MACRO_CHANNEL micrometres to the left of each macro takes the pin
# escapes and the cells that drive them. A macro that does not fit the
# row starts a new row one channel above the tallest macro of the last.
# The channels also keep every point over a macro within the legalizer's
# reach of a free site: with macros clustered by the stock placer, wire
# buffers that repair put over a 256x256 cluster found no site.

set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]
set channel [expr {round($::env(BW_MACRO_CHANNEL) * $dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}

# -----------------------------------------------------------------------------
# Rows from left to right, bottom to top
# -----------------------------------------------------------------------------

set x_start    [expr {[$core xMin] + $channel}]
set x          $x_start
set y          [expr {[$core yMin] + round($halo_y * $dbu)}]
set row_height 0
foreach name [lsort -dictionary $macros] {
  set master [[$block findInst $name] getMaster]
  if {$x + [$master getWidth] > [$core xMax] && $x > $x_start} {
    set x          $x_start
    set y          [expr {$y + $row_height + $channel}]
    set row_height 0
  }
  if {$x + [$master getWidth] > [$core xMax] ||
      $y + [$master getHeight] > [$core yMax]} {
    error "macro_row: $name does not fit the core, widen it"
  }
  place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]] -orientation R0
  set x          [expr {$x + [$master getWidth] + $channel}]
  set row_height [expr {max($row_height, [$master getHeight])}]
}
