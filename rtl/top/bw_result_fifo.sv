// =============================================================================
// bw_result_fifo.sv : in-order result queue with empty bypass
// =============================================================================

module bw_result_fifo #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type result_t  = bw_pkg::bw_result_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   push_i,
  input  result_t                push_data_i,
  output logic                   m_valid,
  input  logic                   m_ready,
  output result_t                m_data,
  output logic                   pop_o
);

  assign m_valid = '0;
  assign m_data = '0;
  assign pop_o = '0;

endmodule
