// =============================================================================
// tb_result_fifo.sv : result FIFO testbench
// =============================================================================

module tb_result_fifo;

  import bw_pkg::*;

  localparam bw_cfg_t CFG = BW_CFG_DEFAULT;
  localparam int DEPTH = CFG.res_fifo_depth;
  localparam int WATCHDOG = 400000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       push;
  bw_result_t push_data;
  logic       m_valid;
  logic       m_ready;
  bw_result_t m_data;
  logic       pop;

  always #5 clk = ~clk;

  bw_result_fifo #(
    .CFG     (CFG),
    .result_t(bw_result_t)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_i     (push),
    .push_data_i(push_data),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .pop_o      (pop)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  bw_result_t expected     [$];
  int         push_cycle   [$];
  int         cycle;
  int         errors;
  int         pushed;
  int         popped;
  int         max_latency;
  int         push_pct;
  int         ready_pct;
  bit         held_valid;
  bit         check_bypass;
  bit         only_empty;
  bw_result_t held_data;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bw_result_t random_result();
    bw_result_t r;
    for (int i = 0; i < $bits(bw_result_t); i += 32) begin
      r[i+:32] = $urandom();
    end
    return r;
  endfunction

  // Pushes never exceed the free entries, which is what the credits ensure
  task automatic step();
    @(negedge clk);
    push      = (expected.size() < (only_empty ? 1 : DEPTH)) && ($urandom_range(99) < push_pct);
    push_data = random_result();
    m_ready   = ($urandom_range(99) < ready_pct);
    #1;

    if (held_valid && (!m_valid || m_data !== held_data)) fail("output changed while stalled");
    if (pop !== (m_valid && m_ready)) fail("pop_o is not the handshake");
    if (m_valid && m_ready) begin
      if (expected.size() == 0) begin
        fail("output with nothing pushed");
      end else begin
        if (m_data !== expected[0]) fail($sformatf("entry %0d wrong", popped));
        if (cycle - push_cycle[0] > max_latency) max_latency = cycle - push_cycle[0];
        if (check_bypass && cycle - push_cycle[0] > 2) fail($sformatf("bypass took %0d cycles", cycle - push_cycle[0]));
        void'(expected.pop_front());
        void'(push_cycle.pop_front());
        popped++;
      end
    end
    held_valid = m_valid && !m_ready;
    held_data  = m_data;
    if (push) begin
      expected.push_back(push_data);
      push_cycle.push_back(cycle);
      pushed++;
    end

    @(posedge clk);
    cycle++;
  endtask

  task automatic run(input int length);
    repeat (length) step();
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Single pushes into an empty queue with the sink ready
  task automatic phase_bypass();
    check_bypass = 1'b1;
    only_empty   = 1'b1;
    push_pct     = 30;
    ready_pct    = 100;
    run(2000);
    check_bypass = 1'b0;
    only_empty   = 1'b0;
  endtask

  // Fill with the sink stalled, then drain at full rate
  task automatic phase_fill_drain();
    int start;
    push_pct  = 100;
    ready_pct = 0;
    run(DEPTH + 20);
    if (expected.size() != DEPTH) fail("fill did not reach the depth");
    push_pct  = 0;
    ready_pct = 100;
    start     = popped;
    run(DEPTH + 4);
    if (popped - start != DEPTH) fail($sformatf("drained %0d of %0d in %0d cycles", popped - start, DEPTH, DEPTH + 4));
  endtask

  // Full rate in and out
  task automatic phase_stream();
    int start;
    push_pct  = 100;
    ready_pct = 100;
    run(10);
    start = popped;
    run(1000);
    if (popped - start != 1000) fail($sformatf("streamed %0d in 1000 cycles", popped - start));
  endtask

  task automatic phase_mixed(input int length);
    for (int i = 0; i < length; i += 500) begin
      push_pct  = $urandom_range(100);
      ready_pct = $urandom_range(100);
      run(500);
    end
  endtask

  task automatic phase_drain();
    push_pct  = 0;
    ready_pct = 100;
    run(DEPTH + 10);
    if (expected.size() != 0) fail($sformatf("%0d entries never came out", expected.size()));
    if (m_valid) fail("valid with the queue drained");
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
    pushed       = 0;
    popped       = 0;
    max_latency  = 0;
    held_valid   = 1'b0;
    check_bypass = 1'b0;
    only_empty   = 1'b0;
    push         = 1'b0;
    push_data    = '0;
    m_ready      = 1'b1;

    repeat (4) @(posedge clk);
    #1;
    if (m_valid !== 1'b0) fail("valid in reset");
    @(negedge clk);
    rst_n = 1'b1;

    phase_bypass();
    phase_fill_drain();
    phase_stream();
    phase_mixed(30000);
    phase_drain();

    if (pushed != popped) fail($sformatf("pushed %0d popped %0d", pushed, popped));
    if (errors == 0) begin
      $display("pushed %0d popped %0d", pushed, popped);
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
