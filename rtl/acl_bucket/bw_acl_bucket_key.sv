// =============================================================================
// bw_acl_bucket_key.sv : lookup key delay to the slot compares
// =============================================================================

// key_i is the walk's key output register and key_o the compare register
// that all eight slots share, so both ports are registered.
module bw_acl_bucket_key #(
    parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT
) (
    input  logic                clk,
    input  bw_pkg::bw_acl_key_t key_i,
    output bw_pkg::bw_acl_key_t key_o
);

  import bw_pkg::*;

  localparam int LEAF_LAT = tbl_lat(
      int'(bk_acl_leaf(0)), 2 ** CFG.acl_leaf_aw, $bits(bw_acl_rule_t), 1
  );

  // ===========================================================================
  // Key beside the leaf read
  // ===========================================================================

  bw_acl_key_t key_r;

  bw_delay #(
      .data_t(bw_acl_key_t),
      .CYCLES(LEAF_LAT)
  ) u_leaf_key (
      .clk (clk),
      .din (key_i),
      .dout(key_r)
  );

  // ===========================================================================
  // Compare register
  // ===========================================================================

  always_ff @(posedge clk) begin
    key_o <= key_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_key_delay;
    @(posedge clk) ##(LEAF_LAT+1) key_o == $past(
        key_i, LEAF_LAT + 1
    );
  endproperty
  a_key_delay :
  assert property (p_key_delay);
`endif

endmodule
