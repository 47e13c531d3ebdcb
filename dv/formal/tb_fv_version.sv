// =============================================================================
// tb_fv_version.sv : random simulation of the version harness
// =============================================================================

module tb_fv_version;

  import bw_pkg::*;

  localparam int PIPE_LAT = 3;
  localparam int AXI_ID_W = 1;
  localparam int AXI_AW = 16;
  localparam int COUNT_W = 4;
  localparam int WATCHDOG = 2000000;
  localparam int INIT_CYCLES = 40;
  localparam int QUIET_CYCLES = 200;
  localparam int MIN_COMMITS = 20;
  localparam int ROW_LIMIT = 4;
  localparam logic [AXI_AW-1:0] WRITE_WINDOW = 16'h0000;
  localparam logic [AXI_AW-1:0] READ_WINDOW = 16'h1000;

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                          clk;
  logic                          rst_n = 1'b0;
  logic                          s_valid;
  logic                          init_done;
  logic                          admit_en;
  logic                          s_ready;
  logic           [AXI_ID_W-1:0] awid;
  logic           [  AXI_AW-1:0] awaddr;
  logic           [         7:0] awlen;
  logic           [         2:0] awsize;
  logic           [         1:0] awburst;
  logic                          awvalid;
  logic                          awready;
  logic           [       127:0] wdata;
  logic           [        15:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic           [AXI_ID_W-1:0] bid;
  logic           [         1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic           [AXI_ID_W-1:0] arid;
  logic           [  AXI_AW-1:0] araddr;
  logic           [         7:0] arlen;
  logic           [         2:0] arsize;
  logic           [         1:0] arburst;
  logic                          arvalid;
  logic                          arready;
  logic           [AXI_ID_W-1:0] rid;
  logic           [       127:0] rdata;
  logic           [         1:0] rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;
  logic                          rd_ret_valid;
  logic                          rd_ret_sbe;
  logic                          rd_ret_dbe;
  logic           [  WORD_W-1:0] rd_ret_data;
  bw_scrub_rd_t                  scrub_rd;
  bw_scrub_wb_t                  scrub_wb;
  logic           [ EPOCH_W-1:0] epoch;
  logic           [ COUNT_W-1:0] inflight_old;
  bw_upd_status_t                status;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bw_fv_version #(
    .PIPE_LAT(PIPE_LAT)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .init_done    (init_done),
    .admit_en     (admit_en),
    .s_ready      (s_ready),
    .s_axi_awid   (awid),
    .s_axi_awaddr (awaddr),
    .s_axi_awlen  (awlen),
    .s_axi_awsize (awsize),
    .s_axi_awburst(awburst),
    .s_axi_awvalid(awvalid),
    .s_axi_awready(awready),
    .s_axi_wdata  (wdata),
    .s_axi_wstrb  (wstrb),
    .s_axi_wlast  (wlast),
    .s_axi_wvalid (wvalid),
    .s_axi_wready (wready),
    .s_axi_bid    (bid),
    .s_axi_bresp  (bresp),
    .s_axi_bvalid (bvalid),
    .s_axi_bready (bready),
    .s_axi_arid   (arid),
    .s_axi_araddr (araddr),
    .s_axi_arlen  (arlen),
    .s_axi_arsize (arsize),
    .s_axi_arburst(arburst),
    .s_axi_arvalid(arvalid),
    .s_axi_arready(arready),
    .s_axi_rid    (rid),
    .s_axi_rdata  (rdata),
    .s_axi_rresp  (rresp),
    .s_axi_rlast  (rlast),
    .s_axi_rvalid (rvalid),
    .s_axi_rready (rready),
    .rd_ret_valid (rd_ret_valid),
    .rd_ret_sbe   (rd_ret_sbe),
    .rd_ret_dbe   (rd_ret_dbe),
    .rd_ret_data  (rd_ret_data),
    .scrub_rd     (scrub_rd),
    .scrub_wb     (scrub_wb),
    .epoch        (epoch),
    .inflight_old (inflight_old),
    .status       (status)
  );

  // Read-back data and response IDs are checked by the update unit test
  logic unused_outputs;
  assign unused_outputs = ^{
    bid, rid, rdata, rresp, rlast, rvalid, status.seq_done, status.cmd_err_code, status.rb_level,
    status.writes
  };

  // ===========================================================================
  // Counts
  // ===========================================================================

  int cycle;
  int errors;
  int commits_sent;
  int commands_sent;
  int headers;
  int errors_seen;
  int valid_pct;
  bit traffic_on;
  bit s_pending;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && s_valid && s_ready) headers <= headers + 1;
    if (rst_n && bvalid && bready && bresp != 2'b00) errors_seen <= errors_seen + 1;
  end

  // ===========================================================================
  // Header source
  // ===========================================================================

  // A waiting header stays valid until it is taken
  always @(posedge clk) begin
    s_pending <= rst_n && s_valid && !s_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      s_valid  <= 1'b0;
      admit_en <= 1'b0;
    end else begin
      s_valid  <= s_pending || (traffic_on && ($urandom_range(99) < valid_pct));
      admit_en <= ($urandom_range(99) < 95);
    end
  end

  // ===========================================================================
  // Bank read returns and scrubber
  // ===========================================================================

  always @(negedge clk) begin
    rd_ret_valid <= rst_n && dut.read_wait && !dut.mop_read && ($urandom_range(99) < 30);
    rd_ret_sbe <= ($urandom_range(99) < 10);
    rd_ret_dbe <= ($urandom_range(99) < 5);
    rd_ret_data <= {WORD_W / 32{$urandom()}};

    scrub_rd.valid <= ($urandom_range(99) < 10);
    scrub_rd.bank <= BANK_W'($urandom_range(NUM_BANKS - 1));
    scrub_rd.addr <= ADDR_W'($urandom_range(ROW_LIMIT - 1));
    // A write-back mostly follows the last scrub read, as the scrubber does
    scrub_wb.valid <= ($urandom_range(99) < 5);
    scrub_wb.data <= '0;
    if (dut.u_update.u_exec.track && ($urandom_range(99) < 80)) begin
      scrub_wb.bank <= dut.u_update.u_exec.track_bank;
      scrub_wb.addr <= dut.u_update.u_exec.track_addr;
    end else begin
      scrub_wb.bank <= BANK_W'($urandom_range(NUM_BANKS - 1));
      scrub_wb.addr <= ADDR_W'($urandom_range(ROW_LIMIT - 1));
    end
  end

  // ===========================================================================
  // Command port
  // ===========================================================================

  // Banks that exist in the minimum build, and EM banks that can take a move
  // from each other
  function automatic logic [BANK_W-1:0] random_bank();
    int bank;
    do bank = $urandom_range(NUM_BANKS - 1); while (bank_op_depth(BW_CFG_MIN, bank) == 0);
    return BANK_W'(bank);
  endfunction

  function automatic logic [127:0] header(input logic [7:0] opcode, input logic [BANK_W-1:0] bank,
                                          input logic [BANK_W-1:0] bank2, input logic [3:0] len);
    bw_cmd_hdr_t cmd;
    cmd        = '0;
    cmd.opcode = opcode;
    cmd.bank   = bank;
    cmd.addr   = ADDR_W'($urandom_range(ROW_LIMIT - 1));
    cmd.len    = len;
    cmd.bank2  = bank2;
    cmd.addr2  = ADDR_W'($urandom_range(ROW_LIMIT - 1));
    cmd.tag    = $urandom();
    return 128'(cmd);
  endfunction

  task automatic send_burst(input logic [127:0] words[$]);
    @(negedge clk);
    awid    = AXI_ID_W'($urandom());
    awaddr  = WRITE_WINDOW;
    awlen   = 8'(words.size() - 1);
    awsize  = 3'd4;
    awburst = 2'b01;
    awvalid = 1'b1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    for (int i = 0; i < words.size(); i++) begin
      while ($urandom_range(99) < 20) @(negedge clk);
      wdata  = words[i];
      wstrb  = '1;
      wlast  = (i == words.size() - 1);
      wvalid = 1'b1;
      do @(posedge clk); while (!wready);
      @(negedge clk);
      wvalid = 1'b0;
    end
  endtask

  task automatic send_command();
    logic [     127:0] words [$];
    logic [BANK_W-1:0] bank;
    int                pick;
    int                beats;

    pick = $urandom_range(99);
    bank = random_bank();
    if (pick < 25) begin
      words.push_back(header(OP_COMMIT, '0, '0, 0));
      commits_sent++;
    end else if (pick < 70) begin
      beats = bank_beats(bank);
      words.push_back(header(OP_WRITE, bank, '0, 4'(beats)));
      for (int i = 0; i < beats; i++) words.push_back({4{$urandom()}});
    end else if (pick < 80) begin
      words.push_back(header(OP_READ, bank, '0, 0));
    end else if (pick < 90) begin
      if ($urandom_range(1) == 0) begin
        words.push_back(header(
                        OP_MOVE, BK_EM_H0, ($urandom_range(1) == 0) ? BK_EM_H1 : BK_EM_HSTASH, 0));
      end else begin
        words.push_back(header(
                        OP_MOVE, BK_EM_F1, ($urandom_range(1) == 0) ? BK_EM_F0 : BK_EM_FSTASH, 0));
      end
    end else if (pick < 95) begin
      words.push_back(header(OP_MARK, '0, '0, 0));
    end else begin
      words.push_back(header(OP_NOP, '0, '0, 0));
    end
    send_burst(words);
    commands_sent++;
  endtask

  // Read-back bursts keep the read-back queue from filling
  always @(negedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (arvalid && !arready) begin
      arvalid <= 1'b1;
    end else begin
      arvalid <= ($urandom_range(99) < 10);
      arid    <= AXI_ID_W'($urandom());
      araddr  <= READ_WINDOW;
      arlen   <= 8'($urandom_range(7));
      arsize  <= 3'd4;
      arburst <= 2'b01;
    end
    rready <= ($urandom_range(99) < 80);
    bready <= ($urandom_range(99) < 80);
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    int length;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("commands=%d", length)) length = 20000;
    void'($urandom(seed));

    cycle         = 0;
    errors        = 0;
    commits_sent  = 0;
    commands_sent = 0;
    headers       = 0;
    errors_seen   = 0;
    traffic_on    = 1'b0;
    valid_pct     = 50;
    init_done     = 1'b0;
    awvalid       = 1'b0;
    wvalid        = 1'b0;
    wlast         = 1'b0;
    wdata         = '0;
    wstrb         = '0;
    awid          = '0;
    awaddr        = '0;
    awlen         = '0;
    awsize        = '0;
    awburst       = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    traffic_on = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    init_done = 1'b1;

    for (int i = 0; i < length; i++) begin
      if (i % 50 == 0) valid_pct = $urandom_range(100);
      send_command();
    end

    // Stop the headers so that every drain can finish
    traffic_on = 1'b0;
    repeat (QUIET_CYCLES) @(negedge clk);
    while (status.queue_level != '0 || dut.u_update.u_exec.step != '0) @(negedge clk);
    repeat (QUIET_CYCLES) @(negedge clk);

    if (int'(epoch) != commits_sent)
      fail($sformatf("epoch %0d after %0d commits", epoch, commits_sent));
    if (int'(status.drain_count) != commits_sent)
      fail($sformatf("%0d drains for %0d commits", status.drain_count, commits_sent));
    if (status.drain_pending) fail("drain still pending with no traffic");
    if (inflight_old != '0) fail("old-version headers left in flight");
    if (errors_seen != 0) fail($sformatf("%0d write bursts answered with an error", errors_seen));
    if (commits_sent < MIN_COMMITS) fail($sformatf("only %0d commits", commits_sent));
    if (status.drain_wait == '0) fail("no command waited on a drain");

    if (errors == 0) begin
      $display("commands %0d commits %0d headers %0d drain waits %0d", commands_sent, commits_sent,
               headers, status.drain_wait);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
