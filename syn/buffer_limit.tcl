# =============================================================================
# buffer_limit.tcl : timing repair with a design's own buffer limit
# =============================================================================

# The stock limit of 20 percent of the instances stops hold repair of a
# design whose inputs feed hundreds of flops directly, each of which needs
# its own hold buffers, so the flow's repair takes BW_MAX_BUFFER_PERCENT.
if {[info procs bw_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper bw_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    bw_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(BW_MAX_BUFFER_PERCENT)
  }
}
