// =============================================================================
// tb_fv_bank.sv : random simulation of the bank harness
// =============================================================================

module tb_fv_bank;

  import bw_pkg::*;

  localparam int DEPTH = 4;
  localparam int DATA_W = 8;
  localparam int FIFO_DEPTH = 3;
  localparam int UNITS = 4;
  localparam int AW = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int WATCHDOG = 2000000;
  localparam int QUIET_CYCLES = 20;
  localparam int MIN_READS = 2000;
  localparam int MIN_SEEN = 100;

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                             clk;
  logic                             rst_n = 1'b0;
  bw_mop_t                          mop;
  logic    [UNITS-1:0]              mnt_go;
  logic    [UNITS-1:0]              lk_en;
  logic    [UNITS-1:0][     AW-1:0] lk_addr;
  logic                             init_done;
  logic    [UNITS-1:0][LEVEL_W-1:0] level;
  logic    [UNITS-1:0]              mnt_reads;
  logic    [UNITS-1:0]              rd_ret_valid;
  logic    [UNITS-1:0]              write_seen;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bw_fv_bank #(
      .DEPTH     (DEPTH),
      .DATA_W    (DATA_W),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .mop         (mop),
      .mnt_go      (mnt_go),
      .lk_en       (lk_en),
      .lk_addr     (lk_addr),
      .init_done   (init_done),
      .level       (level),
      .mnt_reads   (mnt_reads),
      .rd_ret_valid(rd_ret_valid),
      .write_seen  (write_seen)
  );

  // ===========================================================================
  // Counts
  // ===========================================================================

  int cycle;
  int errors;
  int reads_sent  [UNITS];
  int reads_back  [UNITS];
  int total_reads;
  int total_seen;
  int lookup_pct;
  int go_pct;
  int push_pct;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [BANK_W-1:0] unit_bank(input int unit);
    case (unit)
      0:       return bk_acl_desc(0);
      1:       return bk_acl_desc(1);
      2:       return bk_lpm_node(2, 1'b1);
      default: return bk_lpm_pfx(1, 1'b1);
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      total_seen <= total_seen + $countones(write_seen);
      for (int u = 0; u < UNITS; u++) begin
        reads_sent[u] <= reads_sent[u] + int'(mnt_reads[u]);
        reads_back[u] <= reads_back[u] + int'(rd_ret_valid[u]);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Maintenance starts only on a queued operation, pushes go only into a
  // queue with room, and no bank is accessed before the sweep is over.
  task automatic step();
    int target;
    bit traffic;
    @(negedge clk);
    traffic = rst_n && init_done;

    target  = $urandom_range(UNITS);
    mop     = '0;
    if (target < UNITS) begin
      mop.bank  = unit_bank(target);
      mop.valid = ($urandom_range(99) < push_pct) && (level[target] != LEVEL_W'(FIFO_DEPTH));
    end else begin
      mop.bank  = BK_LPM_RES;
      mop.valid = ($urandom_range(99) < push_pct);
    end
    mop.kind   = ($urandom_range(99) < 55) ? MOP_WRITE : 2'($urandom_range(3) | 1);
    mop.addr   = ADDR_W'($urandom_range(DEPTH - 1));
    mop.poison = ($urandom_range(99) < 8);
    mop.data   = WORD_W'($urandom());

    for (int u = 0; u < UNITS; u++) begin
      mnt_go[u]  = traffic && (level[u] != '0) && ($urandom_range(99) < go_pct);
      lk_en[u]   = traffic && !mnt_go[u] && ($urandom_range(99) < lookup_pct);
      lk_addr[u] = AW'($urandom_range(DEPTH - 1));
    end
  endtask

  task automatic run(input int length);
    repeat (length) step();
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n  = 1'b0;
    mop    = '0;
    mnt_go = '0;
    lk_en  = '0;
    repeat (3) @(negedge clk);
    for (int u = 0; u < UNITS; u++) begin
      reads_sent[u] = 0;
      reads_back[u] = 0;
    end
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_mixed(input int length);
    for (int i = 0; i < length; i += 300) begin
      lookup_pct = $urandom_range(100);
      go_pct     = $urandom_range(100);
      push_pct   = $urandom_range(100);
      run(300);
    end
  endtask

  // Stop issuing and check that every maintenance read came back
  task automatic phase_drain();
    lookup_pct = 0;
    go_pct     = 0;
    push_pct   = 0;
    run(QUIET_CYCLES);
    for (int u = 0; u < UNITS; u++) begin
      if (reads_back[u] != reads_sent[u])
        fail($sformatf("unit %0d: %0d reads sent, %0d returned", u, reads_sent[u], reads_back[u]));
      total_reads += reads_back[u];
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle       = 0;
    errors      = 0;
    mop         = '0;
    mnt_go      = '0;
    lk_en       = '0;
    lk_addr     = '0;
    total_reads = 0;
    total_seen  = 0;

    reset_block();
    phase_mixed(100000);
    phase_drain();

    // mid-traffic reset, then the sweep again
    phase_mixed(1000);
    reset_block();
    phase_mixed(100000);
    phase_drain();

    if (total_reads < MIN_READS) fail($sformatf("only %0d maintenance reads", total_reads));
    if (total_seen < MIN_SEEN) fail($sformatf("only %0d writes between two lookups", total_seen));
    if (errors == 0) begin
      $display("maintenance reads %0d writes between lookups %0d", total_reads, total_seen);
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
