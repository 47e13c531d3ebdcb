// =============================================================================
// bw_port_if.sv : every port of bw_top for the testbench
// =============================================================================

`timescale 1ps / 1ps

// Every signal is driven or sampled by the classes through a virtual
// interface, which lint cannot see.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface bw_port_if (
  input logic clk
);

  logic                         rst_n;

  // header stream
  logic                         s_hdr_tvalid;
  logic                         s_hdr_tready;
  logic [bw_pkg::HDR_W-1:0]     s_hdr_tdata;
  logic [bw_pkg::HDR_BYTES-1:0] s_hdr_tkeep;
  logic                         s_hdr_tlast;
  logic [bw_pkg::TUSER_W-1:0]   s_hdr_tuser;

  // result stream
  logic                         m_res_tvalid;
  logic                         m_res_tready;
  logic [bw_pkg::RES_W-1:0]     m_res_tdata;
  logic                         m_res_tlast;

  // command port
  logic [3:0]                   s_axi_awid;
  logic [15:0]                  s_axi_awaddr;
  logic [7:0]                   s_axi_awlen;
  logic [2:0]                   s_axi_awsize;
  logic [1:0]                   s_axi_awburst;
  logic                         s_axi_awvalid;
  logic                         s_axi_awready;
  logic [127:0]                 s_axi_wdata;
  logic [15:0]                  s_axi_wstrb;
  logic                         s_axi_wlast;
  logic                         s_axi_wvalid;
  logic                         s_axi_wready;
  logic [3:0]                   s_axi_bid;
  logic [1:0]                   s_axi_bresp;
  logic                         s_axi_bvalid;
  logic                         s_axi_bready;
  logic [3:0]                   s_axi_arid;
  logic [15:0]                  s_axi_araddr;
  logic [7:0]                   s_axi_arlen;
  logic [2:0]                   s_axi_arsize;
  logic [1:0]                   s_axi_arburst;
  logic                         s_axi_arvalid;
  logic                         s_axi_arready;
  logic [3:0]                   s_axi_rid;
  logic [127:0]                 s_axi_rdata;
  logic [1:0]                   s_axi_rresp;
  logic                         s_axi_rlast;
  logic                         s_axi_rvalid;
  logic                         s_axi_rready;

  // registers
  logic [11:0]                  s_axil_awaddr;
  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic [31:0]                  s_axil_wdata;
  logic [3:0]                   s_axil_wstrb;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic [1:0]                   s_axil_bresp;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic [11:0]                  s_axil_araddr;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic [31:0]                  s_axil_rdata;
  logic [1:0]                   s_axil_rresp;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;

  logic                         irq;

  // cycle count since time zero
  longint unsigned              cycle;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
