// =============================================================================
// bw_route_sel.sv : route priority selection
// =============================================================================

module bw_route_sel #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type lpm_out_t = bw_pkg::bw_lpm_out_t,
  parameter type em_out_t  = bw_pkg::bw_em_out_t,
  parameter type route_sel_t = bw_pkg::bw_route_sel_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  bw_pkg::bw_slot_t       slot_i,
  input  bw_pkg::bw_meta_t       meta_i,
  input  lpm_out_t               lpm_i,
  input  em_out_t                em_i,
  output bw_pkg::bw_slot_t       slot_o,
  output route_sel_t             route_o
);

  assign slot_o = '0;
  assign route_o = '0;

endmodule
