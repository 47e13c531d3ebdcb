// =============================================================================
// tb_fv_order.sv : random simulation of the result order harness
// =============================================================================

module tb_fv_order;

  import bw_pkg::*;

  localparam int DEPTH = 4;
  localparam int PIPE_LAT = 3;
  localparam int WATCHDOG = 1000000;
  localparam int MIN_RESULTS = 5000;
  localparam int OUT_W = 4;

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic               clk;
  logic               rst_n = 1'b0;
  logic               s_valid;
  logic               init_done;
  logic               admit_en;
  logic               mslot_req;
  logic               mslot_bank;
  logic [EPOCH_W-1:0] epoch;
  logic               m_ready;
  logic               s_ready;
  logic               m_valid;
  logic               res_out;
  logic [  OUT_W-1:0] outstanding;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bw_fv_order #(
    .DEPTH   (DEPTH),
    .PIPE_LAT(PIPE_LAT)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .init_done  (init_done),
    .admit_en   (admit_en),
    .mslot_req  (mslot_req),
    .mslot_bank (mslot_bank),
    .epoch      (epoch),
    .m_ready    (m_ready),
    .s_ready    (s_ready),
    .m_valid    (m_valid),
    .res_out    (res_out),
    .outstanding(outstanding)
  );

  // ===========================================================================
  // Stimulus and counts
  // ===========================================================================

  int cycle;
  int errors;
  int admitted;
  int returned;
  int total_returned;
  int valid_pct;
  int ready_pct;
  int mslot_pct;
  int enable_pct;
  bit waiting;
  bit init_target;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // A waiting header stays valid until it is taken
  task automatic step();
    @(negedge clk);
    s_valid    = waiting || ($urandom_range(99) < valid_pct);
    m_ready    = ($urandom_range(99) < ready_pct);
    mslot_req  = ($urandom_range(99) < mslot_pct);
    mslot_bank = 1'($urandom());
    admit_en   = ($urandom_range(99) < enable_pct);
    epoch      = EPOCH_W'($urandom());
    init_done  = init_target;
    #1;

    if (s_ready && !init_done) fail("header taken before initialization");
    if (s_valid && s_ready) admitted++;
    if (res_out) begin
      returned++;
      total_returned++;
      if (returned > admitted) fail("result with no header");
    end
    waiting = s_valid && !s_ready;

    @(posedge clk);
    cycle++;
  endtask

  task automatic run(input int length);
    repeat (length) step();
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n       = 1'b0;
    init_done   = 1'b0;
    init_target = 1'b0;
    waiting     = 1'b0;
    s_valid     = 1'b0;
    admitted    = 0;
    returned    = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_init();
    valid_pct  = 80;
    ready_pct  = 80;
    mslot_pct  = 20;
    enable_pct = 100;
    run(20);
    if (admitted != 0) fail("admission during initialization");
    init_target = 1'b1;
  endtask

  task automatic phase_mixed(input int length);
    for (int i = 0; i < length; i += 400) begin
      valid_pct  = $urandom_range(100);
      ready_pct  = $urandom_range(100);
      mslot_pct  = $urandom_range(100);
      enable_pct = 70 + $urandom_range(30);
      run(400);
    end
  endtask

  // Back to back with a stalled sink, then a free-running sink
  task automatic phase_burst();
    valid_pct  = 100;
    mslot_pct  = 0;
    enable_pct = 100;
    ready_pct  = 0;
    run(PIPE_LAT + 3 * DEPTH);
    if (admitted - returned != DEPTH)
      fail($sformatf("%0d in flight with the sink stalled", admitted - returned));
    ready_pct = 100;
    run(200);
  endtask

  task automatic phase_drain();
    valid_pct = 0;
    ready_pct = 100;
    mslot_pct = 50;
    run(PIPE_LAT + 4 * DEPTH);
    if (admitted != returned) fail($sformatf("admitted %0d returned %0d", admitted, returned));
    if (outstanding != '0) fail("harness count not zero after drain");
    if (m_valid) fail("result valid after drain");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle          = 0;
    errors         = 0;
    total_returned = 0;
    mslot_req      = 1'b0;
    mslot_bank     = 1'b0;
    admit_en       = 1'b0;
    epoch          = '0;
    m_ready        = 1'b0;

    reset_block();
    phase_init();
    phase_burst();
    phase_mixed(200000);
    phase_drain();

    // mid-traffic reset discards everything in flight
    phase_mixed(2000);
    reset_block();
    phase_init();
    phase_mixed(200000);
    phase_drain();

    if (total_returned < MIN_RESULTS) fail($sformatf("only %0d results", total_returned));
    if (errors == 0) begin
      $display("results %0d", total_returned);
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
