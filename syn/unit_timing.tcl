# =============================================================================
# unit_timing.tcl : per-unit cells, area and slack of a netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(BW_STAGE_ODB) $::env(BW_STAGE_SDC)

# Before placement the reset input and the synchronizer output drive every
# flop without buffers, so their paths are left out. Layout times them.
set_false_path -from [get_ports rst_n]
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match "*u_rst_sync*" [$inst getName]]} {
    set_false_path -from [get_cells [$inst getName]]
  }
}

# A unit synthesized alone, or the bw_top glue, is one group under its name
set design $::env(DESIGN_NICKNAME)
if {$design eq "bw_top"} {
  set units {u_admit u_hdr_parse u_key_build u_lpm u_em u_acl_walk u_acl_bucket
    u_route_sel u_ecmp u_resolve u_update u_ecc u_csr_stats u_result_fifo}
} else {
  set units [list $design]
}

# -----------------------------------------------------------------------------
# Glue ports
# -----------------------------------------------------------------------------

# In the glue run every unit pin is a port. A unit output that reaches another
# unit through one buffer carries no glue logic, so its input delay is
# removed: the search time of OpenSTA grows with the square of the number of
# input delays, and the 15,571 inputs at BW_CFG_MIN did not finish in four
# minutes. The clock pins of the units carry no output delay.
proc drives_only_ports {net} {
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    if {![string match "BUF*" [[$inst getMaster] getName]]} {
      return 0
    }
    foreach out [$inst getITerms] {
      if {[$out isOutputSignal] && [$out getNet] ne "NULL"} {
        set out_net [$out getNet]
        if {[llength [$out_net getITerms]] != 1 || [llength [$out_net getBTerms]] == 0} {
          return 0
        }
      }
    }
  }
  return 1
}

if {$design eq "bw_top_glue"} {
  set pass_through {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    if {[$bterm getIoType] eq "INPUT" && [$bterm getNet] ne "NULL" &&
        [drives_only_ports [$bterm getNet]]} {
      lappend pass_through [get_ports [$bterm getName]]
    }
  }
  puts "glue: [llength $pass_through] pass-through inputs of [llength [all_inputs]]"
  unset_input_delay -clock clk $pass_through
  unset_output_delay -clock clk [get_ports -quiet "u_*__clk"]
}

proc unit_cells {unit} {
  if {$unit eq $::design} {
    return [get_cells *]
  }
  return [get_cells -quiet "$unit.* $unit/*"]
}

proc in_unit {unit name} {
  return [expr {$unit eq $::design || [string match "$unit.*" $name] ||
    [string match "$unit/*" $name]}]
}

# -----------------------------------------------------------------------------
# Registers and macro pins per unit
# -----------------------------------------------------------------------------

set unit_clock_pins [dict create]
set unit_data_pins [dict create]
set unit_macro_inputs [dict create]
set unit_macro_outputs [dict create]
foreach unit $units {
  foreach key {unit_clock_pins unit_data_pins unit_macro_inputs unit_macro_outputs} {
    dict set $key $unit {}
  }
}

# Macro pins per unit, clock pins left out
set macro_names [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set cell [get_cells $name]
  dict set macro_names [get_full_name $cell] 1
  foreach unit $units {
    if {![in_unit $unit $name]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] eq "output"} {
        dict lappend unit_macro_outputs $unit $pin
      } elseif {[get_property $pin direction] eq "input" &&
          ![get_property $pin is_register_clock]} {
        dict lappend unit_macro_inputs $unit $pin
      }
    }
    break
  }
}

# Some macro models count as registers, so flops are taken by instance
foreach {key option} {unit_clock_pins -clock_pins unit_data_pins -data_pins} {
  foreach pin [all_registers -edge_triggered $option] {
    set name [get_full_name $pin]
    if {[dict exists $macro_names [string range $name 0 [string last "/" $name]-1]]} {
      continue
    }
    foreach unit $units {
      if {[in_unit $unit $name]} {
        dict lappend $key $unit $pin
        break
      }
    }
  }
}

set corners $::env(CORNERS)
# written under a temporary name so that a failed run leaves no report
file delete -force $::env(BW_UNIT_REPORT)
set out [open $::env(BW_UNIT_REPORT).tmp w]

# -----------------------------------------------------------------------------
# Cells, area and macros per instance name prefix
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells [dict create]
set macros [dict create]
set areas [dict create]
foreach inst [$block getInsts] {
  set name [$inst getName]
  set unit [lindex [split $name "./"] 0]
  if {[llength $units] == 1} {
    set unit [lindex $units 0]
  } elseif {[lsearch -exact $units $unit] < 0} {
    set unit top
  }
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros $unit
  } else {
    dict incr cells $unit
  }
  if {![dict exists $areas $unit]} {
    dict set areas $unit 0.0
  }
  dict set areas $unit [expr {[dict get $areas $unit] + $area}]
}

