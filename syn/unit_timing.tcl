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

# A unit synthesized alone is reported as one group under its module name
if {$::env(DESIGN_NAME) eq "bw_top"} {
  set units {u_admit u_hdr_parse u_key_build u_lpm u_em u_acl_walk u_acl_bucket
    u_route_sel u_ecmp u_resolve u_update u_ecc u_csr_stats u_result_fifo}
} else {
  set units [list $::env(DESIGN_NAME)]
}

proc unit_cells {unit} {
  if {$unit eq $::env(DESIGN_NAME)} {
    return [get_cells *]
  }
  return [get_cells -quiet "$unit.* $unit/*"]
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

foreach corner $corners {
  puts $out "section endpoints $corner"
  foreach unit $units {
    set to [unit_cells $unit]
    if {[llength $to] == 0} {
      puts $out "unit $unit no-cells"
      continue
    }
    set worst [find_timing_paths -path_delay max -corner $corner -to $to \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst] == 0} {
      puts $out "unit $unit unconstrained"
      continue
    }
    set wns [get_property [lindex $worst 0] slack]
    foreach path $worst {
      set wns [expr {min($wns, [get_property $path slack])}]
    }
    puts $out [format "unit %s wns %.1f" $unit $wns]
    foreach path [find_timing_paths -path_delay max -corner $corner -to $to \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      puts $out [format "endpoint %s %.1f %s" $unit [get_property $path slack] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  puts $out "end endpoints"
}
close $out
file rename -force $::env(BW_UNIT_REPORT).tmp $::env(BW_UNIT_REPORT)

# -----------------------------------------------------------------------------
# Worst paths per unit at the first corner
# -----------------------------------------------------------------------------

set corner [lindex $corners 0]
foreach unit $units {
  set to [unit_cells $unit]
  if {[llength $to] == 0} {
    continue
  }
  set paths_file "$::env(BW_UNIT_REPORT).$unit.paths"
  report_checks -path_delay max -corner $corner -to $to -group_path_count 40 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} \
    -digits 1 > $paths_file
}
