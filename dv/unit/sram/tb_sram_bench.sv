// =============================================================================
// tb_sram_bench.sv : one RAM wrapper geometry against a reference array
// =============================================================================

module tb_sram_bench #(
    parameter int DEPTH     = 6000,
    parameter int COLS      = 2,
    parameter int COL_W     = 70,
    parameter int    TILE_ROWS   = 2048,
    parameter int    MACRO_W     = 39,
    parameter string GEOMETRY    = "2048x39",
    parameter int    ADDR_STAGES = 0,
    parameter int    READ_STAGES = 0,
    parameter int    RANK_CNT_W  = 0,
    parameter int    RANK_BITS_W = 0
);

  import bw_pkg::*;
  import tb_rank_pkg::*;

  localparam int WIDTH = COLS * COL_W;
  localparam int AW = $clog2(DEPTH);
  localparam int TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam int BD_ID = 7;
  localparam int CLEAR_ROWS = 2 ** INIT_ROW_W;
  localparam int WATCHDOG = 2000000;
  localparam int LAT = 1 + ADDR_STAGES + READ_STAGES;
  localparam bit RANK = RANK_BITS_W > 0;
  localparam int IN_W = AW + RANK_CNT_W + RANK_BITS_W;
  localparam int RANK_ROWS = (2 ** AW < TILE_ROWS) ? 2 ** AW : TILE_ROWS;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  en;
  logic [      COLS-1:0] we;
  logic [      IN_W-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;
  logic                  clear;
  logic [INIT_ROW_W-1:0] clear_row;

  // Only the geometry and stages named by +geometry= and +stages= run their
  // clock and their test
  function automatic bit selected();
    string name;
    string stages;
    if (!$value$plusargs("geometry=%s", name)) name = "2048x39";
    if (!$value$plusargs("stages=%s", stages)) stages = "00";
    return name == GEOMETRY && stages == $sformatf("%0d%0d", ADDR_STAGES, READ_STAGES);
  endfunction

  initial begin
    if (selected()) forever #5 clk = ~clk;
  end

  bw_sram_1rw #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .COLS       (COLS),
      .BD_ID      (BD_ID),
      .ADDR_STAGES(ADDR_STAGES),
      .READ_STAGES(READ_STAGES),
      .RANK_CNT_W (RANK_CNT_W),
      .RANK_BITS_W(RANK_BITS_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .we       (we),
      .addr     (addr),
      .wdata    (wdata),
      .rdata    (rdata),
      .clear    (clear),
      .clear_row(clear_row)
  );

  // the named macro must be the one built
`ifdef BW_MACROS
  if (MACRO_W == 32) begin : g_probe
    wire probe = dut.g_macros.g_row[0].g_col[0].g_tile[0].g_32.u_macro.clk;
  end else if (MACRO_W == 64) begin : g_probe
    wire probe = dut.g_macros.g_row[TILES-1].g_col[COLS-1].g_tile[0].g_64.u_macro.clk;
  end else if (MACRO_W == 128) begin : g_probe
    wire probe = dut.g_macros.g_row[TILES-1].g_col[COLS-1].g_tile[0].g_128.u_macro.clk;
  end else if (MACRO_W == 256) begin : g_probe
    wire probe = dut.g_macros.g_row[TILES-1].g_col[COLS-1].g_tile[0].g_256.u_macro.clk;
  end else begin : g_probe
    wire probe = dut.g_macros.g_row[TILES-1].g_col[COLS-1].g_tile[1].g_2048.u_macro.clk;
  end
`endif

  // ===========================================================================
  // Reference array and checks
  // ===========================================================================

  logic [WIDTH-1:0] model      [DEPTH];
  int               cycle;
  int               errors;
  int               reads;
  int               writes;
  int               clears;
  int               flips;
  int               flip_reads;
  int               late_clears;
  int               rank_wraps;

  // read data due in a cycle, from the model when the read was accessed
  typedef struct {
    int               row;
    logic [WIDTH-1:0] data;
  } want_t;

  want_t            want_at    [int];

  always @(negedge clk) cycle <= cycle + 1;

  // Module tasks and functions are inlined by Verilator at every call site,
  // while class methods are called, so the bench code is compiled once.
  class sram_bench;

    static task automatic fail(input string msg);
      errors++;
      $error("cycle %0d: %s", cycle, msg);
    endtask

    static task automatic idle();
      en        = 1'b0;
      we        = '0;
      addr      = '0;
      wdata     = '0;
      clear     = 1'b0;
      clear_row = '0;
    endtask

    // Next cycle: read data due now is checked and the inputs go idle
    static task automatic next();
      @(negedge clk);
      #1;
      idle();
      if (want_at.exists(cycle)) begin
        want_t want;
        want = want_at[cycle];
        want_at.delete(cycle);
        if (rdata !== want.data) begin
          fail($sformatf("row %0d read %h, want %h", want.row, rdata, want.data));
        end
      end
    endtask

    // every access in flight reaches the array and returns its data
    static task automatic drain();
      repeat (LAT + 1) next();
    endtask

    static function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom();
      return word;
    endfunction

    // rows near tile edges more often than the rest
    static function automatic int random_row();
      int tile;
      int row;
      int pick;
      tile = $urandom_range(TILES - 1);
      pick = $urandom_range(3);
      case (pick)
        0:       row = $urandom_range(DEPTH - 1);
        1:       row = tile * TILE_ROWS + TILE_ROWS - 1;
        2:       row = tile * TILE_ROWS;
        default: row = tile * TILE_ROWS + $urandom_range(3);
      endcase
      return (row < DEPTH) ? row : DEPTH - 1;
    endfunction

    // ======================================================================
    // Rank address
    // ======================================================================

    // Address of row with a random count and rank bits. Half of the adds are
    // pushed past the end of the tile where the row allows it.
    static function automatic logic [IN_W-1:0] address_of(input int row);
      rank_access_t access;
      if (!RANK) return IN_W'(row);
      access = rank_access(DEPTH, RANK_ROWS, RANK_CNT_W, RANK_BITS_W, row, 1'($urandom_range(1)));
      if (access.wraps) rank_wraps++;
      return IN_W'(rank_word(access, AW, RANK_CNT_W));
    endfunction

    // Each access takes one cycle. Its read data is due LAT cycles later, as
    // the row held when the access was made.
    static task automatic read(input int row);
      next();
      en                = 1'b1;
      addr              = address_of(row);
      want_at[cycle+LAT] = '{row: row, data: model[row]};
      reads++;
    endtask

    static task automatic write(input int row, input logic [COLS-1:0] mask, input logic [WIDTH-1:0] data);
      next();
      en    = 1'b1;
      we    = mask;
      addr  = address_of(row);
      wdata = data;
      writes++;
      for (int c = 0; c < COLS; c++) begin
        if (mask[c]) model[row][c*COL_W+:COL_W] = data[c*COL_W+:COL_W];
      end
    endtask

    // Rows first to last, one per cycle. Rows past the tile depth must leave
    // the array alone.
    static task automatic sweep(input int first, input int last);
      for (int r = first; r <= last; r++) begin
        next();
        clear     = 1'b1;
        clear_row = INIT_ROW_W'(r);
        if (r < TILE_ROWS) begin
          for (int t = 0; t < TILES; t++) begin
            if (t * TILE_ROWS + r < DEPTH) model[t*TILE_ROWS+r] = '0;
          end
        end
      end
      clears++;
    endtask

    // The backdoor acts on the array at once, so the accesses in flight reach
    // it first.
    static task automatic flip(input int id, input int row, input logic [WIDTH-1:0] mask);
      repeat (ADDR_STAGES + 1) next();
      bw_sim_pkg::flip_id              = id;
      bw_sim_pkg::flip_row             = row;
      bw_sim_pkg::flip_mask            = '0;
      bw_sim_pkg::flip_mask[WIDTH-1:0] = mask;
      bw_sim_pkg::flip_req             = 1'b1;
      next();
      bw_sim_pkg::flip_req = 1'b0;
      if (id == BD_ID && row < DEPTH) model[row] = model[row] ^ mask;
      flips++;
    endtask

    // one to three bits, anywhere in the word
    static function automatic logic [WIDTH-1:0] flip_mask();
      logic [WIDTH-1:0] mask;
      mask = '0;
      for (int i = 0; i <= $urandom_range(2); i++) mask[$urandom_range(WIDTH-1)] = 1'b1;
      return mask;
    endfunction

    // ======================================================================
    // Phases
    // ======================================================================

    static task automatic check_all();
      for (int r = 0; r < DEPTH; r++) read(r);
      drain();
    endtask

    static task automatic traffic(input int ops);
      int row;
      for (int i = 0; i < ops; i++) begin
        row = random_row();
        case ($urandom_range(
            10
        ))
          0, 1, 2, 3: read(row);
          4, 5, 6:    write(row, COLS'($urandom_range(2 ** COLS - 1, 1)), random_word());
          7: begin
            flip(BD_ID, row, flip_mask());
            flip_reads++;
            read(row);
          end
          8: begin
            // other ids and rows past the array are not this wrapper's
            if ($urandom_range(1)) flip(BD_ID + 1, row, flip_mask());
            else flip(BD_ID, DEPTH + $urandom_range(100), flip_mask());
            read(row);
          end
          9: begin
            // a write between two reads of its row in adjacent cycles
            read(row);
            write(row, COLS'($urandom_range(2 ** COLS - 1, 1)), random_word());
            read(row);
          end
          default: begin
            if ($urandom_range(399) == 0) begin
              sweep($urandom_range(TILE_ROWS - 1), CLEAR_ROWS - 1);
            end else if ($urandom_range(399) == 0) begin
              // a write and a read still in the stages when the sweep clears their row
              write(row, COLS'($urandom_range(2 ** COLS - 1, 1)), random_word());
              read(row);
              sweep(row % TILE_ROWS, CLEAR_ROWS - 1);
              late_clears++;
            end else begin
              next();
            end
          end
        endcase
      end
      drain();
    endtask
  endclass

  // ===========================================================================
  // Main
  // ===========================================================================

  task automatic run_test();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // the rank add wraps inside the macro tile of the macro rule, in the flop build too
    if (RANK && TILE_ROWS != sram_tile_depth(DEPTH, WIDTH, COLS)) begin
      $fatal(1, "tile of %0d rows, the macro rule gives %0d", TILE_ROWS, sram_tile_depth(DEPTH, WIDTH, COLS));
    end

    cycle      = 0;
    errors     = 0;
    reads      = 0;
    writes     = 0;
    clears     = 0;
    flips      = 0;
    flip_reads = 0;
    late_clears = 0;
    rank_wraps  = 0;
    sram_bench::idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // whole clear, then every row reads zero from the cycle after the sweep
    sram_bench::sweep(0, CLEAR_ROWS - 1);
    sram_bench::check_all();

    // every row written in every column, then read back at once
    for (int r = 0; r < DEPTH; r++) sram_bench::write(r, '1, sram_bench::random_word());
    sram_bench::check_all();

    sram_bench::traffic(40000);

    // a clear that starts late in the tile keeps the rows before it
    sram_bench::sweep(TILE_ROWS / 2, CLEAR_ROWS - 1);
    sram_bench::check_all();

    if (flip_reads == 0 || clears < 3 || late_clears == 0) sram_bench::fail("no flip or clear was exercised");
    if (RANK && rank_wraps == 0) sram_bench::fail("no rank add wrapped inside its tile");
    if (want_at.size() != 0) sram_bench::fail($sformatf("%0d reads never checked", want_at.size()));
    if (errors == 0) begin
      $display("tiles %0d, address stages %0d, read stages %0d", TILES, ADDR_STAGES, READ_STAGES);
      $display("reads %0d, writes %0d, clears %0d, flips %0d", reads, writes, clears, flips);
      if (RANK) $display("rank rows %0d, wrapped adds %0d", RANK_ROWS, rank_wraps);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    if (selected()) run_test();
  end

  initial begin
    if (selected()) begin
      #(WATCHDOG * 10);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
