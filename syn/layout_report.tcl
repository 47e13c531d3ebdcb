# =============================================================================
# layout_report.tcl : routed nets, slack per corner and area of a layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
# BW_LAYOUT_SDC, a copy of the current constraints in the results folder,
# times a finished layout again after the constraints have changed.
if {[info exists ::env(BW_LAYOUT_SDC)] && $::env(BW_LAYOUT_SDC) ne ""} {
  load_design 6_final.odb $::env(BW_LAYOUT_SDC)
} else {
  load_design 6_final.odb 6_final.sdc
}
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
# Clock insertion delay per corner
# -----------------------------------------------------------------------------

# rise-to-rise latency of the first table, the edge every flop captures on.
# A design without flops or macros (a read return slice) has no clock tree.
set clock_sinks [llength [all_registers]]
foreach corner $::env(CORNERS) {
  if {$clock_sinks == 0} {
    puts $out "insertion $corner none"
    continue
  }
  set latency_file $::env(BW_LAYOUT_REPORT).latency
  report_clock_latency -scenes $corner > $latency_file
  set handle [open $latency_file]
  set text [read $handle]
  close $handle
  file delete $latency_file
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> low high]} {
    error "no clock latency for corner $corner"
  }
  puts $out [format "insertion %s min %.1f max %.1f" $corner $low $high]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A port passes with a minimum and a maximum delay of different values. The
# delays are read back from the constraints as written by the timer, and
# the minimum output delays are negative.
set sdc_file $::env(BW_LAYOUT_REPORT).sdc
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file]
set delays [dict create]
while {[gets $handle line] >= 0} {
  if {[regexp {^set_(?:input|output)_delay (-?[0-9.]+) .* -(min|max) .*\[get_ports \{(.+)\}\]$} \
      $line -> value kind port]} {
    dict set delays $port $kind $value
  }
}
close $handle
file delete $sdc_file
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports 0
set constrained 0
foreach term [$block getBTerms] {
  if {[$term getSigType] ne "SIGNAL"} {
    continue
  }
  set name [$term getName]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  incr ports
  if {[dict exists $delays $name min] && [dict exists $delays $name max] &&
      [dict get $delays $name min] < [dict get $delays $name max]} {
    incr constrained
  }
}
puts $out "port_delays $constrained of $ports"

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

# -----------------------------------------------------------------------------
# Arrival at the output ports
# -----------------------------------------------------------------------------

# The latest arrival over the corners (the slow one) and the earliest (the
# fast one) at every output port, with the propagated clock, in a report of
# their own beside this one (bw_layout_ports.rpt). syn/boundary.py --delays
# takes from them the port delays of the paths that cross into another
# design without a register (doc/implementation.rst section 6.2).
set ports_report [file rootname $::env(BW_LAYOUT_REPORT)]_ports.rpt
file delete -force $ports_report
set out [open $ports_report.tmp w]

# The latency of the pin that the port delays are counted from, at zero
# for the clock pin, so that the arrivals can be counted from it too
set sdc_file $ports_report.sdc
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file]
set references {}
while {[gets $handle line] >= 0} {
  if {[regexp {^set_(?:input|output)_delay .*-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> pin]} {
    lappend references $pin
  }
}
close $handle
file delete $sdc_file
set references [lsort -unique $references]
if {[llength $references] > 1} {
  error "port delays counted from several pins: $references"
} elseif {[llength $references] == 1} {
  set reference [get_pins [lindex $references 0]]
  puts $out [format "reference %s max %.3f min %.3f" [lindex $references 0] \
    [get_property $reference arrival_max_rise] [get_property $reference arrival_min_rise]]
} else {
  # a design without a clock port times its ports against the virtual clock
  set sources [get_property [lindex [all_clocks] 0] sources]
  if {[llength $sources] > 0} {
    set pin [get_full_name [lindex $sources 0]]
  } else {
    set pin [get_name [lindex [all_clocks] 0]]
  }
  puts $out "reference $pin max 0.000 min 0.000"
}

set outputs [all_outputs]
foreach delay {max min} {
  foreach path_end [find_timing_paths -path_delay $delay -to $outputs -group_path_count [llength $outputs] \
      -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set arrival($delay,[get_property [$path_end pin] full_name]) \
      [sta::time_sta_ui [$path_end data_arrival_time]]
  }
}
foreach port $outputs {
  set name [get_property $port full_name]
  if {[info exists arrival(max,$name)] && [info exists arrival(min,$name)]} {
    puts $out [format "arrival %s max %.3f min %.3f" $name $arrival(max,$name) $arrival(min,$name)]
  }
}
close $out
file rename -force $ports_report.tmp $ports_report
