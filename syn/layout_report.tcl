# =============================================================================
# layout_report.tcl : routed nets, slack per corner and area of a layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# written under a temporary name so that a failed run leaves no report
file delete -force $::env(BW_LAYOUT_REPORT)
set out [open $::env(BW_LAYOUT_REPORT).tmp w]
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------

set total 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr total
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "routed_nets $routed of $total"

# -----------------------------------------------------------------------------
# Setup and hold per corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  puts $out [format "setup %s wns %.1f tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]]
  puts $out [format "hold %s wns %.1f tns %.1f" $corner \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [[$block getCoreArea] area]
set core [expr {double($core) / $dbu / $dbu}]
puts $out "cells $cells macros $macros"
puts $out [format "design_area %.1f core_area %.1f utilization %.1f" $area $core \
  [expr {100.0 * $area / $core}]]
close $out
file rename -force $::env(BW_LAYOUT_REPORT).tmp $::env(BW_LAYOUT_REPORT)
