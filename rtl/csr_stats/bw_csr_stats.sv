// =============================================================================
// bw_csr_stats.sv : registers, counters and interrupts
// =============================================================================

module bw_csr_stats #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter int  AXIL_AW   = 12
) (
  input  logic                   clk,
  input  logic                   rst_n,
  // register port
  input  logic [AXIL_AW-1:0]     s_axil_awaddr,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [31:0]            s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  output logic [1:0]             s_axil_bresp,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  input  logic [AXIL_AW-1:0]     s_axil_araddr,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  output logic [31:0]            s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  // control
  output logic                   admit_en_o,
  output logic                   scrub_en_o,
  output logic [bw_pkg::TKEY_W-1:0] tkey_o,
  // status and events
  input  logic                   init_done_i,
  input  logic [bw_pkg::EPOCH_W-1:0] epoch_i,
  input  bw_pkg::bw_upd_status_t upd_status_i,
  input  bw_pkg::bw_upd_evt_t    upd_evt_i,
  input  bw_pkg::bw_ecc_status_t ecc_status_i,
  input  bw_pkg::bw_ecc_irq_t    ecc_irq_i,
  output logic                   ecc_log_pop_o,
  output logic [bw_pkg::BANK_W-1:0] ecc_count_sel_o,
  input  logic [31:0]            ecc_count_i,
  input  logic                   hdr_admit_i,
  input  logic                   mslot_i,
  input  logic                   res_out_i,
  input  bw_pkg::bw_stat_evt_t   stat_i,
  output logic                   irq_o
);

  assign s_axil_awready = '0;
  assign s_axil_wready = '0;
  assign s_axil_bresp = '0;
  assign s_axil_bvalid = '0;
  assign s_axil_arready = '0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign s_axil_rvalid = '0;
  assign admit_en_o = '0;
  assign scrub_en_o = '0;
  assign tkey_o = '0;
  assign ecc_log_pop_o = '0;
  assign ecc_count_sel_o = '0;
  assign irq_o = '0;

endmodule
