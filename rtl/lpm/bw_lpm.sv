// =============================================================================
// bw_lpm.sv : tree-bitmap longest-prefix match
// =============================================================================

module bw_lpm #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type keys_t    = bw_pkg::bw_keys_t,
  parameter type lpm_out_t = bw_pkg::bw_lpm_out_t,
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
  input  keys_t                  keys_i,
  output bw_pkg::bw_slot_t       slot_o,
  output lpm_out_t               lpm_o
);

  assign done_o = '0;
  assign rd_ret_o = '0;
  assign ecc_evt_o = '0;
  assign slot_o = '0;
  assign lpm_o = '0;

endmodule
