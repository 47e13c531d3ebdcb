// =============================================================================
// tb_top.sv : top-level testbench around bw_top
// =============================================================================

`timescale 1ps / 1ps

module tb_top;

  import bw_pkg::*;
  import bw_tb_pkg::*;
  import bw_top_tests_pkg::*;

  // 360 MHz
  localparam int CLK_HALF_PS = 1388;

  logic clk;

  bw_port_if port (.clk(clk));

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  longint unsigned max_cycles;

  initial begin
    port.cycle = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    // counted at the falling edge so every class reads one value per cycle
    forever begin
      @(negedge clk);
      port.cycle = port.cycle + 1;
      if (port.cycle > max_cycles) $fatal(1, "watchdog: %0d cycles without the end of the test", max_cycles);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  bw_top dut (
    .clk           (clk),
    .rst_n         (port.rst_n),
    .s_hdr_tvalid  (port.s_hdr_tvalid),
    .s_hdr_tready  (port.s_hdr_tready),
    .s_hdr_tdata   (port.s_hdr_tdata),
    .s_hdr_tkeep   (port.s_hdr_tkeep),
    .s_hdr_tlast   (port.s_hdr_tlast),
    .s_hdr_tuser   (port.s_hdr_tuser),
    .m_res_tvalid  (port.m_res_tvalid),
    .m_res_tready  (port.m_res_tready),
    .m_res_tdata   (port.m_res_tdata),
    .m_res_tlast   (port.m_res_tlast),
    .s_axi_awid    (port.s_axi_awid),
    .s_axi_awaddr  (port.s_axi_awaddr),
    .s_axi_awlen   (port.s_axi_awlen),
    .s_axi_awsize  (port.s_axi_awsize),
    .s_axi_awburst (port.s_axi_awburst),
    .s_axi_awvalid (port.s_axi_awvalid),
    .s_axi_awready (port.s_axi_awready),
    .s_axi_wdata   (port.s_axi_wdata),
    .s_axi_wstrb   (port.s_axi_wstrb),
    .s_axi_wlast   (port.s_axi_wlast),
    .s_axi_wvalid  (port.s_axi_wvalid),
    .s_axi_wready  (port.s_axi_wready),
    .s_axi_bid     (port.s_axi_bid),
    .s_axi_bresp   (port.s_axi_bresp),
    .s_axi_bvalid  (port.s_axi_bvalid),
    .s_axi_bready  (port.s_axi_bready),
    .s_axi_arid    (port.s_axi_arid),
    .s_axi_araddr  (port.s_axi_araddr),
    .s_axi_arlen   (port.s_axi_arlen),
    .s_axi_arsize  (port.s_axi_arsize),
    .s_axi_arburst (port.s_axi_arburst),
    .s_axi_arvalid (port.s_axi_arvalid),
    .s_axi_arready (port.s_axi_arready),
    .s_axi_rid     (port.s_axi_rid),
    .s_axi_rdata   (port.s_axi_rdata),
    .s_axi_rresp   (port.s_axi_rresp),
    .s_axi_rlast   (port.s_axi_rlast),
    .s_axi_rvalid  (port.s_axi_rvalid),
    .s_axi_rready  (port.s_axi_rready),
    .s_axil_awaddr (port.s_axil_awaddr),
    .s_axil_awvalid(port.s_axil_awvalid),
    .s_axil_awready(port.s_axil_awready),
    .s_axil_wdata  (port.s_axil_wdata),
    .s_axil_wstrb  (port.s_axil_wstrb),
    .s_axil_wvalid (port.s_axil_wvalid),
    .s_axil_wready (port.s_axil_wready),
    .s_axil_bresp  (port.s_axil_bresp),
    .s_axil_bvalid (port.s_axil_bvalid),
    .s_axil_bready (port.s_axil_bready),
    .s_axil_araddr (port.s_axil_araddr),
    .s_axil_arvalid(port.s_axil_arvalid),
    .s_axil_arready(port.s_axil_arready),
    .s_axil_rdata  (port.s_axil_rdata),
    .s_axil_rresp  (port.s_axil_rresp),
    .s_axil_rvalid (port.s_axil_rvalid),
    .s_axil_rready (port.s_axil_rready),
    .irq           (port.irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    string       name;
    longint      seed;
    bw_env       env;
    bw_top_test  test;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_top: test %s seed %0d", name, seed);

    // rst_n falls after time 0, so that every flop with an asynchronous reset
    // sees the edge whatever its random initial value
    port.rst_n = 1'b1;
    #1;
    port.rst_n = 1'b0;
    env = new(port, 64'(seed));
    env.drive_idle();
    test = bw_top_test::create(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    test.run();
  end

endmodule
