// =============================================================================
// bw_acl_bucket.sv : leaf rule compare and priority select
// =============================================================================

module bw_acl_bucket #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type walk_out_t = bw_pkg::bw_walk_out_t,
  parameter type acl_out_t = bw_pkg::bw_acl_out_t,
  parameter type mop_t     = bw_pkg::bw_mop_t,
  parameter type rd_ret_t  = bw_pkg::bw_rd_ret_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  bw_pkg::bw_init_t       init_i,
  input  mop_t                   mop_i,
  output logic [bw_pkg::BANKS-1:0] done_o,
  output rd_ret_t                rd_ret_o,
  output bw_pkg::bw_ecc_evt_t    ecc_evt_o,
  input  bw_pkg::bw_slot_t       slot_i,
  input  walk_out_t              walk_i,
  output acl_out_t               acl_o
);

  assign done_o = '0;
  assign rd_ret_o = '0;
  assign ecc_evt_o = '0;
  assign acl_o = '0;

endmodule
