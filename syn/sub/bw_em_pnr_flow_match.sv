// =============================================================================
// bw_em_pnr_flow_match.sv : EM flow table entry compare laid out alone
// =============================================================================

// The flow table gives its two choice banks and its stash a compare each.
// They differ only in their entry count, EM_WAYS for a choice bank and
// CFG.em_stash for the stash, which are equal in every build, so that this
// design stands for all three.
module bw_em_pnr_flow_match #(
    parameter  bw_pkg::bw_cfg_t CFG     = bw_pkg::BW_CFG_DEFAULT,
    localparam int              ENTRIES = bw_pkg::EM_WAYS,
    localparam int              ENTRY_W = $bits(bw_pkg::bw_em_flow_t),
    localparam int              KEY_W   = ENTRY_W - 2 - $bits(bw_pkg::bw_route_t)
) (
    input  logic                                         clk,
    input  logic              [ENTRIES-1:0][ENTRY_W-1:0] data_i,
    input  logic              [ENTRIES-1:0]              dbe_i,
    input  logic                                         version_i,
    input  logic              [  KEY_W-1:0]              key_i,
    output logic              [ENTRIES-1:0]              eq_lo_o,
    output logic              [ENTRIES-1:0]              eq_hi_o,
    output logic              [ENTRIES-1:0]              usable_o,
    output bw_pkg::bw_route_t [ENTRIES-1:0]              route_o,
    output logic              [ENTRIES-1:0]              dbe_o
);

  bw_em_match #(
      .entry_t(bw_pkg::bw_em_flow_t),
      .ENTRIES(ENTRIES)
  ) u_match (
      .clk      (clk),
      .data_i   (data_i),
      .dbe_i    (dbe_i),
      .version_i(version_i),
      .key_i    (key_i),
      .eq_lo_o  (eq_lo_o),
      .eq_hi_o  (eq_hi_o),
      .usable_o (usable_o),
      .route_o  (route_o),
      .dbe_o    (dbe_o)
  );

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (CFG.em_stash != ENTRIES) begin : g_stash_entries
    $error("bw_em_pnr_flow_match: %0d stash entries, the stash compare differs", CFG.em_stash);
  end

endmodule
