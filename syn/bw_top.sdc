# =============================================================================
# bw_top.sdc : clock and port constraints, ASAP7 picoseconds
# =============================================================================

set clk_period     2780.0

# The flops that drive this block's inputs sit on the same clock tree as its
# own flops, so their outputs change one clock insertion delay after the clock
# edge at the clock port. The input delays carry that delay as an estimate:
# without it, inputs registered directly meet the capture flops' propagated
# clock some hundred picoseconds early and hold repair has to buffer every one
# of them. Before clock tree synthesis (ideal clock) it only tightens setup.
# The estimate is the largest slow-corner insertion delay measured in the
# unit layouts (460 ps at a bw_ecmp macro after clock tree synthesis),
# rounded up to a hundredth of the period.
set clk_insertion  [expr {0.17 * $clk_period}]
set in_delay_max   [expr {0.25 * $clk_period + $clk_insertion}]
set in_delay_min   [expr {0.05 * $clk_period + $clk_insertion}]
set out_delay_max  [expr {0.25 * $clk_period}]
set out_delay_min  [expr {0.02 * $clk_period}]

# A design whose own clock tree is far longer than the estimate (the LPM
# designs) is laid out against a clock budget from syn/config.mk instead.
# The top-level tree must bring the sinks of every such design to one
# latency, BW_BUDGET_INSERTION, with at most BW_BUDGET_SKEW between the
# sinks of two neighbouring designs. Each neighbour then launches the
# inputs and captures the outputs of the design at that latency, early or
# late by half the skew, so hold repair covers the skew and not the spread
# of the design's own tree.
if {[info exists ::env(BW_BUDGET_INSERTION)] && $::env(BW_BUDGET_INSERTION) ne ""} {
  set budget_early   [expr {$::env(BW_BUDGET_INSERTION) - 0.5 * $::env(BW_BUDGET_SKEW)}]
  set budget_late    [expr {$::env(BW_BUDGET_INSERTION) + 0.5 * $::env(BW_BUDGET_SKEW)}]
  set in_delay_max   [expr {0.25 * $clk_period + $budget_late}]
  set in_delay_min   [expr {0.05 * $clk_period + $budget_early}]
  set out_delay_max  [expr {0.25 * $clk_period - $budget_early}]
  set out_delay_min  [expr {0.02 * $clk_period - $budget_late}]
}

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

# A path that crosses from one submodule layout into another without a
# register is timed on both sides from the layout of its driving design:
# syn/boundary.py --delays writes, from the latest and earliest arrival at
# the driving output ports, the output delays of the driving design and the
# input delays of the receiving one into a file per design, which replaces
# the delays above on those ports (doc/implementation.rst section 6.2).
# syn/config.mk names the file of the design; a design without one keeps
# the delays above.
if {[info exists ::env(BW_PORT_DELAYS)] && [file exists $::env(BW_PORT_DELAYS)]} {
  source $::env(BW_PORT_DELAYS)
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# At bw_top the reset input only clears the two synchronizer flops, and its
# release is retimed by them, so it has no timed path. A unit laid out alone
# receives the synchronized reset, which is timed like any other input.
if {$::env(DESIGN_NAME) eq "bw_top"} {
  set_false_path -from [get_ports rst_n]
}
