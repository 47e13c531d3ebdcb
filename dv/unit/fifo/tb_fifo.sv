// =============================================================================
// tb_fifo.sv : flop and RAM FIFO testbench
// =============================================================================

module tb_fifo;

`ifdef TB_FIFO_RAM
  localparam int DEPTH = 64;
  localparam int WIDTH = 128;
`else
  localparam int DEPTH = 8;
  localparam int WIDTH = 32;
`endif
  localparam int CW = $clog2(DEPTH + 1);
  localparam int CYCLES = 200000;

  typedef logic [WIDTH-1:0] word_t;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          push;
  word_t         push_data;
  logic          pop;
  word_t         head;
  logic          empty;
  logic          full;
  logic [CW-1:0] count;

  always #5 clk = ~clk;

  bw_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  word_t       model      [$];
  int          errors;
  int          pushed;
  int          popped;
  int          full_cycles;
  int          push_pct;
  int          pop_pct;
  int unsigned seed;

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < WIDTH; i += 32) begin
      w[i+:32] = $urandom();
    end
    return w;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of filling, draining and balanced traffic
      if (cycle % 4000 == 0) begin
        push_pct = $urandom_range(100, 0);
        pop_pct  = $urandom_range(100, 0);
      end

      @(negedge clk);
      if (int'(count) != model.size()) begin
        $error("count %0d, model holds %0d", count, model.size());
        errors++;
      end
      if (full != (model.size() == DEPTH)) begin
        $error("full %0b with %0d words", full, model.size());
        errors++;
      end
      if (!empty && (model.size() == 0 || head !== model[0])) begin
        $error("head %h, expected %h", head, model.size() ? model[0] : 'x);
        errors++;
      end
      if (full) full_cycles++;

      pop = !empty && ($urandom_range(99, 0) < pop_pct);
      push = (!full || pop) && ($urandom_range(99, 0) < push_pct);
      push_data = random_word();

      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
        popped++;
      end
      if (push) begin
        model.push_back(push_data);
        pushed++;
      end
    end

    // drain; every word must reach the head within a few cycles
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    for (int wait_cycles = 0; model.size() != 0; wait_cycles++) begin
      if (wait_cycles > 4 * DEPTH + 8) begin
        $error("%0d words never reached the head", model.size());
        errors++;
        break;
      end
      @(negedge clk);
      pop = !empty;
      if (!empty && head !== model[0]) begin
        $error("drain head %h, expected %h", head, model[0]);
        errors++;
      end
      @(posedge clk);
      if (pop) void'(model.pop_front());
    end

    $display("fifo depth %0d width %0d: %0d pushed, %0d popped, %0d full cycles", DEPTH, WIDTH,
             pushed, popped, full_cycles);
    if (full_cycles == 0 || popped < CYCLES / 8) begin
      $error("stimulus did not fill the FIFO or move enough words");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
