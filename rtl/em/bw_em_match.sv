// =============================================================================
// bw_em_match.sv : read and match stages of one EM table source
// =============================================================================

// The entries of one source of a cuckoo table (a choice bank or the stash),
// from the table's read register to its match registers. The table keeps the
// key and version of the read stage and the select stage. The key compare is
// split in two halves, which the select stage joins.
module bw_em_match #(
    parameter  type entry_t  = bw_pkg::bw_em_host_t,
    parameter  int  ENTRIES  = bw_pkg::EM_WAYS,
    localparam int  ENTRY_W  = $bits(entry_t),
    localparam int  ROUTE_W  = $bits(bw_pkg::bw_route_t),
    localparam int  LIVE_W   = 2,
    localparam int  KEY_W    = ENTRY_W - LIVE_W - ROUTE_W,
    localparam int  KEY_LO_W = KEY_W / 2,
    localparam int  KEY_HI_W = KEY_W - KEY_LO_W
) (
    input  logic                                         clk,
    // cycle before the read stage
    input  logic              [ENTRIES-1:0][ENTRY_W-1:0] data_i,
    input  logic              [ENTRIES-1:0]              dbe_i,
    // read stage, from the table's registers
    input  logic                                         version_i,
    input  logic              [  KEY_W-1:0]              key_i,
    // select stage
    output logic              [ENTRIES-1:0]              eq_lo_o,
    output logic              [ENTRIES-1:0]              eq_hi_o,
    output logic              [ENTRIES-1:0]              usable_o,
    output bw_pkg::bw_route_t [ENTRIES-1:0]              route_o,
    output logic              [ENTRIES-1:0]              dbe_o
);

  // ===========================================================================
  // Read stage
  // ===========================================================================

  entry_t [ENTRIES-1:0] word_match;
  logic   [ENTRIES-1:0] dbe_match;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      word_match[e] <= entry_t'(data_i[e]);
    end
    dbe_match <= dbe_i;
  end

  // ===========================================================================
  // Match stage
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      eq_lo_o[e]  <= word_match[e][ROUTE_W+:KEY_LO_W] == key_i[KEY_LO_W-1:0];
      eq_hi_o[e]  <= word_match[e][ROUTE_W+KEY_LO_W+:KEY_HI_W] == key_i[KEY_W-1:KEY_LO_W];
      usable_o[e] <= word_match[e].live[version_i] && !dbe_match[e];
      route_o[e]  <= word_match[e].route;
    end
    dbe_o <= dbe_match;
  end

endmodule