puts $out "section cells"
foreach unit [concat $units [expr {[llength $units] > 1 ? "top" : ""}]] {
  set c [expr {[dict exists $cells $unit] ? [dict get $cells $unit] : 0}]
  set m [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]
  set a [expr {[dict exists $areas $unit] ? [dict get $areas $unit] : 0.0}]
  puts $out [format "unit %s cells %d macros %d area %.2f" $unit $c $m $a]
}
puts $out "end cells"

# -----------------------------------------------------------------------------
# Endpoint slacks, setup at every corner
# -----------------------------------------------------------------------------

# A design of one unit is timed to every endpoint, its output ports included
proc unit_paths {unit corner args} {
  if {$unit eq $::design} {
    return [find_timing_paths -path_delay max -corner $corner {*}$args]
  }
  return [find_timing_paths -path_delay max -corner $corner -to [unit_cells $unit] {*}$args]
}

proc write_endpoints {out section corner} {
  puts $out "section $section $corner"
  foreach unit $::units {
    if {[llength [unit_cells $unit]] == 0} {
      puts $out "unit $unit no-cells"
      continue
    }
    set worst [unit_paths $unit $corner -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst] == 0} {
      puts $out "unit $unit unconstrained"
      continue
    }
    set wns [get_property [lindex $worst 0] slack]
    foreach path $worst {
      set wns [expr {min($wns, [get_property $path slack])}]
    }
    puts $out [format "unit %s wns %.1f" $unit $wns]
    set tns 0.0
    foreach path [unit_paths $unit $corner -group_path_count 1000000 \
        -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path slack]
      set tns [expr {$tns + $slack}]
      puts $out [format "endpoint %s %.1f %s" $unit $slack \
        [get_full_name [get_property $path endpoint]]]
    }
    puts $out [format "unit %s tns %.1f" $unit $tns]
  }
  puts $out "end $section"
}

# -----------------------------------------------------------------------------
# Worst path of each kind, setup at every corner
# -----------------------------------------------------------------------------

# all: the worst path of the unit
# reg: flop clock pin to flop data pin
# to-macro: any start to a macro data, address or enable pin
# from-macro: macro read data to any end
proc worst_path {corner from to {through "*"}} {
  set args [list -path_delay max -corner $corner -group_path_count 1 -endpoint_path_count 1]
  foreach {option pins} [list -from $from -through $through -to $to] {
    if {$pins eq "*"} {
      continue
    }
    if {[llength $pins] == 0} {
      return {}
    }
    lappend args $option $pins
  }
  # path ends are freed by the next search, so only their figures are kept
  set best {}
  foreach path [find_timing_paths {*}$args] {
    set slack [get_property $path slack]
    if {$best eq "" || $slack < [lindex $best 0]} {
      set best [list $slack [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  return $best
}

proc write_paths {out section corner} {
  puts $out "section $section $corner"
  foreach unit $::units {
    set clock_pins [dict get $::unit_clock_pins $unit]
    set data_pins [dict get $::unit_data_pins $unit]
    set macro_to [dict get $::unit_macro_inputs $unit]
    set macro_from [dict get $::unit_macro_outputs $unit]
    set kinds [list \
      all [worst_path $corner * [expr {$unit eq $::design ? "*" : [unit_cells $unit]}]] \
      reg [worst_path $corner $clock_pins $data_pins] \
      to-macro [worst_path $corner * $macro_to] \
      from-macro [worst_path $corner * * $macro_from]]
    foreach {kind path} $kinds {
      if {$path eq ""} {
        puts $out "path $unit $kind none"
      } else {
        puts $out [format "path %s %s %.1f %s %s" $unit $kind {*}$path]
      }
    }
  }
  puts $out "end $section"
}

proc write_worst_paths {corner suffix} {
  foreach unit $::units {
    if {[llength [unit_cells $unit]] == 0} {
      continue
    }
    set paths_file "$::env(BW_UNIT_REPORT).$unit$suffix"
    set to [expr {$unit eq $::design ? {} : [list -to [unit_cells $unit]]}]
    report_checks -path_delay max -corner $corner {*}$to -group_path_count 40 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} \
      -digits 1 > $paths_file
  }
}

foreach corner $corners {
  write_endpoints $out endpoints $corner
}
foreach corner $corners {
  write_paths $out paths $corner
}
write_worst_paths [lindex $corners 0] .paths

# -----------------------------------------------------------------------------
# Slack after design repair, first corner
# -----------------------------------------------------------------------------

# Synthesis leaves high-fanout nets on small drivers, which layout buffers.
# The resizer buffers and sizes them for slew, capacitance and fanout before
# placement, and the design is timed again, so that such nets are told apart
# from logic depth. Without -pre_placement it inserts no buffer in a netlist
# that has no placement.
repair_design -pre_placement
set corner [lindex $corners 0]
write_endpoints $out repaired-endpoints $corner
write_paths $out repaired-paths $corner
write_worst_paths $corner .repaired.paths

close $out
file rename -force $::env(BW_UNIT_REPORT).tmp $::env(BW_UNIT_REPORT)
