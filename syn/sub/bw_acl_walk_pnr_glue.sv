// =============================================================================
// bw_acl_walk_pnr_glue.sv : ACL walk glue, levels cut out
// =============================================================================

module bw_acl_walk_pnr_glue #(
    parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_init_t                         init_i,
    input  bw_pkg::bw_mop_t                          mop_i,
    output logic                 [bw_pkg::BANKS-1:0] done_o,
    output bw_pkg::bw_rd_ret_t                       rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                      ecc_evt_o,
    input  bw_pkg::bw_slot_t                         slot_i,
    input  bw_pkg::bw_profile_t                      profile_i,
    input  bw_pkg::bw_keys_t                         keys_i,
    output bw_pkg::bw_slot_t                         slot_o,
    output bw_pkg::bw_walk_out_t                     walk_o
);

  bw_acl_walk #(
      .CFG       (CFG),
      .keys_t    (bw_pkg::bw_keys_t),
      .walk_out_t(bw_pkg::bw_walk_out_t),
      .mop_t     (bw_pkg::bw_mop_t),
      .rd_ret_t  (bw_pkg::bw_rd_ret_t)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_i   (init_i),
      .mop_i    (mop_i),
      .done_o   (done_o),
      .rd_ret_o (rd_ret_o),
      .ecc_evt_o(ecc_evt_o),
      .slot_i   (slot_i),
      .profile_i(profile_i),
      .keys_i   (keys_i),
      .slot_o   (slot_o),
      .walk_o   (walk_o)
  );

endmodule
