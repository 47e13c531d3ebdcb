// =============================================================================
// tb_csr_stats.sv : register block and counter testbench
// =============================================================================

module tb_csr_stats;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_DEFAULT;
  localparam int WATCHDOG = 3000000;

  // ===========================================================================
  // Register map, from the register section
  // ===========================================================================

  localparam int R_ID = 'h000;
  localparam int R_VERSION = 'h004;
  localparam int R_CONFIG0 = 'h008;
  localparam int R_CONFIG1 = 'h00C;
  localparam int R_CONFIG2 = 'h010;
  localparam int R_CONFIG3 = 'h014;
  localparam int R_CONFIG4 = 'h018;
  localparam int R_CONFIG5 = 'h01C;
  localparam int R_CONFIG6 = 'h048;
  localparam int R_CTRL = 'h020;
  localparam int R_STATUS = 'h024;
  localparam int R_EPOCH = 'h028;
  localparam int R_SEQ_DONE = 'h02C;
  localparam int R_CMD_ERR = 'h030;
  localparam int R_DRAIN_COUNT = 'h034;
  localparam int R_DRAIN_WAIT = 'h038;
  localparam int R_WRITES = 'h03C;
  localparam int R_IRQ_STATUS = 'h040;
  localparam int R_IRQ_ENABLE = 'h044;
  localparam int R_TKEY0 = 'h080;
  localparam int R_ADMIT_LO = 'h100;
  localparam int R_ADMIT_HI = 'h104;
  localparam int R_RESULT_LO = 'h108;
  localparam int R_MSLOT_LO = 'h110;
  localparam int R_EXC_COUNT0 = 'h180;
  localparam int R_ECC_LOG_HEAD = 'h200;
  localparam int R_ECC_LOG_STATUS = 'h204;
  localparam int R_ECC_LOG_POP = 'h208;
  localparam int R_ECC_COUNT_SEL = 'h20C;
  localparam int R_ECC_COUNT = 'h210;
  localparam int R_SCRUB_PASSES = 'h214;
  localparam int R_SCRUB_POS = 'h218;
  localparam int R_RULE_SEL = 'h300;
  localparam int R_RULE_CNT_LO = 'h304;
  localparam int R_RULE_CNT_HI = 'h308;

  localparam int HOLES[9] = '{'h04C, 'h07C, 'h0A8, 'h118, 'h1C8, 'h21C, 'h30C, 'h400, 'hFFC};
  localparam int PAIRS[5] = '{200, 201, 300, 301, 302};
  localparam int POOL[5] = '{600, 601, 602, 603, 604};

  localparam int OKAY = 0;
  localparam int SLVERR = 2;

  localparam logic [7:0] RSS_KEY[40] = '{
      8'h6d,
      8'h5a,
      8'h56,
      8'hda,
      8'h25,
      8'h5b,
      8'h0e,
      8'hc2,
      8'h41,
      8'h67,
      8'h25,
      8'h3d,
      8'h43,
      8'ha3,
      8'h8f,
      8'hb0,
      8'hd0,
      8'hca,
      8'h2b,
      8'hcb,
      8'hae,
      8'h7b,
      8'h30,
      8'hb4,
      8'h77,
      8'hcb,
      8'h2d,
      8'ha3,
      8'h80,
      8'h30,
      8'hf2,
      8'h0c,
      8'h6a,
      8'h42,
      8'hb7,
      8'h3b,
      8'hbe,
      8'hac,
      8'h01,
      8'hfa
  };

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic           [       11:0] awaddr;
  logic                         awvalid;
  logic                         awready;
  logic           [       31:0] wdata;
  logic           [        3:0] wstrb;
  logic                         wvalid;
  logic                         wready;
  logic           [        1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic           [       11:0] araddr;
  logic                         arvalid;
  logic                         arready;
  logic           [       31:0] rdata;
  logic           [        1:0] rresp;
  logic                         rvalid;
  logic                         rready;
  logic                         admit_en;
  logic                         scrub_en;
  logic           [ TKEY_W-1:0] tkey;
  logic                         init_done;
  logic           [EPOCH_W-1:0] epoch;
  bw_upd_status_t               upd_status;
  bw_upd_evt_t                  upd_evt;
  bw_ecc_status_t               ecc_status;
  bw_ecc_irq_t                  ecc_irq;
  logic                         ecc_log_pop;
  logic           [ BANK_W-1:0] ecc_count_sel;
  logic           [       31:0] ecc_count;
  logic                         hdr_admit;
  logic                         mslot;
  logic                         res_out;
  bw_stat_evt_t                 stat;
  logic                         irq;
  logic                         scrub_pos_set;
  bw_scrub_pos_t                scrub_pos;
  logic                         snap_slot_req;

  always #5 clk = ~clk;

  bw_csr_stats #(
    .CFG(CFG)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awaddr  (awaddr),
    .s_axil_awvalid (awvalid),
    .s_axil_awready (awready),
    .s_axil_wdata   (wdata),
    .s_axil_wstrb   (wstrb),
    .s_axil_wvalid  (wvalid),
    .s_axil_wready  (wready),
    .s_axil_bresp   (bresp),
    .s_axil_bvalid  (bvalid),
    .s_axil_bready  (bready),
    .s_axil_araddr  (araddr),
    .s_axil_arvalid (arvalid),
    .s_axil_arready (arready),
    .s_axil_rdata   (rdata),
    .s_axil_rresp   (rresp),
    .s_axil_rvalid  (rvalid),
    .s_axil_rready  (rready),
    .admit_en_o     (admit_en),
    .scrub_en_o     (scrub_en),
    .tkey_o         (tkey),
    .init_done_i    (init_done),
    .epoch_i        (epoch),
    .upd_status_i   (upd_status),
    .upd_evt_i      (upd_evt),
    .ecc_status_i   (ecc_status),
    .ecc_irq_i      (ecc_irq),
    .ecc_log_pop_o  (ecc_log_pop),
    .ecc_count_sel_o(ecc_count_sel),
    .ecc_count_i    (ecc_count),
    .scrub_pos_set_o(scrub_pos_set),
    .scrub_pos_o    (scrub_pos),
    .snap_slot_req_o(snap_slot_req),
    .hdr_admit_i    (hdr_admit),
    .mslot_i        (mslot),
    .res_out_i      (res_out),
    .stat_i         (stat),
    .irq_o          (irq)
  );

  int cycle;
  int errors;

  int pop_count = 0;
  int pos_sets = 0;

  always @(negedge clk) cycle <= cycle + 1;
  always @(negedge clk) if (ecc_log_pop) pop_count <= pop_count + 1;
  always @(negedge clk) if (scrub_pos_set) pos_sets <= pos_sets + 1;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s: 0x%0h, want 0x%0h", what, got, want));
  endtask

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  task automatic axil_write(input int addr, input logic [31:0] data, input logic [3:0] strb, output int resp);
    fork
      begin
        repeat ($urandom_range(2)) @(negedge clk);
        awaddr  = 12'(addr);
        awvalid = 1'b1;
        #1;
        while (!awready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat ($urandom_range(2)) @(negedge clk);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        #1;
        while (!wready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    forever begin
      bready = ($urandom_range(2) != 0);
      #1;
      if (bvalid && bready) break;
      @(negedge clk);
    end
    resp = int'(bresp);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input int addr, output logic [31:0] data, output int resp);
    repeat ($urandom_range(2)) @(negedge clk);
    araddr  = 12'(addr);
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      rready = ($urandom_range(2) != 0);
      #1;
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    resp = int'(rresp);
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input int addr, input logic [31:0] data);
    int resp;
    axil_write(addr, data, 4'hf, resp);
    expect_eq($sformatf("write response at 0x%03h", addr), resp, OKAY);
  endtask

  task automatic rd(input int addr, output logic [31:0] data);
    int resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("read response at 0x%03h", addr), resp, OKAY);
  endtask

  task automatic rd_check(input int addr, input logic [31:0] want);
    logic [31:0] data;
    rd(addr, data);
    expect_eq($sformatf("register 0x%03h", addr), data, want);
  endtask

  // ===========================================================================
  // Traffic and statistics drivers, with their model counts
  // ===========================================================================

  longint model_admit;
  longint model_result;
  longint model_mslot;
  longint model_exc    [  32];
  longint model_rule   [4096];
  int     traffic_pct;
  int     stat_pct;
  int     hit_pct;
  int     hit_gap;
  int     gap_count;
  int     rule_pool    [   $];

  always @(negedge clk) begin
    hdr_admit = ($urandom_range(99) < traffic_pct);
    res_out   = ($urandom_range(99) < traffic_pct);
    mslot     = ($urandom_range(99) < traffic_pct);
    if (rst_n) begin
      model_admit += longint'(hdr_admit);
      model_result += longint'(res_out);
      model_mslot += longint'(mslot);
    end

    stat = '0;
    if (hit_gap > 0) begin
      gap_count++;
      if (gap_count >= hit_gap) begin
        gap_count     = 0;
        stat.valid    = 1'b1;
        stat.rule_hit = 1'b1;
        stat.rule     = RULE_W'(rule_pool[$urandom_range(rule_pool.size()-1)]);
      end
    end else if ($urandom_range(99) < stat_pct) begin
      stat.valid = 1'b1;
      stat.exc = EXC_W'($urandom_range(16));
      stat.action = 3'($urandom_range(4));
      stat.rule_hit = ($urandom_range(99) < hit_pct);
      stat.rule = (rule_pool.size() > 0) ? RULE_W'(rule_pool[$urandom_range(rule_pool.size()-1)]) : RULE_W'($urandom());
    end
    if (rst_n && stat.valid) begin
      model_exc[stat.exc]++;
      if (stat.rule_hit) model_rule[stat.rule]++;
    end
  end

  task automatic quiet();
    traffic_pct = 0;
    stat_pct    = 0;
    hit_gap     = 0;
    repeat (8) @(negedge clk);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_reset_values();
    logic [31:0] data;
    rd_check(R_ID, 32'h4257_4143);
    rd_check(R_VERSION, 32'h0001_0000);
    rd_check(R_CONFIG0, {16'(CFG.em_entries), 16'(CFG.acl_rules)});
    rd_check(R_CONFIG1, {8'(CFG.acl_tables), 8'(CFG.ecmp_members), 8'(CFG.vrf_bits), 8'(CFG.ports)});
    rd_check(R_CONFIG2, {8'(CFG.cmd_queue_depth), 8'(CFG.res_fifo_depth), 16'(CFG.ecmp_groups)});
    rd_check(R_CONFIG3, {8'(CFG.lpm_deep_aw), 8'(CFG.lpm_n3_aw), 8'(CFG.lpm_n2_aw), 8'(CFG.lpm_n1_aw)});
    rd_check(R_CONFIG4, {8'(CFG.em_stash), 8'(CFG.em_flow_aw), 8'(CFG.em_host_aw), 8'(CFG.lpm_res_aw)});
    rd_check(R_CONFIG5, {8'(CFG.rb_queue_depth), 8'(CFG.acl_leaf_aw), 8'(CFG.acl_hash_aw), 8'(CFG.acl_node_aw)});
    rd_check(R_CONFIG6, {16'd0, 8'd84, 8'(CFG.acl_desc_aw)});
    rd_check(R_CTRL, 32'h1);
    rd_check(R_IRQ_ENABLE, 32'h0);
    rd_check(R_IRQ_STATUS, 32'h0);
    if (admit_en !== 1'b1 || scrub_en !== 1'b0) fail("control outputs not at reset values");
    for (int n = 0; n < 10; n++) begin
      rd_check(R_TKEY0 + 4 * n, {RSS_KEY[4*n], RSS_KEY[4*n+1], RSS_KEY[4*n+2], RSS_KEY[4*n+3]});
    end
    for (int k = 0; k < 40; k++) begin
      expect_eq($sformatf("tkey_o byte %0d", k), tkey[8*k+:8], RSS_KEY[k]);
    end
    rd(R_RULE_SEL, data);
    expect_eq("RULE_SEL after reset", data, 0);
  endtask

  task automatic check_control();
    logic [31:0] data;
    int          resp;
    wr(R_CTRL, 32'h2);
    #1;
    if (admit_en !== 1'b0 || scrub_en !== 1'b1) fail("CTRL write not applied");
    rd_check(R_CTRL, 32'h2);
    wr(R_CTRL, 32'h1);
    rd_check(R_CTRL, 32'h1);

    // key bytes with partial strobes
    axil_write(R_TKEY0 + 8, 32'hA1B2C3D4, 4'b0101, resp);
    expect_eq("strobed key write", resp, OKAY);
    rd_check(R_TKEY0 + 8, {RSS_KEY[8], 8'hB2, RSS_KEY[10], 8'hD4});
    expect_eq("tkey_o byte 9", tkey[8*9+:8], 8'hB2);
    expect_eq("tkey_o byte 11", tkey[8*11+:8], 8'hD4);
    wr(R_TKEY0 + 36, 32'h01020304);
    for (int j = 0; j < 4; j++) expect_eq("tkey_o last word", tkey[8*(36+j)+:8], j + 1);

    // status inputs
    init_done                = 1'b1;
    epoch                    = 16'hBEEF;
    upd_status.drain_pending = 1'b1;
    upd_status.queue_level   = 8'd17;
    upd_status.rb_level      = 8'd5;
    upd_status.seq_done      = 32'h1234_5678;
    upd_status.cmd_err_code  = 8'h07;
    upd_status.drain_count   = 32'd99;
    upd_status.drain_wait    = 32'd1234;
    upd_status.writes        = 32'hCAFE;
    rd_check(R_STATUS, {8'd0, 8'd5, 8'd17, 6'd0, 1'b1, 1'b1});
    rd_check(R_EPOCH, 32'hBEEF);
    rd_check(R_SEQ_DONE, 32'h1234_5678);
    rd_check(R_DRAIN_COUNT, 99);
    rd_check(R_DRAIN_WAIT, 1234);
    rd_check(R_WRITES, 32'hCAFE);

    // read-only registers ignore writes, holes answer SLVERR
    wr(R_ID, 32'h0);
    rd_check(R_ID, 32'h4257_4143);
    foreach (HOLES[i]) begin
      int addr;
      addr = HOLES[i];
      axil_read(addr, data, resp);
      expect_eq($sformatf("read response at hole 0x%03h", addr), resp, SLVERR);
      axil_write(addr, 32'hFFFF_FFFF, 4'hf, resp);
      expect_eq($sformatf("write response at hole 0x%03h", addr), resp, SLVERR);
    end
  endtask

  task automatic pulse_events(input bit [6:0] causes);
    @(negedge clk);
    upd_evt.drain_done  = causes[0];
    upd_evt.cmd_err     = causes[1];
    upd_evt.seq_done    = causes[2];
    ecc_irq.sbe         = causes[3];
    ecc_irq.dbe         = causes[4];
    ecc_irq.scrub_fixed = causes[5];
    ecc_status.overflow = ecc_status.overflow | causes[6];
    @(negedge clk);
    upd_evt = '0;
    ecc_irq = '0;
  endtask

  task automatic check_interrupts();
    logic [31:0] data;
    for (int c = 0; c < 7; c++) begin
      ecc_status.overflow = 1'b0;
      @(negedge clk);
      pulse_events(7'(1 << c));
      repeat (2) @(negedge clk);
      rd_check(R_IRQ_STATUS, 32'(1 << c));
      if (irq !== 1'b0) fail("interrupt with every cause disabled");
      wr(R_IRQ_ENABLE, 32'(1 << c));
      repeat (2) @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("cause %0d enabled but irq low", c));
      wr(R_IRQ_STATUS, 32'(~(1 << c)));
      rd_check(R_IRQ_STATUS, 32'(1 << c));
      wr(R_IRQ_STATUS, 32'(1 << c));
      rd_check(R_IRQ_STATUS, 32'h0);
      repeat (2) @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("cause %0d cleared but irq high", c));
    end
    // overflow raises its cause once per rising edge
    ecc_status.overflow = 1'b1;
    repeat (4) @(negedge clk);
    wr(R_IRQ_STATUS, 32'h7f);
    repeat (4) @(negedge clk);
    rd_check(R_IRQ_STATUS, 32'h0);
    ecc_status.overflow = 1'b0;

    // command errors are counted
    repeat (5) pulse_events(7'b0000010);
    rd(R_CMD_ERR, data);
    expect_eq("CMD_ERR code", data[7:0], 8'h07);
    expect_eq("CMD_ERR count", data[31:8], 5 + 1);
    wr(R_IRQ_STATUS, 32'h7f);
    wr(R_IRQ_ENABLE, 32'h0);
  endtask

  task automatic check_ecc();
    int pops;
    int resp;
    ecc_status.head.valid   = 1'b1;
    ecc_status.head.dbe     = 1'b1;
    ecc_status.head.bank    = 7'd69;
    ecc_status.head.addr    = 20'hABCDE;
    ecc_status.level        = 8'd9;
    ecc_status.overflow     = 1'b1;
    ecc_status.scrub_passes = 32'd77;
    rd_check(R_ECC_LOG_HEAD, {3'd0, 20'hABCDE, 7'd69, 1'b1, 1'b1});
    rd_check(R_ECC_LOG_STATUS, {23'd0, 1'b1, 8'd9});
    rd_check(R_SCRUB_PASSES, 77);
    pops = pop_count;
    wr(R_ECC_LOG_POP, 32'h1);
    repeat (4) @(negedge clk);
    expect_eq("log pops per write", pop_count - pops, 1);

    // a read of the write-only register answers zero and pops nothing
    pops = pop_count;
    rd_check(R_ECC_LOG_POP, 32'h0);
    repeat (4) @(negedge clk);
    expect_eq("log pops per read", pop_count - pops, 0);
    wr(R_ECC_COUNT_SEL, 32'hFFFF_FFC5);
    expect_eq("ECC count select", ecc_count_sel, 69);
    rd_check(R_ECC_COUNT_SEL, 69);
    ecc_count = 32'h0003_0011;
    rd_check(R_ECC_COUNT, 32'h0003_0011);
    ecc_status.overflow = 1'b0;
    wr(R_IRQ_STATUS, 32'h7f);

    // scrub position: read from the scrubber, written bytes merged with it
    ecc_status.scrub_pos.bank = 7'd66;
    ecc_status.scrub_pos.addr = 20'h1_2345;
    rd_check(R_SCRUB_POS, 32'h4201_2345);
    pos_sets = 0;
    wr(R_SCRUB_POS, 32'hC50F_FFFF);
    repeat (2) @(negedge clk);
    expect_eq("position set pulses", pos_sets, 1);
    expect_eq("position bank", scrub_pos.bank, 69);
    expect_eq("position addr", scrub_pos.addr, 20'hF_FFFF);
    axil_write(R_SCRUB_POS, 32'h0000_0007, 4'b0001, resp);
    expect_eq("position write response", resp, 0);
    repeat (2) @(negedge clk);
    expect_eq("position set pulses", pos_sets, 2);
    expect_eq("position bank after byte write", scrub_pos.bank, 66);
    expect_eq("position addr after byte write", scrub_pos.addr, 20'h1_2307);
    axil_write(R_SCRUB_POS, 32'hFFFF_FFFF, 4'b0000, resp);
    repeat (2) @(negedge clk);
    expect_eq("position set pulses without strobes", pos_sets, 2);
    ecc_status.scrub_pos = '0;
  endtask

  // A snapshot request holds a slot request until a slot is granted
  task automatic check_snapshot_slot();
    quiet();
    if (snap_slot_req) fail("slot request before any snapshot");
    wr(R_RULE_SEL, 32'd7);
    repeat (2) @(negedge clk);
    if (!snap_slot_req) fail("no slot request after the RULE_SEL write");
    repeat (30) @(negedge clk);
    if (!snap_slot_req) fail("slot request dropped before a grant");
    traffic_pct = 100;
    @(negedge clk);
    traffic_pct = 0;
    repeat (2) @(negedge clk);
    if (snap_slot_req) fail("slot request held after a grant");
  endtask

  // Preload a counter just below a carry into its high half
  task automatic preload_traffic(input longint value);
    @(negedge clk);
    force dut.traffic = {value, value, value};
    @(negedge clk);
    release dut.traffic;
    model_admit  = value;
    model_result = value;
    model_mslot  = value;
  endtask

  task automatic check_wide_counters();
    logic   [31:0] lo;
    logic   [31:0] hi;
    longint        low_bound;
    longint        value;
    // the carry into the high half lands anywhere around the pair of reads
    for (int n = 0; n < 90; n++) begin
      int t;
      t = n % 3;
      quiet();
      preload_traffic({32'(n + 1), 32'hFFFF_FFFF} - 64'($urandom_range(16)));
      traffic_pct = 100;
      low_bound   = (t == 0) ? model_admit : (t == 1) ? model_result : model_mslot;
      rd(R_ADMIT_LO + 8 * t, lo);
      value = (t == 0) ? model_admit : (t == 1) ? model_result : model_mslot;
      rd(R_ADMIT_LO + 8 * t + 4, hi);
      if ({hi, lo} < low_bound || {hi, lo} > value) begin
        fail($sformatf("counter %0d read 0x%08h_%08h outside 0x%0h..0x%0h", t, hi, lo, low_bound, value));
      end
    end
    traffic_pct = 40;
    repeat (500) @(negedge clk);
    traffic_pct = 0;
    repeat (4) @(negedge clk);
    rd(R_ADMIT_LO, lo);
    rd(R_ADMIT_HI, hi);
    expect_eq("admitted headers", {hi, lo}, model_admit);
    rd(R_RESULT_LO, lo);
    rd(R_RESULT_LO + 4, hi);
    expect_eq("results", {hi, lo}, model_result);
    rd(R_MSLOT_LO, lo);
    rd(R_MSLOT_LO + 4, hi);
    expect_eq("maintenance slots", {hi, lo}, model_mslot);
  endtask

  task automatic snapshot(input int rule, output longint value, output longint low_bound, output longint high_bound);
    logic [31:0] data;
    logic [31:0] lo;
    logic [31:0] hi;
    int          polls;
    low_bound = model_rule[rule];
    wr(R_RULE_SEL, 32'(rule));
    polls = 0;
    do begin
      rd(R_RULE_SEL, data);
      polls++;
    end while (!data[31] && polls < 200);
    high_bound = model_rule[rule];
    if (!data[31]) fail($sformatf("snapshot of rule %0d never ready", rule));
    expect_eq("RULE_SEL rule field", data[11:0], rule);
    rd(R_RULE_CNT_LO, lo);
    rd(R_RULE_CNT_HI, hi);
    if (!hi[31]) fail("ready bit low in RULE_CNT_HI");
    value = {hi[15:0], lo};
  endtask

  task automatic check_rule_exact(input int rule);
    longint value;
    longint low_bound;
    longint high_bound;
    snapshot(rule, value, low_bound, high_bound);
    expect_eq($sformatf("rule %0d count", rule), value, model_rule[rule]);
  endtask

  task automatic check_rules();
    longint value;
    longint low_bound;
    longint high_bound;
    int     checked;

    // one rule hit every cycle, then every second to sixth cycle
    quiet();
    for (int gap = 1; gap <= 6; gap++) begin
      rule_pool = '{100 + gap};
      hit_gap   = gap;
      repeat (300) @(negedge clk);
    end
    // two and three rules interleaved back to back
    rule_pool = '{200, 201};
    hit_gap   = 1;
    repeat (500) @(negedge clk);
    rule_pool = '{300, 301, 300, 302};
    repeat (500) @(negedge clk);
    quiet();
    for (int gap = 1; gap <= 6; gap++) check_rule_exact(100 + gap);
    foreach (PAIRS[i]) check_rule_exact(PAIRS[i]);
    check_rule_exact(4095);
    check_rule_exact(0);

    // snapshots while the selected rule is hit every cycle
    rule_pool = '{500};
    hit_gap   = 1;
    repeat (20) @(negedge clk);
    for (int n = 0; n < 20; n++) begin
      snapshot(500, value, low_bound, high_bound);
      if (value < low_bound || value > high_bound) begin
        fail($sformatf("snapshot %0d outside %0d..%0d", value, low_bound, high_bound));
      end
    end

    // snapshots under dense random hits over a small pool
    rule_pool = '{600, 601, 602, 603, 604};
    hit_gap   = 0;
    stat_pct  = 90;
    hit_pct   = 95;
    for (int n = 0; n < 40; n++) begin
      int rule;
      rule = 600 + $urandom_range(4);
      snapshot(rule, value, low_bound, high_bound);
      if (value < low_bound || value > high_bound) begin
        fail($sformatf("rule %0d snapshot %0d outside %0d..%0d", rule, value, low_bound, high_bound));
      end
    end

    // random rules over the whole space, then exact counts of a sample
    rule_pool.delete();
    stat_pct = 60;
    hit_pct  = 70;
    repeat (20000) @(negedge clk);
    quiet();
    checked = 0;
    for (int r = 0; r < 4096 && checked < 40; r += 1 + $urandom_range(150)) begin
      check_rule_exact(r);
      checked++;
    end
    foreach (POOL[i]) check_rule_exact(POOL[i]);
    for (int e = 0; e <= 16; e++) begin
      logic [31:0] data;
      rd(R_EXC_COUNT0 + 4 * e, data);
      expect_eq($sformatf("exception %0d count", e), data, model_exc[e]);
    end
  endtask

  task automatic check_second_reset();
    longint value;
    longint low_bound;
    longint high_bound;
    quiet();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (awready || wready || arready) fail("ready in reset");
    repeat (3) @(negedge clk);
    if (awready || wready || arready) fail("ready in reset");
    rst_n = 1'b1;
    foreach (model_rule[r]) model_rule[r] = 0;
    snapshot(101, value, low_bound, high_bound);
    expect_eq("rule count after reset", value, 0);
    snapshot(500, value, low_bound, high_bound);
    expect_eq("rule count after reset", value, 0);
    rule_pool = '{101};
    hit_gap   = 1;
    repeat (50) @(negedge clk);
    quiet();
    check_rule_exact(101);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle        = 0;
    errors       = 0;
    awaddr       = '0;
    awvalid      = 1'b0;
    wdata        = '0;
    wstrb        = '0;
    wvalid       = 1'b0;
    bready       = 1'b0;
    araddr       = '0;
    arvalid      = 1'b0;
    rready       = 1'b0;
    init_done    = 1'b0;
    epoch        = '0;
    upd_status   = '0;
    upd_evt      = '0;
    ecc_status   = '0;
    ecc_irq      = '0;
    ecc_count    = '0;
    traffic_pct  = 0;
    stat_pct     = 0;
    hit_pct      = 0;
    hit_gap      = 0;
    gap_count    = 0;
    model_admit  = 0;
    model_result = 0;
    model_mslot  = 0;
    foreach (model_exc[e]) model_exc[e] = 0;
    foreach (model_rule[r]) model_rule[r] = 0;

    repeat (3) @(negedge clk);
    if (awready || wready || arready) fail("ready in reset");
    rst_n = 1'b1;

    $display("phase reset_values at %0d", cycle);
    check_reset_values();
    $display("phase control at %0d", cycle);
    check_control();
    $display("phase interrupts at %0d", cycle);
    check_interrupts();
    $display("phase ecc at %0d", cycle);
    check_ecc();
    $display("phase snapshot_slot at %0d", cycle);
    check_snapshot_slot();
    $display("phase wide_counters at %0d", cycle);
    check_wide_counters();
    $display("phase rules at %0d", cycle);
    check_rules();
    $display("phase second_reset at %0d", cycle);
    check_second_reset();

    if (errors == 0) begin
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
