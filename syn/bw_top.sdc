# =============================================================================
# bw_top.sdc : clock and port constraints, ASAP7 picoseconds
# =============================================================================

set clk_period     2777.0

# The unit clock trees differ by far more than hold repair can cover (30 to
# 438 ps at the fast corner), so the top-level tree delays the clock pin of
# each design until every sink of a neighbouring design is within
# clk_sink_skew of its own sinks. The port delays are therefore counted from
# the clock at one sink of the design itself (delay_reference), not from its
# clock pin. A design without a sink counts them from the pin.
#   flop_clk_to_q  DFFHQNx1_ASAP7_75t_R, FF Liberty, 10 ps clock slew, 1.44 fF
#   flop_hold      DFFHQNx1_ASAP7_75t_R, FF Liberty, 10 ps slews
#   clk_sink_skew  required of the top-level tree
set flop_clk_to_q  37.0
set flop_hold      11.0
set clk_sink_skew  40.0

# Sinks of a neighbour, counted from delay_reference: the earliest and the
# latest at the slow corner (setup window) and at the fast corner (hold
# window)
set setup_early     [expr {-$clk_sink_skew}]
set setup_late      $clk_sink_skew
set hold_early      [expr {-$clk_sink_skew}]
set hold_late       $clk_sink_skew
set delay_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# The glue run removes the delays of its pass-through inputs, and OpenSTA
# keeps a removed delay in its map of reference pins, then crashes on it
# (ORD-2018). The glue is timed before placement with an ideal clock, where
# the clock pin and any sink have the same arrival, so its delays are
# counted from the pin.
if {[info exists ::env(DESIGN_NICKNAME)] && $::env(DESIGN_NICKNAME) eq "bw_top_glue"} {
  set delay_reference ""
}

# A neighbour takes a quarter period for its own logic at a port.
set in_delay_max   [expr {0.25 * $clk_period + $setup_late}]
set in_delay_min   [expr {$flop_clk_to_q + $hold_early}]
set out_delay_max  [expr {0.25 * $clk_period - $setup_early}]
set out_delay_min  [expr {-($hold_late + $flop_hold)}]

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

if {$delay_reference ne ""} {
  set reference [list -reference_pin $delay_reference]
} else {
  set reference {}
}
set_input_delay  -max $in_delay_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $in_delay_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $out_delay_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $out_delay_min -clock clk {*}$reference [all_outputs]

# A path from an input straight to an output joins two neighbours, whose own
# port delays already hold it, so it is not checked for hold here as well.
set_false_path -hold -from $data_inputs -to [all_outputs]

# A path that crosses from one submodule layout into another without a
# register is timed on both sides from the layout of its driving design.
# syn/boundary.py --delays writes the delays of such ports into a file per
# design (syn/config.mk names it), counted from the same reference as above
# and placed in the windows above (doc/implementation.rst section 6.2). They
# replace the delays above on those ports only.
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
