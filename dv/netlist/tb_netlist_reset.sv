// =============================================================================
// tb_netlist_reset.sv : control outputs of a bw_top netlist after reset
// =============================================================================

`timescale 1ps / 1ps

module tb_netlist_reset;

  // verilog_format: off
  localparam int CLK_HALF_PS   = 1388;
  localparam int RESET_CYCLES  = 8;
  localparam int QUIET_CYCLES  = 2;
  localparam int CHECK_CYCLES  = 600;
  localparam int HDR_W         = 1024;
  localparam int HDR_BYTES     = 128;
  localparam int TUSER_W       = 26;
  localparam int RES_W         = 128;
  localparam int AXI_ID_W      = 4;
  localparam int AXI_AW        = 16;
  localparam int AXIL_AW       = 12;
  // verilog_format: on

  logic                clk;
  logic                rst_n;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                s_hdr_tready;
  logic                m_res_tvalid;
  logic [   RES_W-1:0] m_res_tdata;
  logic                m_res_tlast;
  logic                s_axi_awready;
  logic                s_axi_wready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [         1:0] s_axi_bresp;
  logic                s_axi_bvalid;
  logic                s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [       127:0] s_axi_rdata;
  logic [         1:0] s_axi_rresp;
  logic                s_axi_rlast;
  logic                s_axi_rvalid;
  logic                s_axil_awready;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_arready;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                irq;

  // Inputs idle and known, every ready asserted
  bw_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_hdr_tvalid  (1'b0),
      .s_hdr_tready  (s_hdr_tready),
      .s_hdr_tdata   ({HDR_W{1'b0}}),
      .s_hdr_tkeep   ({HDR_BYTES{1'b0}}),
      .s_hdr_tlast   (1'b0),
      .s_hdr_tuser   ({TUSER_W{1'b0}}),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (1'b1),
      .m_res_tdata   (m_res_tdata),
      .m_res_tlast   (m_res_tlast),
      .s_axi_awid    ({AXI_ID_W{1'b0}}),
      .s_axi_awaddr  ({AXI_AW{1'b0}}),
      .s_axi_awlen   (8'd0),
      .s_axi_awsize  (3'd4),
      .s_axi_awburst (2'd1),
      .s_axi_awvalid (1'b0),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (128'd0),
      .s_axi_wstrb   (16'd0),
      .s_axi_wlast   (1'b0),
      .s_axi_wvalid  (1'b0),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (1'b1),
      .s_axi_arid    ({AXI_ID_W{1'b0}}),
      .s_axi_araddr  ({AXI_AW{1'b0}}),
      .s_axi_arlen   (8'd0),
      .s_axi_arsize  (3'd4),
      .s_axi_arburst (2'd1),
      .s_axi_arvalid (1'b0),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (1'b1),
      .s_axil_awaddr ({AXIL_AW{1'b0}}),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr ({AXIL_AW{1'b0}}),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .irq           (irq)
  );

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  int unknown_cycles;
  int busy_cycles;

  function automatic string unknown_names();
    string names;
    names = "";
    if ($isunknown(s_hdr_tready)) names = {names, " s_hdr_tready"};
    if ($isunknown(m_res_tvalid)) names = {names, " m_res_tvalid"};
    if ($isunknown(m_res_tlast)) names = {names, " m_res_tlast"};
    if ($isunknown(s_axi_awready)) names = {names, " s_axi_awready"};
    if ($isunknown(s_axi_wready)) names = {names, " s_axi_wready"};
    if ($isunknown(s_axi_bvalid)) names = {names, " s_axi_bvalid"};
    if ($isunknown(s_axi_bresp)) names = {names, " s_axi_bresp"};
    if ($isunknown(s_axi_arready)) names = {names, " s_axi_arready"};
    if ($isunknown(s_axi_rvalid)) names = {names, " s_axi_rvalid"};
    if ($isunknown(s_axi_rresp)) names = {names, " s_axi_rresp"};
    if ($isunknown(s_axi_rlast)) names = {names, " s_axi_rlast"};
    if ($isunknown(s_axil_awready)) names = {names, " s_axil_awready"};
    if ($isunknown(s_axil_wready)) names = {names, " s_axil_wready"};
    if ($isunknown(s_axil_bvalid)) names = {names, " s_axil_bvalid"};
    if ($isunknown(s_axil_bresp)) names = {names, " s_axil_bresp"};
    if ($isunknown(s_axil_arready)) names = {names, " s_axil_arready"};
    if ($isunknown(s_axil_rvalid)) names = {names, " s_axil_rvalid"};
    if ($isunknown(s_axil_rresp)) names = {names, " s_axil_rresp"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  task automatic check_known(input int cycle);
    string names;
    names = unknown_names();
    if (names != "") begin
      unknown_cycles++;
      if (unknown_cycles <= 10) $display("cycle %0d after reset: unknown%s", cycle, names);
    end
  endtask

  // No port accepts or offers a transfer while reset is asserted and for two
  // cycles after its release (Interface, section 11).
  task automatic check_quiet(input string phase);
    if ({s_hdr_tready, m_res_tvalid, s_axi_awready, s_axi_wready, s_axi_arready,
         s_axil_awready, s_axil_wready, s_axil_arready} !== '0) begin
      busy_cycles++;
      if (busy_cycles <= 10) begin
        $display("%s: s_hdr_tready %b m_res_tvalid %b s_axi_awready %b wready %b arready %b",
                 phase, s_hdr_tready, m_res_tvalid, s_axi_awready, s_axi_wready, s_axi_arready);
        $display("%s: s_axil_awready %b wready %b arready %b", phase, s_axil_awready,
                 s_axil_wready, s_axil_arready);
      end
    end
  endtask

  // Every register and memory starts unknown, as the cell and macro models
  // leave them. The outputs are sampled each cycle from the release on.
  string before_reset;

  initial begin
    unknown_cycles = 0;
    busy_cycles    = 0;
    rst_n          = 1'b1;

    // Before the first clock edge and without reset some output must be
    // unknown, or the netlist is missing or the check cannot see X.
    #(CLK_HALF_PS / 2);
    before_reset = unknown_names();
    $display("unknown before reset:%s", before_reset);

    rst_n = 1'b0;
    #1;
    check_quiet("reset asserted");
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);
      if (cycle < QUIET_CYCLES) check_quiet($sformatf("cycle %0d after reset", cycle));
    end

    if (before_reset == "") begin
      $display("TEST FAILED: every control output known before reset");
    end else if (busy_cycles != 0) begin
      $display("TEST FAILED: a port ready or valid in %0d cycles of reset", busy_cycles);
    end else if (unknown_cycles == 0) begin
      $display("TEST PASSED: every control output known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("TEST FAILED: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
