// =============================================================================
// tb_update.sv : update unit testbench
// =============================================================================

module tb_update;

  import bw_pkg::*;

  localparam bw_cfg_t CFG      = BW_CFG_MIN;
  localparam int      WATCHDOG = 200000;
  localparam int      RING     = 128;
  localparam int      HDR_LAT  = 70;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR  = 2'b01;
  localparam logic [1:0] BURST_WRAP  = 2'b10;
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [15:0] READ_BASE  = 16'h1000;

  // error codes of the update section
  localparam logic [7:0] ERR_OPCODE = 8'd1;
  localparam logic [7:0] ERR_BANK   = 8'd2;
  localparam logic [7:0] ERR_ADDR   = 8'd3;
  localparam logic [7:0] ERR_LEN    = 8'd4;
  localparam logic [7:0] ERR_MOVE   = 8'd5;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  logic [3:0]          awid = '0;
  logic [15:0]         awaddr = '0;
  logic [7:0]          awlen = '0;
  logic [2:0]          awsize = '0;
  logic [1:0]          awburst = '0;
  logic                awvalid = 1'b0;
  logic                awready;
  logic [127:0]        wdata = '0;
  logic [15:0]         wstrb = '0;
  logic                wlast = 1'b0;
  logic                wvalid = 1'b0;
  logic                wready;
  logic [3:0]          bid;
  logic [1:0]          bresp;
  logic                bvalid;
  logic                bready = 1'b0;
  logic [3:0]          arid = '0;
  logic [15:0]         araddr = '0;
  logic [7:0]          arlen = '0;
  logic [2:0]          arsize = '0;
  logic [1:0]          arburst = '0;
  logic                arvalid = 1'b0;
  logic                arready;
  logic [3:0]          rid;
  logic [127:0]        rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready = 1'b0;

  logic                init_done = 1'b0;
  logic                mslot_req;
  logic [BANKS-1:0]    mslot_mask;
  logic                mslot_grant = 1'b0;
  logic [EPOCH_W-1:0]  epoch;
  logic                hdr_admit = 1'b0;
  logic                hdr_version = 1'b0;
  logic                res_push = 1'b0;
  logic                res_version = 1'b0;
  bw_mop_t             mop;
  logic [BANKS-1:0]    done = '0;
  bw_rd_ret_t          rd_ret = '0;
  bw_scrub_rd_t        scrub_rd = '0;
  logic                scrub_rd_ack;
  bw_scrub_wb_t        scrub_wb = '0;
  logic                scrub_wb_ack;
  logic                scrub_wb_cancel;
  bw_rd_ret_t          scrub_ret;
  bw_upd_status_t      status;
  bw_upd_evt_t         evt;

  always #5 clk = ~clk;

  bw_update #(
    .CFG     (CFG),
    .AXI_ID_W(4),
    .AXI_AW  (16),
    .mop_t   (bw_mop_t),
    .rd_ret_t(bw_rd_ret_t)
  ) dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awid       (awid),
    .s_axi_awaddr     (awaddr),
    .s_axi_awlen      (awlen),
    .s_axi_awsize     (awsize),
    .s_axi_awburst    (awburst),
    .s_axi_awvalid    (awvalid),
    .s_axi_awready    (awready),
    .s_axi_wdata      (wdata),
    .s_axi_wstrb      (wstrb),
    .s_axi_wlast      (wlast),
    .s_axi_wvalid     (wvalid),
    .s_axi_wready     (wready),
    .s_axi_bid        (bid),
    .s_axi_bresp      (bresp),
    .s_axi_bvalid     (bvalid),
    .s_axi_bready     (bready),
    .s_axi_arid       (arid),
    .s_axi_araddr     (araddr),
    .s_axi_arlen      (arlen),
    .s_axi_arsize     (arsize),
    .s_axi_arburst    (arburst),
    .s_axi_arvalid    (arvalid),
    .s_axi_arready    (arready),
    .s_axi_rid        (rid),
    .s_axi_rdata      (rdata),
    .s_axi_rresp      (rresp),
    .s_axi_rlast      (rlast),
    .s_axi_rvalid     (rvalid),
    .s_axi_rready     (rready),
    .init_done_i      (init_done),
    .mslot_req_o      (mslot_req),
    .mslot_mask_o     (mslot_mask),
    .mslot_grant_i    (mslot_grant),
    .epoch_o          (epoch),
    .hdr_admit_i      (hdr_admit),
    .hdr_version_i    (hdr_version),
    .res_push_i       (res_push),
    .res_version_i    (res_version),
    .mop_o            (mop),
    .done_i           (done),
    .rd_ret_i         (rd_ret),
    .scrub_rd_i       (scrub_rd),
    .scrub_rd_ack_o   (scrub_rd_ack),
    .scrub_wb_i       (scrub_wb),
    .scrub_wb_ack_o   (scrub_wb_ack),
    .scrub_wb_cancel_o(scrub_wb_cancel),
    .scrub_ret_o      (scrub_ret),
    .status_o         (status),
    .evt_o            (evt)
  );

  // ===========================================================================
  // Checks and counters
  // ===========================================================================

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Quiet outputs in reset
  // No slot request, operation or scrub return while reset is asserted, nor
  // in the cycle of its release
  logic last_rst_n = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || !last_rst_n) begin
      if (mslot_req !== 1'b0) fail("slot request in reset or in the cycle of its release");
      if (scrub_ret.valid !== 1'b0) fail("scrub return in reset or in the cycle of its release");
      if (mop.valid !== 1'b0) fail("operation in reset or in the cycle of its release");
    end
    last_rst_n = rst_n;
  end

  // ===========================================================================
  // Reference tables
  // ===========================================================================

  typedef logic [BANK_W+ADDR_W-1:0] key_t;

  function automatic key_t key_of(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr);
    return {bank, addr};
  endfunction

  function automatic logic [WORD_W-1:0] width_mask(input logic [BANK_W-1:0] bank);
    return (WORD_W'(1) << bank_width(bank)) - WORD_W'(1);
  endfunction

  // Stage at which each bank sits, in cycles after the slot is granted. The
  // IPv6 arrays of trie stages 1 to 3 sit beside the IPv4 ones, and each
  // hash descriptor bank beside the node bank of its level.
  function automatic int bank_delay(input int b);
    if (b <= 2) return 12 + b;
    if (b < int'(BK_LPM_RES)) return 14 + 2 * (b - 3);
    if (b == int'(BK_LPM_RES)) return 46;
    if (b < int'(BK_ACL_ROOT)) return 15;
    if (b == int'(BK_ACL_ROOT)) return 15;
    if (b < int'(BK_ACL_HASH0)) return 16 + 4 * (b - int'(BK_ACL_NODE0));
    if (b < int'(BK_ACL_LEAF0)) return 17 + 4 * (b - int'(BK_ACL_HASH0));
    if (b < int'(BK_ECMP0)) return 48;
    if (b >= int'(BK_LPM_V6N1) && b < int'(BK_LPM_V6P1)) return 13 + 2 * (b - int'(BK_LPM_V6N1));
    if (b >= int'(BK_LPM_V6P1) && b < int'(BK_ACL_DESC0)) return 16 + 2 * (b - int'(BK_LPM_V6P1));
    if (b >= int'(BK_ACL_DESC0)) return 16 + 4 * (b - int'(BK_ACL_DESC0));
    return 62;
  endfunction

  // software view, in command order
  logic [WORD_W-1:0] expect_mem [key_t];
  logic              expect_poison [key_t];
  // bank view, as executed
  logic [WORD_W-1:0] bank_mem [key_t];
  logic              bank_poison [key_t];

  function automatic logic [WORD_W-1:0] expect_word(input key_t k);
    return expect_mem.exists(k) ? expect_mem[k] : '0;
  endfunction

  function automatic logic [WORD_W-1:0] bank_word(input key_t k);
    return bank_mem.exists(k) ? bank_mem[k] : '0;
  endfunction

  function automatic logic bank_bad(input key_t k);
    return bank_poison.exists(k) ? bank_poison[k] : 1'b0;
  endfunction

  logic [127:0] expect_rb [$];
  int           expect_writes = 0;

  // ===========================================================================
  // Bank model
  // ===========================================================================

  // A bank returns a read LAT + 1 cycles after its access, with LAT from 1
  // to 6 by its access stages (ECC unit, sections 4.3 and 6.2), and the unit
  // binds a read only after the previous one has returned (update section
  // 5.2). The delay is drawn per read, so that a unit that timed the return
  // instead of waiting for it can meet two returns in one cycle, which the
  // bank model reports.
  localparam int RET_MIN = 2;
  localparam int RET_MAX = 7;

  bw_mop_t    bank_fifo [NUM_BANKS][$];
  int         exec_ring [RING][$];
  bw_rd_ret_t ret_ring [RING];
  int         ret_delays [RET_MAX+1] = '{default: 0};
  logic [BANKS-1:0] tb_pend = '0;
  int         reads_out = 0;
  int         slots = 0;
  logic       copy_open = 1'b0;
  logic [BANK_W-1:0] copy_bank;
  logic [ADDR_W-1:0] copy_addr;
  logic [BANK_W-1:0] delete_bank;
  logic [ADDR_W-1:0] delete_addr;
  logic       move_armed = 1'b0;
  logic       copy_in_pend = 1'b0;

  // admission model
  int         grant_pct = 50;
  int         hdr_pct = 30;
  logic       headers_on = 1'b0;
  logic       hold_results = 1'b0;
  int         inflight [2] = '{0, 0};
  logic       version_ring [RING];
  logic       admit_ring [RING];
  logic       held_versions [$];
  logic       drained = 1'b1;
  logic [EPOCH_W-1:0] last_epoch = '0;
  int         drain_events = 0;
  int         err_events = 0;
  int         mark_events = 0;
  int         write_beats = 0;

  task automatic model_reset();
    for (int b = 0; b < NUM_BANKS; b++) bank_fifo[b].delete();
    for (int i = 0; i < RING; i++) begin
      exec_ring[i].delete();
      ret_ring[i] = '0;
      admit_ring[i] = 1'b0;
      version_ring[i] = 1'b0;
    end
    held_versions.delete();
    tb_pend = '0;
    reads_out = 0;
    copy_open = 1'b0;
    copy_in_pend = 1'b0;
    inflight[0] = 0;
    inflight[1] = 0;
    drained = 1'b1;
    last_epoch = '0;
  endtask

  // Sample in the middle of the cycle, when every signal has settled
  always @(negedge clk) begin
    if (rst_n) begin
      // operations seen on the bus enter their bank FIFO
      if (mop.valid) begin
        if (int'(mop.bank) >= NUM_BANKS) begin
          fail($sformatf("operation for bank %0d", mop.bank));
        end else begin
          if (bank_fifo[mop.bank].size() >= MOP_FIFO_DEPTH) begin
            fail($sformatf("bank %0d FIFO overflow", mop.bank));
          end
          if (tb_pend[mop.bank]) begin
            fail($sformatf("second operation for bank %0d in one slot", mop.bank));
          end
          bank_fifo[mop.bank].push_back(mop);
          tb_pend[mop.bank] = 1'b1;
          if (mop.kind != MOP_WRITE) begin
            if (reads_out != 0) fail("read bound while another read is in flight");
            reads_out++;
          end
          if (move_armed && mop.kind == MOP_WRITE && mop.bank == copy_bank &&
              mop.addr == copy_addr) begin
            copy_open = 1'b1;
            move_armed = 1'b0;
          end else if (copy_open && mop.kind == MOP_WRITE && mop.bank == delete_bank &&
                       mop.addr == delete_addr && mop.data == '0) begin
            copy_open = 1'b0;
          end
        end
      end

      // a granted slot carries exactly the operations bound since the last one
      if (mslot_grant) begin
        if (!mslot_req) fail("grant without request");
        if (mslot_mask != tb_pend) begin
          fail($sformatf("slot mask %h, expected %h", mslot_mask, tb_pend));
        end
        if (copy_open) fail("move copy and delete split over two slots");
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (mslot_mask[b]) exec_ring[(cycle + bank_delay(b)) % RING].push_back(b);
        end
        tb_pend = '0;
        slots++;
      end

      // version bookkeeping and drain
      if (hdr_admit) inflight[hdr_version]++;
      if (res_push) inflight[res_version]--;
      if (epoch != last_epoch) begin
        if (!drained) fail("commit while the previous version drains");
        if (epoch != last_epoch + 1) fail("epoch did not step by one");
        drained = 1'b0;
        last_epoch = epoch;
      end else if (!drained && inflight[!epoch[0]] == 0) begin
        drained = 1'b1;
      end
      if (evt.drain_done) drain_events++;
      if (evt.cmd_err) err_events++;
      if (wvalid && wready) write_beats++;
      if (evt.seq_done) mark_events++;
      if (mop.valid && mop.kind == MOP_WRITE && !drained) drain_writes++;
      if (rd_ret.valid) reads_out--;
    end
  end

  int                drain_writes = 0;

  // Drive the next cycle: bank executions, read returns and admission
  always @(posedge clk) begin
    #1;
    cycle++;
    done   = '0;
    rd_ret = '0;
    hdr_admit = 1'b0;
    res_push = 1'b0;
    mslot_grant = 1'b0;
    if (rst_n) begin
      int slot_index;
      slot_index = cycle % RING;

      foreach (exec_ring[slot_index][i]) begin
        int      b;
        bw_mop_t op;
        key_t    k;
        b = exec_ring[slot_index][i];
        done[b] = 1'b1;
        if (bank_fifo[b].size() == 0) begin
          fail($sformatf("slot bit for bank %0d without an operation", b));
        end else begin
          op = bank_fifo[b].pop_front();
          k = key_of(op.bank, op.addr);
          if (op.kind == MOP_WRITE) begin
            bank_mem[k] = op.data & width_mask(op.bank);
            bank_poison[k] = op.poison;
          end else begin
            bw_rd_ret_t r;
            int         delay;
            r.valid = 1'b1;
            r.kind  = op.kind;
            r.bank  = op.bank;
            r.addr  = op.addr;
            r.sbe   = 1'b0;
            r.dbe   = bank_bad(k);
            r.data  = bank_word(k);
            delay = RET_MIN + int'($urandom_range(RET_MAX - RET_MIN));
            ret_delays[delay]++;
            if (ret_ring[(cycle + delay) % RING].valid) fail("two read returns in one cycle");
            ret_ring[(cycle + delay) % RING] = r;
          end
        end
      end
      exec_ring[slot_index].delete();
      rd_ret = ret_ring[slot_index];
      ret_ring[slot_index] = '0;

      // results of headers that finish this cycle
      if (admit_ring[slot_index]) begin
        if (hold_results) begin
          held_versions.push_back(version_ring[slot_index]);
        end else begin
          res_push = 1'b1;
          res_version = version_ring[slot_index];
        end
        admit_ring[slot_index] = 1'b0;
      end else if (!hold_results && held_versions.size() != 0) begin
        res_push = 1'b1;
        res_version = held_versions.pop_front();
      end

      // admission: a maintenance slot or a header, never both
      if (mslot_req && ($urandom_range(99) < grant_pct)) begin
        mslot_grant = 1'b1;
      end else if (headers_on && ($urandom_range(99) < hdr_pct)) begin
        hdr_admit = 1'b1;
        hdr_version = epoch[0];
        admit_ring[(cycle + HDR_LAT) % RING] = 1'b1;
        version_ring[(cycle + HDR_LAT) % RING] = epoch[0];
      end
    end
  end

  // ===========================================================================
  // AXI master
  // ===========================================================================

  // cycles bready stays low after bvalid, 0 to raise it with the last beat
  int b_stall = 0;

  task automatic axi_write(input logic [15:0] addr, input logic [127:0] words[$],
                           input logic [1:0] burst, input logic [2:0] size,
                           input int bad_strobe_beat, output logic [1:0] resp);
    logic [3:0] id;
    logic [3:0] held_id;
    logic [1:0] held_resp;
    @(posedge clk);
    #1;
    id = 4'($urandom_range(15));
    awid    = id;
    awaddr  = addr;
    awlen   = 8'(words.size() - 1);
    awsize  = size;
    awburst = burst;
    awvalid = 1'b1;
    do @(negedge clk); while (!awready);
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    for (int i = 0; i < words.size(); i++) begin
      repeat ($urandom_range(1) == 0 ? 0 : $urandom_range(2)) @(posedge clk);
      #1;
      wdata  = words[i];
      wstrb  = (i == bad_strobe_beat) ? 16'h7FFF : 16'hFFFF;
      wlast  = (i == words.size() - 1);
      wvalid = 1'b1;
      do @(negedge clk); while (!wready);
    @(posedge clk);
      #1;
      wvalid = 1'b0;
      wlast  = 1'b0;
    end
    if (b_stall > 0) begin
      do @(negedge clk); while (!bvalid);
      held_id   = bid;
      held_resp = bresp;
      repeat (b_stall) begin
        @(negedge clk);
        if (!bvalid || bid != held_id || bresp != held_resp) begin
          fail("write response not held while bready is low");
        end
      end
      bready = 1'b1;
    end else begin
      bready = 1'b1;
      do @(negedge clk); while (!bvalid);
    end
    resp = bresp;
    if (bid != id) fail("write response carries another ID");
    @(posedge clk);
    #1;
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, input int beats, input logic [1:0] burst,
                          input logic [2:0] size, output logic [127:0] words[$],
                          output logic [1:0] resp);
    logic [3:0] id;
    @(posedge clk);
    #1;
    id = 4'($urandom_range(15));
    words.delete();
    resp = RESP_OKAY;
    arid    = id;
    araddr  = addr;
    arlen   = 8'(beats - 1);
    arsize  = size;
    arburst = burst;
    arvalid = 1'b1;
    do @(negedge clk); while (!arready);
    @(posedge clk);
    #1;
    arvalid = 1'b0;
    for (int i = 0; i < beats; i++) begin
      rready = ($urandom_range(3) != 0);
      do begin
        @(negedge clk);
        if (!(rvalid && rready)) rready = 1'b1;
      end while (!(rvalid && rready));
      words.push_back(rdata);
      if (rresp != RESP_OKAY) resp = rresp;
      if (rid != id) fail("read data carries another ID");
      if (rlast != (i == beats - 1)) fail("rlast misplaced");
      @(posedge clk);
      #1;
      rready = 1'b0;
    end
  endtask

  // ===========================================================================
  // Command building and the software model
  // ===========================================================================

  logic [127:0] batch [$];

  function automatic logic [127:0] header(input logic [7:0] opcode, input logic [BANK_W-1:0] bank,
                                          input logic [ADDR_W-1:0] addr, input int len,
                                          input logic [BANK_W-1:0] bank2 = '0,
                                          input logic [ADDR_W-1:0] addr2 = '0,
                                          input logic [31:0] tag = '0);
    bw_cmd_hdr_t h;
    h = '0;
    h.opcode = opcode;
    h.bank   = bank;
    h.addr   = addr;
    h.len    = 4'(len);
    h.bank2  = bank2;
    h.addr2  = addr2;
    h.tag    = tag;
    return h;
  endfunction

  function automatic logic [WORD_W-1:0] random_word(input logic [BANK_W-1:0] bank);
    logic [WORD_W-1:0] w;
    for (int i = 0; i < WORD_W / 32; i++) w[i*32+:32] = $urandom();
    return w & width_mask(bank);
  endfunction

  function automatic void add_write(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr,
                                    input logic [WORD_W-1:0] data);
    batch.push_back(header(OP_WRITE, bank, addr, bank_beats(bank)));
    for (int i = 0; i < bank_beats(bank); i++) batch.push_back(data[i*128+:128]);
    expect_mem[key_of(bank, addr)] = data & width_mask(bank);
    expect_poison[key_of(bank, addr)] = 1'b0;
    expect_writes++;
  endfunction

  function automatic void add_read(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr);
    logic [127:0]      h;
    logic [WORD_W-1:0] w;
    key_t              k;
    k = key_of(bank, addr);
    batch.push_back(header(OP_READ, bank, addr, 0));
    h = '0;
    h[127] = 1'b1;
    h[125] = expect_poison.exists(k) ? expect_poison[k] : 1'b0;
    h[119:113] = bank;
    h[111:92] = addr;
    h[91:88] = 4'(bank_beats(bank));
    expect_rb.push_back(h);
    w = expect_word(k);
    for (int i = 0; i < bank_beats(bank); i++) expect_rb.push_back(w[i*128+:128]);
  endfunction

  function automatic void add_move(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr,
                                   input logic [BANK_W-1:0] bank2, input logic [ADDR_W-1:0] addr2);
    key_t src;
    key_t dst;
    src = key_of(bank, addr);
    dst = key_of(bank2, addr2);
    batch.push_back(header(OP_MOVE, bank, addr, 0, bank2, addr2));
    expect_mem[dst] = expect_word(src);
    expect_poison[dst] = expect_poison.exists(src) ? expect_poison[src] : 1'b0;
    expect_mem[src] = '0;
    expect_poison[src] = 1'b0;
    expect_writes += 2;
  endfunction

  task automatic send_batch();
    logic [1:0]   resp;
    logic [127:0] part [$];
    while (batch.size() != 0) begin
      int n;
      n = 1 + $urandom_range(15);
      if (n > batch.size()) n = batch.size();
      part.delete();
      for (int i = 0; i < n; i++) part.push_back(batch.pop_front());
      axi_write(16'(($urandom_range(15)) * 16), part,
                ($urandom_range(1) == 0) ? BURST_INCR : BURST_FIXED, 3'd4, -1, resp);
      if (resp != RESP_OKAY) fail("command burst answered SLVERR");
    end
  endtask

  // Send a marker and wait for it, so every earlier operation has executed
  int mark_tag = 100;

  task automatic sync();
    int t;
    mark_tag++;
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(mark_tag)));
    send_batch();
    t = 0;
    while (status.seq_done != 32'(mark_tag)) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        fail($sformatf("marker %0d never completed", mark_tag));
        break;
      end
    end
  endtask

  // Drain the read-back queue and compare with the model
  task automatic check_readback();
    logic [127:0] words [$];
    logic [1:0]   resp;
    int           n;
    n = expect_rb.size();
    if (n == 0) return;
    repeat (30) @(posedge clk);
    if (int'(status.rb_level) != n) fail($sformatf("rb_level %0d, expected %0d", status.rb_level, n));
    axi_read(READ_BASE, n, BURST_INCR, 3'd4, words, resp);
    if (resp != RESP_OKAY) fail("read-back burst answered SLVERR");
    for (int i = 0; i < n; i++) begin
      logic [127:0] e;
      e = expect_rb.pop_front();
      if (words[i] !== e) fail($sformatf("read-back word %0d is %h, expected %h", i, words[i], e));
    end
  endtask

  task automatic check_tables();
    foreach (expect_mem[k]) begin
      if (bank_word(k) !== expect_mem[k] ||
          bank_bad(k) !== (expect_poison.exists(k) ? expect_poison[k] : 1'b0)) begin
        fail($sformatf("bank %0d row %0d differs from the command stream", k[ADDR_W+:BANK_W],
                       k[ADDR_W-1:0]));
      end
    end
    foreach (bank_mem[k]) begin
      if (!expect_mem.exists(k)) fail("a word was written that no command wrote");
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    scrub_rd = '0;
    scrub_wb = '0;
    repeat (cycles) @(posedge clk);
    model_reset();
    #1;
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic test_first_cycle();
    logic [1:0]   resp;
    logic [127:0] part [$];
    // the write address is already valid when reset is released
    awvalid = 1'b1;
    awaddr = '0;
    awlen = '0;
    awsize = 3'd4;
    awburst = BURST_INCR;
    if (awready || wready || arready) fail("ready high during reset");
    part.push_back(header(OP_NOP, '0, '0, 0));
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (awready) fail("awready high in the cycle of the reset release");
    axi_write(16'h0000, part, BURST_INCR, 3'd4, -1, resp);
    if (resp != RESP_OKAY) fail("first write after reset answered SLVERR");
  endtask

  task automatic test_before_init();
    add_write(BK_PROFILE, 20'd3, random_word(BK_PROFILE));
    send_batch();
    repeat (30) @(posedge clk);
    #1;
    if (mop.valid || bank_mem.size() != 0) fail("command executed before init_done");
    if (status.queue_level == 0) fail("command not held in the queue before init_done");
    init_done = 1'b1;
    sync();
  endtask

  task automatic test_write_read();
    logic [BANK_W-1:0] banks [$];
    banks = '{BK_PROFILE, BK_VRF, BK_LPM_L0, BK_LPM_N1, bk_lpm_node(14, 1'b1), BK_LPM_RES,
              BK_EM_H0, BK_EM_F1, BK_EM_HSTASH, BK_ACL_ROOT, bk_acl_node(7), bk_acl_hash(0),
              bk_acl_leaf(3), BK_ECMP0, bk_lpm_node(1, 1'b1), bk_lpm_node(3, 1'b1),
              bk_lpm_pfx(2, 1'b1), bk_lpm_pfx(15, 1'b1), bk_acl_desc(0), bk_acl_desc(7)};
    foreach (banks[i]) begin
      add_write(banks[i], 20'(i % 3 + 1), random_word(banks[i]));
      add_write(banks[i], '0, random_word(banks[i]));
    end
    send_batch();
    sync();
    foreach (banks[i]) begin
      add_read(banks[i], 20'(i % 3 + 1));
      if (expect_rb.size() > CFG.rb_queue_depth - 2 * WORD_BEATS || i == banks.size() - 1) begin
        send_batch();
        sync();
        check_readback();
      end
    end
    // reads of a shallow and a very deep bank back to back
    add_read(BK_ECMP0, '0);
    add_read(BK_PROFILE, '0);
    add_read(BK_ECMP0, 20'd14);
    add_read(BK_VRF, '0);
    send_batch();
    sync();
    check_readback();
    // the same between a descriptor bank and an IPv6 walk array
    add_read(bk_acl_desc(7), 20'd1);
    add_read(bk_lpm_node(1, 1'b1), 20'd1);
    add_read(bk_acl_desc(0), 20'd1);
    add_read(BK_PROFILE, '0);
    send_batch();
    sync();
    check_readback();
  endtask

  task automatic test_malformed();
    int base;
    base = err_events;
    batch.push_back(header(8'h77, BK_PROFILE, '0, 2));
    batch.push_back(header(OP_WRITE, BK_PROFILE, '0, 1));
    batch.push_back(header(OP_WRITE, BK_PROFILE, '0, 1));
    sync_error(ERR_OPCODE, base);
    // bank numbers past the last bank, past the slot mask and BK_NONE
    batch.push_back(header(OP_WRITE, BANK_W'(NUM_BANKS), '0, 0));
    sync_error(ERR_BANK, base + 1);
    batch.push_back(header(OP_READ, BANK_W'(BANKS), '0, 0));
    sync_error(ERR_BANK, base + 2);
    batch.push_back(header(OP_MOVE, BK_NONE, '0, 0, BK_EM_H1, '0));
    sync_error(ERR_BANK, base + 3);
    // one ECMP bank at four members
    batch.push_back(header(OP_READ, BK_ECMP0 + 7'd1, '0, 0));
    sync_error(ERR_BANK, base + 4);
    // the walk arrays that no build has, IPv4 stage 3 and stage 15, with
    // their data words dropped
    batch.push_back(header(OP_WRITE, 7'd5, '0, bank_beats(7'd5)));
    repeat (bank_beats(7'd5)) batch.push_back('1);
    sync_error(ERR_BANK, base + 5);
    batch.push_back(header(OP_READ, 7'd17, '0, 0));
    sync_error(ERR_BANK, base + 6);
    batch.push_back(header(OP_WRITE, BK_PROFILE, 20'(2 * CFG.ports), bank_beats(BK_PROFILE)));
    batch.push_back('1);
    sync_error(ERR_ADDR, base + 7);
    // the row past each new kind of bank
    batch.push_back(header(OP_READ, bk_acl_desc(3), 20'(2 << CFG.acl_desc_aw), 0));
    sync_error(ERR_ADDR, base + 8);
    batch.push_back(header(OP_WRITE, bk_lpm_pfx(3, 1'b1), 20'(1 << CFG.lpm_deep_aw),
                           bank_beats(bk_lpm_pfx(3, 1'b1))));
    repeat (bank_beats(bk_lpm_pfx(3, 1'b1))) batch.push_back('1);
    sync_error(ERR_ADDR, base + 9);
    batch.push_back(header(OP_WRITE, bk_lpm_node(1, 1'b0), '0, 5));
    repeat (5) batch.push_back('1);
    sync_error(ERR_LEN, base + 10);
    batch.push_back(header(OP_WRITE, bk_acl_desc(2), '0, 2));
    repeat (2) batch.push_back('1);
    sync_error(ERR_LEN, base + 11);
    batch.push_back(header(OP_COMMIT, '0, '0, 1));
    batch.push_back('1);
    sync_error(ERR_LEN, base + 12);
    batch.push_back(header(OP_MOVE, BK_EM_H0, '0, 0, BK_PROFILE, '0));
    sync_error(ERR_MOVE, base + 13);
    batch.push_back(header(OP_MOVE, BK_EM_H0, '0, 0, BK_EM_F0, '0));
    sync_error(ERR_MOVE, base + 14);
    batch.push_back(header(OP_MOVE, BK_EM_H0, '0, 0, BK_EM_HSTASH, 20'(CFG.em_stash)));
    sync_error(ERR_MOVE, base + 15);
    batch.push_back(header(OP_MOVE, BK_EM_H0, '0, 0, BK_NONE, '0));
    sync_error(ERR_MOVE, base + 16);
    // a good command after the dropped ones still decodes
    add_write(BK_VRF, 20'd7, random_word(BK_VRF));
    add_read(BK_VRF, 20'd7);
    send_batch();
    sync();
    check_readback();
  endtask

  // Malformed commands behind a command that waits in execution: none is
  // dropped or counted before that command has executed. The watchers write
  // module variables because they outlive the fork.
  int   at_exec;
  logic sent;

  task automatic test_queue_order();
    logic [BANK_W-1:0] leaf;
    logic [127:0]      words [$];
    logic [1:0]        resp;
    logic [EPOCH_W-1:0] epoch_before;
    int                per_read;
    int                reads;
    int                base;
    int                beats_before;
    int                tag;
    int                t;

    // an earlier cause, so that a premature drop shows in the code
    batch.push_back(header(OP_COMMIT, '0, '0, 1));
    batch.push_back('1);
    sync_error(ERR_LEN, err_events);

    // READs that fill the read-back queue until the next one has no room
    leaf = bk_acl_leaf(0);
    add_write(leaf, 20'd1, random_word(leaf));
    send_batch();
    sync();
    per_read = 1 + bank_beats(leaf);
    reads = CFG.rb_queue_depth / per_read;
    for (int i = 0; i < reads; i++) add_read(leaf, 20'd1);
    send_batch();
    sync();
    t = 0;
    while (int'(status.rb_level) != reads * per_read && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (int'(status.rb_level) != reads * per_read) fail("read-back queue not filled");

    // a READ that waits for room, two unknown opcodes, a marker, then more
    // malformed commands than the command queue holds
    base = err_events;
    beats_before = write_beats;
    at_exec = -1;
    mark_tag++;
    tag = mark_tag;
    add_read(leaf, 20'd1);
    batch.push_back(header(8'h70, '0, '0, 1));
    batch.push_back('1);
    batch.push_back(header(8'h71, '0, '0, 1));
    batch.push_back('1);
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(tag)));
    repeat (CFG.cmd_queue_depth + 8) batch.push_back(header(8'h72, '0, '0, 0));
    sent = 1'b0;
    fork
      begin
        send_batch();
        sent = 1'b1;
      end
      begin
        do @(negedge clk); while (!(mop.valid && mop.kind == MOP_READ && mop.bank == leaf));
        at_exec = err_events;
      end
    join_none
    repeat (300) @(posedge clk);
    if (err_events != base) fail($sformatf("%0d drops behind a READ that waits", err_events - base));
    if (status.cmd_err_code != ERR_LEN) fail("error code set behind a READ that waits");
    if (status.seq_done == 32'(tag)) fail("marker completed behind a READ that waits");
    // the queue plus the waiting READ and one header under its check
    if (write_beats - beats_before > CFG.cmd_queue_depth + 2) begin
      fail($sformatf("%0d command words taken behind a READ that waits",
                     write_beats - beats_before));
    end

    // room in the read-back queue lets the READ and then the rest execute
    axi_read(READ_BASE, reads * per_read, BURST_INCR, 3'd4, words, resp);
    if (resp != RESP_OKAY) fail("read-back burst answered SLVERR");
    foreach (words[i]) begin
      logic [127:0] expected;
      expected = expect_rb.pop_front();
      if (words[i] !== expected) begin
        fail($sformatf("read-back word %0d is %h, expected %h", i, words[i], expected));
      end
    end
    wait_tag(tag);
    t = 0;
    while (!sent && t < 5000) begin
      @(posedge clk);
      t++;
    end
    if (!sent) fail("command words behind the READ not taken");
    sync();
    if (at_exec != base) fail("a command behind the READ dropped before the READ was bound");
    if (err_events != base + 2 + CFG.cmd_queue_depth + 8) begin
      fail($sformatf("%0d drops, expected %0d", err_events - base, 2 + CFG.cmd_queue_depth + 8));
    end
    if (status.cmd_err_code != ERR_OPCODE) fail("error code of the last drop not kept");
    check_readback();

    // a COMMIT that waits on the drain of the previous one
    epoch_before = epoch;
    base = err_events;
    at_exec = -1;
    mark_tag++;
    tag = mark_tag;
    headers_on = 1'b1;
    hold_results = 1'b1;
    repeat (100) @(posedge clk);
    batch.push_back(header(OP_COMMIT, '0, '0, 0));
    batch.push_back(header(OP_COMMIT, '0, '0, 0));
    batch.push_back(header(OP_READ, BANK_W'(NUM_BANKS), '0, 0));
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(tag)));
    send_batch();
    fork
      begin
        do @(negedge clk); while (epoch != epoch_before + 2);
        at_exec = err_events;
      end
    join_none
    repeat (300) @(posedge clk);
    if (epoch != epoch_before + 1) fail("second commit not waiting on the drain");
    if (err_events != base) fail("drop behind a COMMIT that waits on the drain");
    if (status.cmd_err_code != ERR_OPCODE) fail("error code set behind a COMMIT that waits");
    hold_results = 1'b0;
    headers_on = 1'b0;
    wait_tag(tag);
    if (at_exec != base) fail("a command behind the COMMIT dropped before the commit");
    if (err_events != base + 1) fail($sformatf("%0d drops, expected 1", err_events - base));
    if (status.cmd_err_code != ERR_BANK) fail("error code behind the COMMIT wrong");
    repeat (HDR_LAT + 20) @(posedge clk);

    // a WRITE that waits on its bank's pending bit, with no slot granted
    base = err_events;
    at_exec = -1;
    mark_tag++;
    tag = mark_tag;
    grant_pct = 0;
    add_write(BK_VRF, 20'd2, random_word(BK_VRF));
    add_write(BK_VRF, 20'd3, random_word(BK_VRF));
    batch.push_back(header(OP_WRITE, BK_PROFILE, 20'(2 * CFG.ports), bank_beats(BK_PROFILE)));
    repeat (bank_beats(BK_PROFILE)) batch.push_back('1);
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(tag)));
    send_batch();
    fork
      begin
        do @(negedge clk); while (!(mop.valid && mop.bank == BK_VRF && mop.addr == 20'd3));
        at_exec = err_events;
      end
    join_none
    repeat (300) @(posedge clk);
    if (err_events != base) fail("drop behind a WRITE that waits on its bank");
    if (status.cmd_err_code != ERR_BANK) fail("error code set behind a WRITE that waits");
    grant_pct = 50;
    wait_tag(tag);
    if (at_exec != base) fail("a command behind the WRITE dropped before the write was bound");
    if (err_events != base + 1) fail($sformatf("%0d drops, expected 1", err_events - base));
    if (status.cmd_err_code != ERR_ADDR) fail("error code behind the WRITE wrong");

    // a MARK that waits on a write that no slot has executed
    base = err_events;
    at_exec = -1;
    grant_pct = 0;
    mark_tag++;
    tag = mark_tag;
    add_write(BK_VRF, 20'd4, random_word(BK_VRF));
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(tag)));
    batch.push_back(header(OP_MOVE, BK_EM_H0, '0, 0, BK_PROFILE, '0));
    mark_tag++;
    batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(mark_tag)));
    send_batch();
    fork
      begin
        do @(negedge clk); while (status.seq_done != 32'(tag));
        at_exec = err_events;
      end
    join_none
    repeat (300) @(posedge clk);
    if (status.seq_done == 32'(tag)) fail("marker completed before its write executed");
    if (err_events != base) fail("drop behind a MARK that waits");
    if (status.cmd_err_code != ERR_ADDR) fail("error code set behind a MARK that waits");
    grant_pct = 50;
    wait_tag(mark_tag);
    if (at_exec != base) fail("a command behind the MARK dropped before the marker completed");
    if (err_events != base + 1) fail($sformatf("%0d drops, expected 1", err_events - base));
    if (status.cmd_err_code != ERR_MOVE) fail("error code behind the MARK wrong");
    check_tables();
  endtask

  // ---------------------------------------------------------------------------
  // Order stress: random commands, malformed ones among them, under waits
  // ---------------------------------------------------------------------------

  typedef struct {
    int kind;   // 0 op, 1 epoch, 2 marker, 3 error
    int a;
    int b;
    int c;
  } tok_t;

  tok_t ord_exp [$][$];
  int   ord_words [$];
  int   ord_next = 0;
  int   ord_base_words = 0;
  logic ord_on = 1'b0;
  int   ord_cycle = 0;
  tok_t ord_seen [int][$];
  logic [EPOCH_W-1:0] ord_epoch = '0;
  logic ord_skip_wb = 1'b0;
  int   ord_accepted = 0;
  int   ord_violations = 0;
  int   ord_max_excess = -1000;
  int   ord_held [int];
  int   ord_rbwait = 0;
  int   ord_drainwait = 0;

  function automatic tok_t tok(input int kind, input int a = 0, input int b = 0, input int c = 0);
    tok_t t;
    t.kind = kind;
    t.a = a;
    t.b = b;
    t.c = c;
    return t;
  endfunction

  function automatic void ord_add(input int words, input tok_t toks[$]);
    ord_exp.push_back(toks);
    ord_words.push_back(words);
  endfunction

  function automatic string tok_str(input tok_t t);
    return $sformatf("(%0d %0d %0d %0d)", t.kind, t.a, t.b, t.c);
  endfunction

  always @(negedge clk) begin
    if (rst_n && ord_on) begin
      int c;
      ord_cycle++;
      c = ord_cycle;
      if (wvalid && wready) ord_accepted++;
      if (mop.valid) begin
        if (mop.kind == MOP_SCRUB) begin
        end else if (ord_skip_wb && mop.kind == MOP_WRITE) begin
          ord_skip_wb = 1'b0;
        end else begin
          ord_seen[c-1].push_back(tok(0, int'(mop.kind), int'(mop.bank), int'(mop.addr)));
        end
      end
      if (scrub_wb_ack) ord_skip_wb = 1'b1;
      if (dut.u_cmd.state == 2'd1 && dut.u_cmd.check != 0 && !dut.u_exec.exec_free_o)
        ord_held[{dut.u_exec.step, dut.u_exec.cmd.opcode[2:0]}]++;
      if (dut.u_exec.step == 1 && dut.u_exec.cmd.opcode == OP_READ && !dut.u_exec.rb_room) ord_rbwait++;
      if (dut.u_exec.wait_drain) ord_drainwait++;
      if (epoch != ord_epoch) begin
        ord_seen[c-1].push_back(tok(1));
        ord_epoch = epoch;
      end
      if (evt.seq_done) ord_seen[c-1].push_back(tok(2, int'(status.seq_done)));
      if (evt.cmd_err) ord_seen[c-2].push_back(tok(3, int'(status.cmd_err_code)));

      // the batch of cause cycle c - 2 is complete
      if (ord_seen.exists(c - 2)) begin
        tok_t batch_toks [$];
        logic progress;
        batch_toks = ord_seen[c-2];
        ord_seen.delete(c - 2);
        do begin
          progress = 1'b0;
          while (ord_next < ord_exp.size() && ord_exp[ord_next].size() == 0) ord_next++;
          if (ord_next < ord_exp.size()) begin
            foreach (batch_toks[i]) begin
              if (batch_toks[i] == ord_exp[ord_next][0]) begin
                batch_toks.delete(i);
                void'(ord_exp[ord_next].pop_front());
                progress = 1'b1;
                break;
              end
            end
          end
        end while (progress);
        foreach (batch_toks[i]) begin
          ord_violations++;
          fail($sformatf("effect %s out of order, command %0d waits for %s", tok_str(batch_toks[i]),
                         ord_next, (ord_next < ord_exp.size() && ord_exp[ord_next].size() != 0) ?
                         tok_str(ord_exp[ord_next][0]) : "nothing"));
        end
      end

      // words taken against the queue and the three oldest commands left
      begin
        int done_words;
        int allowed;
        done_words = 0;
        for (int k = 0; k < ord_next && k < ord_words.size(); k++) done_words += ord_words[k];
        allowed = CFG.cmd_queue_depth;
        for (int k = ord_next; k < ord_next + 2 && k < ord_words.size(); k++) allowed += ord_words[k];
        if (ord_accepted - done_words - allowed > ord_max_excess)
          ord_max_excess = ord_accepted - done_words - allowed;
        if (ord_accepted - done_words > allowed + 1) begin
          ord_violations++;
          fail($sformatf("%0d words taken, %0d allowed", ord_accepted - done_words, allowed));
        end
      end
    end
  end

  logic ord_bg = 1'b0;
  logic ord_rd_bg = 1'b0;
  int   ord_tasks = 0;

  task automatic ord_reader();
    ord_tasks++;
    while (ord_rd_bg) begin
      repeat (($urandom_range(1) == 0) ? 50 + $urandom_range(400) : 500 + $urandom_range(2500)) @(posedge clk);
      if (status.rb_level != 0) begin
        logic [127:0] words [$];
        logic [1:0]   resp;
        int           n;
        n = int'(status.rb_level);
        axi_read(READ_BASE, n, BURST_INCR, 3'd4, words, resp);
        foreach (words[i]) begin
          logic [127:0] e;
          e = expect_rb.pop_front();
          if (words[i] !== e) fail($sformatf("stress read-back word %h, expected %h", words[i], e));
        end
      end
    end
    ord_tasks--;
  endtask

  task automatic ord_admission();
    while (ord_bg) begin
      grant_pct = ($urandom_range(2) == 0) ? $urandom_range(3) : 5 + $urandom_range(90);
      headers_on = ($urandom_range(1) == 0);
      hold_results = headers_on && ($urandom_range(1) == 0);
      repeat (20 + $urandom_range(300)) @(posedge clk);
    end
    grant_pct = 50;
    hold_results = 1'b0;
    headers_on = 1'b0;
  endtask

  task automatic ord_scrubber(input logic [BANK_W-1:0] banks[$]);
    ord_tasks++;
    while (ord_bg) begin
      logic [BANK_W-1:0] b;
      logic [ADDR_W-1:0] a;
      int t;
      repeat (10 + $urandom_range(200)) @(posedge clk);
      if (!ord_bg) break;
      b = banks[$urandom_range(banks.size() - 1)];
      a = 20'($urandom_range(7));
      #1;
      scrub_rd.valid = 1'b1;
      scrub_rd.bank = b;
      scrub_rd.addr = a;
      do @(negedge clk); while (!scrub_rd_ack);
      @(posedge clk);
      #1;
      scrub_rd = '0;
      t = 0;
      do begin
        @(negedge clk);
        t++;
      end while (!scrub_ret.valid && t < 5000);
      if (!scrub_ret.valid) fail("stress scrub read did not return");
      if ($urandom_range(1) == 0 && expect_mem.exists(key_of(b, a))) begin
        logic [WORD_W-1:0] d;
        d = scrub_ret.data;
        repeat (1 + $urandom_range(30)) @(posedge clk);
        #1;
        scrub_wb.valid = 1'b1;
        scrub_wb.bank = b;
        scrub_wb.addr = a;
        scrub_wb.data = d;
        do @(negedge clk); while (!scrub_wb_ack && !scrub_wb_cancel);
        if (scrub_wb_ack) expect_writes++;
        @(posedge clk);
        #1;
        scrub_wb = '0;
      end
    end
    ord_tasks--;
  endtask

  int ord_tag = 32'h5000_0000;

  function automatic void ord_command(input logic [BANK_W-1:0] banks[$]);
    logic [BANK_W-1:0] b;
    logic [ADDR_W-1:0] a;
    tok_t              t [$];
    int                n;
    int                len;
    n = batch.size();
    b = banks[$urandom_range(banks.size() - 1)];
    a = 20'($urandom_range(7));
    case ($urandom_range(19))
      0, 1, 2, 3, 4: begin
        add_write(b, a, random_word(b));
        t.push_back(tok(0, int'(MOP_WRITE), int'(b), int'(a)));
      end
      5, 6, 7: begin
        add_read(b, a);
        t.push_back(tok(0, int'(MOP_READ), int'(b), int'(a)));
      end
      8: begin
        logic [ADDR_W-1:0] a2;
        a2 = 20'($urandom_range(3));
        if ($urandom_range(1) == 0) begin
          add_move(BK_EM_H0, a, BK_EM_HSTASH, a2);
          t.push_back(tok(0, int'(MOP_MOVE), int'(BK_EM_H0), int'(a)));
          t.push_back(tok(0, int'(MOP_WRITE), int'(BK_EM_HSTASH), int'(a2)));
          t.push_back(tok(0, int'(MOP_WRITE), int'(BK_EM_H0), int'(a)));
        end else begin
          add_move(BK_EM_H1, a, BK_EM_H0, 20'(a2));
          t.push_back(tok(0, int'(MOP_MOVE), int'(BK_EM_H1), int'(a)));
          t.push_back(tok(0, int'(MOP_WRITE), int'(BK_EM_H0), int'(a2)));
          t.push_back(tok(0, int'(MOP_WRITE), int'(BK_EM_H1), int'(a)));
        end
      end
      9, 10: begin
        batch.push_back(header(OP_COMMIT, '0, '0, 0));
        t.push_back(tok(1));
      end
      11, 12: begin
        ord_tag++;
        batch.push_back(header(OP_MARK, '0, '0, 0, '0, '0, 32'(ord_tag)));
        t.push_back(tok(2, ord_tag));
      end
      13: begin
        len = $urandom_range(3);
        batch.push_back(header(8'(6 + $urandom_range(249)), b, a, len));
        repeat (len) batch.push_back({4{$urandom()}});
        t.push_back(tok(3, int'(ERR_OPCODE)));
      end
      14: begin
        batch.push_back(header(($urandom_range(1) == 0) ? OP_READ : OP_MOVE,
                               ($urandom_range(1) == 0) ? 7'd17 : 7'(NUM_BANKS + $urandom_range(40)),
                               a, 0, BK_EM_H1, '0));
        t.push_back(tok(3, int'(ERR_BANK)));
      end
      15: begin
        batch.push_back(header(OP_WRITE, BK_PROFILE, 20'(2 * CFG.ports + $urandom_range(9)),
                               bank_beats(BK_PROFILE)));
        repeat (bank_beats(BK_PROFILE)) batch.push_back({4{$urandom()}});
        t.push_back(tok(3, int'(ERR_ADDR)));
      end
      16, 17: begin
        len = 1 + $urandom_range(3);
        if ($urandom_range(1) == 0) begin
          batch.push_back(header(OP_WRITE, BK_VRF, a, bank_beats(BK_VRF) + len));
          repeat (bank_beats(BK_VRF) + len) batch.push_back({4{$urandom()}});
        end else begin
          batch.push_back(header(($urandom_range(1) == 0) ? OP_COMMIT : OP_MARK, '0, '0, len));
          repeat (len) batch.push_back({4{$urandom()}});
        end
        t.push_back(tok(3, int'(ERR_LEN)));
      end
      default: begin
        batch.push_back(header(OP_MOVE, BK_EM_H0, a, 0, BK_PROFILE, '0));
        t.push_back(tok(3, int'(ERR_MOVE)));
      end
    endcase
    ord_add(batch.size() - n, t);
  endfunction

  task automatic test_order_stress(input int rounds);
    logic [BANK_W-1:0] banks [$];
    int t;
    banks = '{BK_PROFILE, BK_VRF, BK_LPM_N1, bk_lpm_node(9, 1'b1), BK_LPM_RES, BK_EM_H0,
              BK_EM_H1, BK_ACL_ROOT, bk_acl_hash(5), bk_acl_leaf(7), BK_ECMP0,
              bk_lpm_pfx(3, 1'b1), bk_acl_desc(1)};
    sync();
    check_readback();
    ord_epoch = epoch;
    ord_on = 1'b1;
    ord_bg = 1'b1;
    ord_rd_bg = 1'b1;
    fork
      ord_reader();
      ord_admission();
      ord_scrubber(banks);
    join_none
    for (int r = 0; r < rounds; r++) begin
      int n;
      n = 1 + $urandom_range(60);
      for (int i = 0; i < n; i++) ord_command(banks);
      send_batch();
      repeat ($urandom_range(300)) @(posedge clk);
    end
    ord_bg = 1'b0;
    t = 0;
    while (ord_next < ord_exp.size() && t < 50000) begin
      @(posedge clk);
      while (ord_next < ord_exp.size() && ord_exp[ord_next].size() == 0) ord_next++;
      t++;
    end
    if (ord_next < ord_exp.size()) fail($sformatf("command %0d of %0d never completed", ord_next, ord_exp.size()));
    ord_rd_bg = 1'b0;
    while (ord_tasks != 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    ord_on = 1'b0;
    $display("held drops by step and opcode %p, read-back waits %0d, drain waits %0d", ord_held, ord_rbwait, ord_drainwait);
    $display("order stress: %0d commands, %0d violations, largest word excess %0d", ord_exp.size(),
             ord_violations, ord_max_excess);
    sync();
    check_readback();
    check_tables();
  endtask

  task automatic wait_tag(input int tag);
    int t;
    t = 0;
    while (status.seq_done != 32'(tag) && t < 20000) begin
      @(posedge clk);
      t++;
    end
    if (status.seq_done != 32'(tag)) fail($sformatf("marker %0d never completed", tag));
  endtask

  task automatic sync_error(input logic [7:0] code, input int count_before);
    send_batch();
    sync();
    if (err_events != count_before + 1) fail($sformatf("%0d error events, expected %0d",
                                                       err_events, count_before + 1));
    if (status.cmd_err_code != code) fail($sformatf("error code %0d, expected %0d",
                                                    status.cmd_err_code, code));
  endtask

  task automatic test_slverr();
    logic [1:0]   resp;
    logic [127:0] part [$];
    logic [127:0] words [$];
    int           level;
    int           writes;
    writes = int'(status.writes);
    part.push_back(header(OP_WRITE, BK_PROFILE, 20'd9, 1));
    part.push_back('1);
    axi_write(16'h0000, part, BURST_WRAP, 3'd4, -1, resp);
    if (resp != RESP_SLVERR) fail("WRAP burst not answered SLVERR");
    axi_write(16'h0000, part, BURST_INCR, 3'd3, -1, resp);
    if (resp != RESP_SLVERR) fail("8-byte beats not answered SLVERR");
    axi_write(READ_BASE, part, BURST_INCR, 3'd4, -1, resp);
    if (resp != RESP_SLVERR) fail("write to the read window not answered SLVERR");
    axi_write(16'h0FF0, part, BURST_INCR, 3'd4, -1, resp);
    if (resp != RESP_SLVERR) fail("burst past the write window not answered SLVERR");
    b_stall = 3;
    axi_write(16'h0FF0, part, BURST_INCR, 3'd4, -1, resp);
    if (resp != RESP_SLVERR) fail("held response to a refused burst not SLVERR");
    axi_write(16'h0FF0, part, BURST_FIXED, 3'd4, -1, resp);
    if (resp != RESP_OKAY) fail("FIXED burst at the window end refused");
    b_stall = 0;
    expect_mem[key_of(BK_PROFILE, 20'd9)] = '1 & width_mask(BK_PROFILE);
    expect_poison[key_of(BK_PROFILE, 20'd9)] = 1'b0;
    expect_writes++;
    sync();
    if (int'(status.writes) != writes + 1) fail("discarded bursts had a side effect");

    // partial strobes: the beat is dropped, the other beats are kept
    part.delete();
    part.push_back(header(OP_NOP, '0, '0, 0));
    part.push_back('1);
    part.push_back(header(OP_NOP, '0, '0, 0));
    level = err_events;
    axi_write(16'h0000, part, BURST_INCR, 3'd4, 1, resp);
    if (resp != RESP_SLVERR) fail("partial strobes not answered SLVERR");
    sync();
    if (err_events != level) fail("partial-strobe beat reached the queue");

    // reads: empty queue gives zero words, bad bursts give SLVERR and no pop
    add_read(BK_PROFILE, 20'd9);
    send_batch();
    sync();
    repeat (5) @(posedge clk);
    axi_read(16'h0000, 1, BURST_INCR, 3'd4, words, resp);
    if (resp != RESP_SLVERR || words[0] != '0) fail("read of the write window not refused");
    axi_read(READ_BASE, 2, BURST_WRAP, 3'd4, words, resp);
    if (resp != RESP_SLVERR) fail("WRAP read not answered SLVERR");
    if (int'(status.rb_level) != 1 + bank_beats(BK_PROFILE)) fail("refused read popped words");
    check_readback();
    axi_read(READ_BASE + 16'h0100, 3, BURST_INCR, 3'd4, words, resp);
    if (resp != RESP_OKAY) fail("read of an empty queue not OKAY");
    foreach (words[i]) if (words[i] != '0) fail("empty read-back queue gave a nonzero word");
  endtask

  task automatic test_commit_drain();
    int wait_before;
    int writes_before;
    int drains;
    int t;
    logic [EPOCH_W-1:0] e;
    e = epoch;
    drains = drain_events;
    wait_before = int'(status.drain_wait);
    writes_before = drain_writes;
    headers_on = 1'b1;
    hold_results = 1'b1;
    repeat (100) @(posedge clk);
    // writes of both bank classes proceed during the drain, the second commit waits
    batch.push_back(header(OP_COMMIT, '0, '0, 0));
    add_write(bk_lpm_node(2, 1'b1), 20'd5, random_word(bk_lpm_node(2, 1'b1)));
    add_write(BK_PROFILE, 20'd5, random_word(BK_PROFILE));
    add_write(bk_acl_desc(4), 20'd5, random_word(bk_acl_desc(4)));
    batch.push_back(header(OP_COMMIT, '0, '0, 0));
    send_batch();
    t = 0;
    while (epoch == e && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (epoch != e + 1) fail("commit not taken");
    repeat (200) @(posedge clk);
    if (!status.drain_pending) fail("drain not pending with old headers in flight");
    if (bank_word(key_of(bk_lpm_node(2, 1'b1), 20'd5)) !==
        expect_word(key_of(bk_lpm_node(2, 1'b1), 20'd5)))
      fail("copy-on-write write held by the drain");
    if (bank_word(key_of(BK_PROFILE, 20'd5)) !== expect_word(key_of(BK_PROFILE, 20'd5)))
      fail("version-addressed write held by the drain");
    if (bank_word(key_of(bk_acl_desc(4), 20'd5)) !== expect_word(key_of(bk_acl_desc(4), 20'd5)))
      fail("descriptor write held by the drain");
    if (drain_writes < writes_before + 3) fail("writes during the drain not seen");
    if (epoch != e + 1) fail("second commit taken during the drain");
    if (int'(status.drain_wait) <= wait_before) fail("drain_wait did not count");
    hold_results = 1'b0;
    headers_on = 1'b0;
    sync();
    repeat (HDR_LAT + 20) @(posedge clk);
    if (epoch != e + 2) fail("second commit not taken after the drain");
    if (drain_events != drains + 2) fail("drain_done did not pulse once per commit");
    if (status.drain_pending) fail("drain still pending");
    // a third commit while nothing is in flight drains at once
    batch.push_back(header(OP_COMMIT, '0, '0, 0));
    send_batch();
    sync();
    repeat (HDR_LAT + 20) @(posedge clk);
    if (epoch != e + 3) fail("third commit not taken");
    if (status.drain_count != 32'(drains + 3)) fail("drain_count wrong");
  endtask

  task automatic test_scrub();
    logic [WORD_W-1:0] w;
    int t;
    w = random_word(BK_LPM_RES);
    add_write(BK_LPM_RES, 20'd40, w);
    add_write(BK_EM_H1, 20'd8, random_word(BK_EM_H1));
    send_batch();
    sync();

    // clean scrub: write-back is bound
    scrub_rd_word(BK_LPM_RES, 20'd40);
    if (scrub_ret.data !== w || scrub_ret.kind != MOP_SCRUB) fail("scrub return wrong");
    scrub_write_back(BK_LPM_RES, 20'd40, w, 1'b0);

    // a later software write cancels the write-back
    scrub_rd_word(BK_EM_H1, 20'd8);
    add_write(BK_EM_H1, 20'd8, random_word(BK_EM_H1));
    send_batch();
    sync();
    scrub_write_back(BK_EM_H1, 20'd8, scrub_ret.data, 1'b1);
    sync();

    // a hash descriptor and an IPv6 walk word of stage 3, repaired and cancelled
    scrub_new_bank(bk_acl_desc(5), 20'(1 << CFG.acl_desc_aw) + 20'd3);
    scrub_new_bank(bk_lpm_node(3, 1'b1), 20'd77);
    scrub_new_bank(bk_lpm_pfx(1, 1'b1), 20'd2);
  endtask

  task automatic scrub_new_bank(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr);
    logic [WORD_W-1:0] w;
    w = random_word(bank);
    add_write(bank, addr, w);
    send_batch();
    sync();
    scrub_rd_word(bank, addr);
    if (scrub_ret.data !== w) fail($sformatf("scrub return of bank %0d wrong", bank));
    scrub_write_back(bank, addr, w, 1'b0);
    sync();
    scrub_rd_word(bank, addr);
    add_write(bank, addr, random_word(bank));
    send_batch();
    sync();
    scrub_write_back(bank, addr, scrub_ret.data, 1'b1);
    add_read(bank, addr);
    send_batch();
    sync();
    check_readback();
  endtask

  task automatic scrub_rd_word(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr);
    int t;
    @(posedge clk);
    #1;
    scrub_rd.valid = 1'b1;
    scrub_rd.bank = bank;
    scrub_rd.addr = addr;
    do @(negedge clk); while (!scrub_rd_ack);
    @(posedge clk);
    #1;
    scrub_rd = '0;
    t = 0;
    do begin
      @(negedge clk);
      t++;
    end while (!scrub_ret.valid && t < 2000);
    if (!scrub_ret.valid || scrub_ret.bank != bank || scrub_ret.addr != addr)
      fail("scrub read did not return");
  endtask

  task automatic scrub_write_back(input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr,
                                  input logic [WORD_W-1:0] data, input logic expect_cancel);
    @(posedge clk);
    #1;
    scrub_wb.valid = 1'b1;
    scrub_wb.bank = bank;
    scrub_wb.addr = addr;
    scrub_wb.data = data;
    do @(negedge clk); while (!scrub_wb_ack && !scrub_wb_cancel);
    if (scrub_wb_cancel != expect_cancel) fail($sformatf("scrub write-back of bank %0d: cancel %0b, expected %0b", bank, scrub_wb_cancel, expect_cancel));
    if (scrub_wb_ack) expect_writes++;
    @(posedge clk);
    #1;
    scrub_wb = '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic test_move();
    key_t k;
    add_write(BK_EM_H0, 20'd12, random_word(BK_EM_H0));
    add_write(BK_EM_F0, 20'd3, random_word(BK_EM_F0));
    send_batch();
    sync();
    headers_on = 1'b1;
    arm_move(BK_EM_H1, 20'd13, BK_EM_H0, 20'd12);
    add_move(BK_EM_H0, 20'd12, BK_EM_H1, 20'd13);
    send_batch();
    sync();
    // an uncorrectable source is copied poisoned, then deleted
    k = key_of(BK_EM_F0, 20'd3);
    bank_poison[k] = 1'b1;
    expect_poison[k] = 1'b1;
    arm_move(BK_EM_FSTASH, 20'd1, BK_EM_F0, 20'd3);
    add_move(BK_EM_F0, 20'd3, BK_EM_FSTASH, 20'd1);
    add_read(BK_EM_FSTASH, 20'd1);
    send_batch();
    sync();
    check_readback();
    headers_on = 1'b0;
  endtask

  task automatic arm_move(input logic [BANK_W-1:0] bank2, input logic [ADDR_W-1:0] addr2,
                          input logic [BANK_W-1:0] bank, input logic [ADDR_W-1:0] addr);
    copy_bank = bank2;
    copy_addr = addr2;
    delete_bank = bank;
    delete_addr = addr;
    move_armed = 1'b1;
  endtask

  task automatic test_random(input int rounds);
    logic [BANK_W-1:0] banks [$];
    banks = '{BK_PROFILE, BK_VRF, BK_LPM_N1, bk_lpm_node(9, 1'b1), BK_LPM_RES, BK_EM_H0, BK_EM_H1,
              BK_ACL_ROOT, bk_acl_hash(5), bk_acl_leaf(7), BK_ECMP0, bk_lpm_node(2, 1'b1),
              bk_lpm_pfx(3, 1'b1), bk_acl_desc(1), bk_acl_desc(6)};
    headers_on = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      grant_pct = 5 + $urandom_range(90);
      for (int i = 0; i < 12; i++) begin
        logic [BANK_W-1:0] b;
        b = banks[$urandom_range(banks.size() - 1)];
        case ($urandom_range(9))
          0: add_read(b, 20'($urandom_range(7)));
          1: batch.push_back(header(OP_COMMIT, '0, '0, 0));
          2: add_move(BK_EM_H0, 20'($urandom_range(7)), BK_EM_H1, 20'($urandom_range(7)));
          default: add_write(b, 20'($urandom_range(7)), random_word(b));
        endcase
      end
      send_batch();
      sync();
      check_readback();
    end
    headers_on = 1'b0;
    grant_pct = 50;
  endtask

  task automatic test_reset_mid_burst();
    logic [1:0]   resp;
    logic [127:0] part [$];
    #1;
    awid = '0;
    awaddr = '0;
    awlen = 8'd3;
    awsize = 3'd4;
    awburst = BURST_INCR;
    awvalid = 1'b1;
    do @(negedge clk); while (!awready);
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    wdata = header(OP_WRITE, BK_PROFILE, 20'd11, 1);
    wstrb = '1;
    wvalid = 1'b1;
    do @(negedge clk); while (!wready);
    @(posedge clk);
    #1;
    wvalid = 1'b0;
    repeat (3) @(posedge clk);
    do_reset(3);
    if (epoch != '0 || status.queue_level != '0) fail("state survived reset");
    repeat (3) @(posedge clk);
    if (status.queue_level != '0 || mop.valid) fail("half burst reached the queue");
    bank_mem.delete();
    bank_poison.delete();
    expect_mem.delete();
    expect_poison.delete();
    expect_rb.delete();
    add_write(BK_PROFILE, 20'd11, random_word(BK_PROFILE));
    add_read(BK_PROFILE, 20'd11);
    send_batch();
    sync();
    check_readback();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int    seed;
    int    rounds;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    model_reset();

    repeat (4) @(posedge clk);
    $display("cycle %0d: %s", cycle, "test_first_cycle");
    test_first_cycle();
    $display("cycle %0d: %s", cycle, "test_before_init");
    test_before_init();

    // One scenario alone. The simulator ends the run only at the end of the
    // time step of $finish, so the block waits instead of going on to the
    // next scenario.
    if (test == "queue_order") begin
      $display("cycle %0d: %s", cycle, "test_queue_order");
      test_queue_order();
      sync();
      check_tables();
      if (int'(status.writes) != expect_writes) begin
        fail($sformatf("writes %0d, expected %0d", status.writes, expect_writes));
      end
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
      @(posedge clk);
    end else if (test == "order_stress") begin
      test_order_stress(rounds);
      sync();
      check_tables();
      if (int'(status.writes) != expect_writes) begin
        fail($sformatf("writes %0d, expected %0d", status.writes, expect_writes));
      end
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
      @(posedge clk);
    end else if (test != "all") begin
      $fatal(1, "unknown test %s", test);
    end

    $display("cycle %0d: %s", cycle, "test_write_read");
    test_write_read();
    $display("cycle %0d: %s", cycle, "test_malformed");
    test_malformed();
    $display("cycle %0d: %s", cycle, "test_queue_order");
    test_queue_order();
    $display("cycle %0d: %s", cycle, "test_slverr");
    test_slverr();
    $display("cycle %0d: %s", cycle, "test_commit_drain");
    test_commit_drain();
    $display("cycle %0d: %s", cycle, "test_scrub");
    test_scrub();
    $display("cycle %0d: %s", cycle, "test_move");
    test_move();
    $display("cycle %0d: %s", cycle, "test_random");
    test_random(rounds);
    sync();
    check_tables();
    if (int'(status.writes) != expect_writes) begin
      fail($sformatf("writes %0d, expected %0d", status.writes, expect_writes));
    end
    $display("cycle %0d: %s", cycle, "test_reset_mid_burst");
    test_reset_mid_burst();
    check_tables();

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_fifo[b].size() != 0) fail($sformatf("bank %0d left with operations", b));
    end
    if (mark_events == 0 || slots == 0) fail("no markers or slots seen");
    $display("slots %0d, markers %0d, drains %0d", slots, mark_events, drain_events);
    $display("read returns by cycles after the access: %p", ret_delays);
    for (int d = RET_MIN; d <= RET_MAX; d++) begin
      if (ret_delays[d] == 0) fail($sformatf("no read returned %0d cycles after its access", d));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
