// =============================================================================
// bw_acl_walk_pnr_level.sv : one ACL walk level laid out alone
// =============================================================================

module bw_acl_walk_pnr_level #(
    parameter bw_pkg::bw_cfg_t CFG   = bw_pkg::BW_CFG_DEFAULT,
    parameter int              LEVEL = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_init_t                         init_i,
    input  bw_pkg::bw_mop_t                          mop_i,
    output logic                                     node_done_o,
    output logic                                     hash_done_o,
    output logic                                     desc_done_o,
    output bw_pkg::bw_rd_ret_t                       rd_ret_o,
    output logic                                     node_sbe_o,
    output logic                                     node_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] node_err_addr_o,
    output logic                                     hash_sbe_o,
    output logic                                     hash_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] hash_err_addr_o,
    output logic                                     desc_sbe_o,
    output logic                                     desc_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] desc_err_addr_o,
    input  bw_pkg::bw_slot_t                         slot_i,
    input  bw_pkg::bw_acl_key_t                      key_i,
    input  bw_pkg::bw_err_t                          err_i,
    input  bw_pkg::bw_acl_ptr_t                      ptr_i,
    output bw_pkg::bw_slot_t                         slot_o,
    output bw_pkg::bw_acl_key_t                      key_o,
    output bw_pkg::bw_err_t                          err_o,
    output bw_pkg::bw_acl_ptr_t                      ptr_o
);

  bw_acl_level #(
      .CFG     (CFG),
      .LEVEL   (LEVEL),
      .mop_t   (bw_pkg::bw_mop_t),
      .rd_ret_t(bw_pkg::bw_rd_ret_t)
  ) u_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_i         (init_i),
      .mop_i          (mop_i),
      .node_done_o    (node_done_o),
      .hash_done_o    (hash_done_o),
      .desc_done_o    (desc_done_o),
      .rd_ret_o       (rd_ret_o),
      .node_sbe_o     (node_sbe_o),
      .node_dbe_o     (node_dbe_o),
      .node_err_addr_o(node_err_addr_o),
      .hash_sbe_o     (hash_sbe_o),
      .hash_dbe_o     (hash_dbe_o),
      .hash_err_addr_o(hash_err_addr_o),
      .desc_sbe_o     (desc_sbe_o),
      .desc_dbe_o     (desc_dbe_o),
      .desc_err_addr_o(desc_err_addr_o),
      .slot_i         (slot_i),
      .key_i          (key_i),
      .err_i          (err_i),
      .ptr_i          (ptr_i),
      .slot_o         (slot_o),
      .key_o          (key_o),
      .err_o          (err_o),
      .ptr_o          (ptr_o)
  );

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (LEVEL < 0 || LEVEL >= bw_pkg::ACL_LEVELS) begin : g_level_range
    $error("bw_acl_walk_pnr_level: LEVEL %0d is not a walk level", LEVEL);
  end

endmodule
