# =============================================================================
# glue.tcl : bw_top with its units cut out as ports
# =============================================================================

# Each unit instance is removed and its pins become ports of bw_top, so the
# reset synchronizer and the delay lines are timed against the port delays.
set units {u_admit u_hdr_parse u_key_build u_lpm u_em u_acl_walk u_acl_bucket
  u_route_sel u_ecmp u_resolve u_update u_ecc u_csr_stats u_result_fifo}

expose -evert -sep __ {*}[lmap unit $units { string cat bw_top/c: $unit }]
hierarchy -top bw_top
