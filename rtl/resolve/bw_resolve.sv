// =============================================================================
// bw_resolve.sv : final action, exception override and result
// =============================================================================

module bw_resolve #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type ecmp_out_t = bw_pkg::bw_ecmp_out_t,
  parameter type acl_out_t = bw_pkg::bw_acl_out_t,
  parameter type result_t  = bw_pkg::bw_result_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  bw_pkg::bw_slot_t       slot_i,
  input  bw_pkg::bw_meta_t       meta_i,
  input  ecmp_out_t              ecmp_i,
  input  acl_out_t               acl_i,
  output logic                   res_valid_o,
  output logic                   res_version_o,
  output result_t                res_o,
  output bw_pkg::bw_stat_evt_t   stat_o
);

  assign res_valid_o = '0;
  assign res_version_o = '0;
  assign res_o = '0;
  assign stat_o = '0;

endmodule
