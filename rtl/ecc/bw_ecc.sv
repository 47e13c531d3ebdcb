// =============================================================================
// bw_ecc.sv : table initialization, scrubber and error log
// =============================================================================

module bw_ecc #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter int  SOURCES   = 6,
  parameter type rd_ret_t  = bw_pkg::bw_rd_ret_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  output bw_pkg::bw_init_t       init_o,
  output logic                   init_done_o,
  input  logic                   scrub_en_i,
  output bw_pkg::bw_scrub_rd_t   scrub_rd_o,
  input  logic                   scrub_rd_ack_i,
  input  rd_ret_t                scrub_ret_i,
  output bw_pkg::bw_scrub_wb_t   scrub_wb_o,
  input  logic                   scrub_wb_ack_i,
  input  logic                   scrub_wb_cancel_i,
  input  bw_pkg::bw_ecc_evt_t [SOURCES-1:0] evt_i,
  input  logic                   log_pop_i,
  input  logic [bw_pkg::BANK_W-1:0] count_sel_i,
  output logic [31:0]            count_o,
  output bw_pkg::bw_ecc_status_t status_o,
  output bw_pkg::bw_ecc_irq_t    irq_o
);

  assign init_o = '0;
  assign init_done_o = '0;
  assign scrub_rd_o = '0;
  assign scrub_wb_o = '0;
  assign count_o = '0;
  assign status_o = '0;
  assign irq_o = '0;

endmodule
