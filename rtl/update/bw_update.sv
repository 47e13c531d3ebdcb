// =============================================================================
// bw_update.sv : command port, maintenance slots, epoch and drain
// =============================================================================

module bw_update #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter int  AXI_ID_W  = 4,
  parameter int  AXI_AW    = 16,
  parameter type mop_t     = bw_pkg::bw_mop_t,
  parameter type rd_ret_t  = bw_pkg::bw_rd_ret_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  // command port
  input  logic [AXI_ID_W-1:0]    s_axi_awid,
  input  logic [AXI_AW-1:0]      s_axi_awaddr,
  input  logic [7:0]             s_axi_awlen,
  input  logic [2:0]             s_axi_awsize,
  input  logic [1:0]             s_axi_awburst,
  input  logic                   s_axi_awvalid,
  output logic                   s_axi_awready,
  input  logic [127:0]           s_axi_wdata,
  input  logic [15:0]            s_axi_wstrb,
  input  logic                   s_axi_wlast,
  input  logic                   s_axi_wvalid,
  output logic                   s_axi_wready,
  output logic [AXI_ID_W-1:0]    s_axi_bid,
  output logic [1:0]             s_axi_bresp,
  output logic                   s_axi_bvalid,
  input  logic                   s_axi_bready,
  input  logic [AXI_ID_W-1:0]    s_axi_arid,
  input  logic [AXI_AW-1:0]      s_axi_araddr,
  input  logic [7:0]             s_axi_arlen,
  input  logic [2:0]             s_axi_arsize,
  input  logic [1:0]             s_axi_arburst,
  input  logic                   s_axi_arvalid,
  output logic                   s_axi_arready,
  output logic [AXI_ID_W-1:0]    s_axi_rid,
  output logic [127:0]           s_axi_rdata,
  output logic [1:0]             s_axi_rresp,
  output logic                   s_axi_rlast,
  output logic                   s_axi_rvalid,
  input  logic                   s_axi_rready,
  // initialization
  input  logic                   init_done_i,
  // admission
  output logic                   mslot_req_o,
  output logic [bw_pkg::BANKS-1:0] mslot_mask_o,
  input  logic                   mslot_grant_i,
  output logic [bw_pkg::EPOCH_W-1:0] epoch_o,
  input  logic                   hdr_admit_i,
  input  logic                   hdr_version_i,
  input  logic                   res_push_i,
  input  logic                   res_version_i,
  // table operations
  output mop_t                   mop_o,
  input  logic [bw_pkg::BANKS-1:0] done_i,
  input  rd_ret_t                rd_ret_i,
  // scrubber
  input  bw_pkg::bw_scrub_rd_t   scrub_rd_i,
  output logic                   scrub_rd_ack_o,
  input  bw_pkg::bw_scrub_wb_t   scrub_wb_i,
  output logic                   scrub_wb_ack_o,
  output logic                   scrub_wb_cancel_o,
  output rd_ret_t                scrub_ret_o,
  // status
  output bw_pkg::bw_upd_status_t status_o,
  output bw_pkg::bw_upd_evt_t    evt_o
);

  assign s_axi_awready = '0;
  assign s_axi_wready = '0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_bvalid = '0;
  assign s_axi_arready = '0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = '0;
  assign s_axi_rvalid = '0;
  assign mslot_req_o = '0;
  assign mslot_mask_o = '0;
  assign epoch_o = '0;
  assign mop_o = '0;
  assign scrub_rd_ack_o = '0;
  assign scrub_wb_ack_o = '0;
  assign scrub_wb_cancel_o = '0;
  assign scrub_ret_o = '0;
  assign status_o = '0;
  assign evt_o = '0;

endmodule
